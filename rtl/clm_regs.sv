// APB4 register file. Staged settings keep a staging copy for software and
// an active copy for the units, and an apply from the sequencer clamps every
// staging field to its legal range and copies it over. The per-pixel
// settings are reached through the channel block at the row in PIX_ROW. The
// readout and statistics settings take effect at once, and their status is
// read straight from those units. Accesses complete without wait states, so
// reads are decoded in the access phase.
module clm_regs
  import clm_pkg::*;
(
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_port_rst_n,
    input  logic                                             i_psel,
    input  logic                                             i_penable,
    input  logic                                             i_pwrite,
    input  logic        [   APB_ADDR_W-1:0]                  i_paddr,
    input  logic        [   APB_DATA_W-1:0]                  i_pwdata,
    input  logic        [ APB_DATA_W/8-1:0]                  i_pstrb,
    output logic        [   APB_DATA_W-1:0]                  o_prdata,
    output logic                                             o_pready,
    output logic                                             o_pslverr,
    input  logic                                             i_apply,
    output logic                                             o_upd_pending,
    output logic                                             o_mode_change,
    output logic                                             o_enable,
    input  logic                                             i_enable_clr,
    input  logic                                             i_busy,
    input  logic        [        IRQ_W-1:0]                  i_irq_event,
    output logic                                             o_irq,
    output cfg_t                                             o_cfg,
    output walk_t                                            o_walk,
    output ch_cfg_t     [         ROWS-1:0][NUM_CH-1:0]      o_pix_cfg,
    output logic        [         ROWS-1:0][NUM_CH-1:0][1:0] o_sp_usable,
    output logic                                             o_cnt_clr,
    input  logic        [       NUM_CH-1:0][      31:0]      i_singles,
    input  logic        [       NUM_CH-1:0][      31:0]      i_accepts,
    output dma_cfg_t                                         o_dma_cfg,
    output logic                                             o_dma_arm,
    input  dma_status_t                                      i_dma_status,
    output logic        [STAT_PERIOD_W-1:0]                  o_stat_period,
    output logic                                             o_stat_restart,
    output stat_thr_t   [       NUM_CH-1:0]                  o_stat_thr,
    output logic        [       NUM_CH-1:0]                  o_alarm_clr_noret,
    output logic        [       NUM_CH-1:0]                  o_alarm_clr_sat,
    input  stat_snap_t  [       NUM_CH-1:0]                  i_stat_snap,
    input  logic        [       NUM_CH-1:0][ AMB_W-1:0]      i_stat_ambient,
    input  logic        [       NUM_CH-1:0]                  i_alarm_noret,
    input  logic        [       NUM_CH-1:0]                  i_alarm_sat,
    input  logic        [ STAT_COUNT_W-1:0]                  i_stat_periods
);

  typedef logic [APB_DATA_W-1:0] word_t;

  // Defined bits of the staged registers
  localparam word_t SPATIAL_BITS = 32'h000F_1F03;
  localparam word_t LINE_BITS = 32'h0000_FFFF;
  localparam word_t PERIOD_BITS = 32'h0000_FFFF;
  localparam word_t LINE_COUNT_BITS = 32'h0000_FFFF;
  localparam word_t DITHER_BITS = 32'h0001_FFFF;
  localparam word_t COINC_BITS = 32'h003F_3F1F;
  localparam word_t BLANK_BITS = 32'h0000_1FFF;
  localparam word_t PEAK_BITS = 32'h003F_FF07;
  localparam word_t FLASH_BITS = (ROWS > 1) ? 32'h0000_FF01 : 32'h0000_FF00;
  localparam word_t IRQ_BITS = word_t'((1 << IRQ_W) - 1);

  localparam logic [FINE_W-1:0] BLANK_MAX = FINE_W'(GATE_BINS - 1);
  localparam logic [4:0] WALK_PAGE = 5'b00001;
  localparam logic [1:0] CH_PAGE = REG_CH[11:10];
  localparam logic [1:0] ST_PAGE = REG_ST[11:10];

  // The address holds a 5-bit channel index whatever the build
  localparam int unsigned CH_SLOTS = 32;

  localparam word_t BUILD_VALUE = {1'b0, 3'(ROWS), 4'(ZONES), 8'(WIN_MAX), 8'(SPADS), 8'(NUM_CH)};
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS - 1);

  localparam word_t RST_SPATIAL = {12'd0, RST_SP_WIN, 3'd0, RST_SP_N, 6'd0, RST_SP_MODE};
  localparam word_t RST_LINE = {16'd0, RST_KF, RST_KC};
  localparam word_t RST_DITHER = {15'd0, 1'b0, RST_SEED};
  localparam word_t RST_COINC = {10'd0, RST_HOLDOFF, 2'd0, RST_WINDOW, 3'd0, RST_COINC_N};
  localparam word_t RST_PEAK = {10'd0, RST_MIN_SEP, RST_CFAR_K, 5'd0, RST_BOXCAR};
  localparam word_t RST_FLASH = {16'd0, RST_ROW_SETTLE, 8'd0};

  function automatic logic [15:0] limit(logic [15:0] value, logic [15:0] low, logic [15:0] high);
    if (value < low) begin
      return low;
    end else if (value > high) begin
      return high;
    end
    return value;
  endfunction

  function automatic word_t merge(word_t old, word_t data, logic [APB_DATA_W/8-1:0] strb);
    word_t result;
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  // Clamping at the apply
  function automatic word_t clamp_spatial(word_t value);
    word_t result;
    result        = '0;
    result[1:0]   = SP_MODE_W'(limit(16'(value[1:0]), 16'd0, 16'd2));
    result[12:8]  = 5'(limit(16'(value[12:8]), 16'd1, 16'(SPADS)));
    result[19:16] = SP_WIN_W'(limit(16'(value[19:16]), 16'd0, 16'(SP_WIN_MAX)));
    return result;
  endfunction

  function automatic word_t clamp_line(word_t value);
    word_t result;
    result       = '0;
    result[7:0]  = 8'(limit(16'(value[7:0]), 16'd1, 16'd255));
    result[15:8] = 8'(limit(16'(value[15:8]), 16'd1, 16'd255));
    return result;
  endfunction

  function automatic word_t clamp_period(word_t value);
    return word_t'(limit(value[15:0], 16'(PERIOD_MIN), 16'hFFFF));
  endfunction

  function automatic word_t clamp_dither(word_t value);
    word_t result;
    result       = value & DITHER_BITS;
    result[15:0] = (value[15:0] == '0) ? 16'd1 : value[15:0];
    return result;
  endfunction

  function automatic word_t clamp_coinc(word_t value);
    word_t result;
    result        = '0;
    result[4:0]   = 5'(limit(16'(value[4:0]), 16'd1, 16'(SPADS)));
    result[13:8]  = 6'(limit(16'(value[13:8]), 16'd2, 16'(WIN_MAX)));
    result[21:16] = 6'(limit(16'(value[21:16]), 16'(HOLDOFF_MIN), 16'(HOLDOFF_MAX)));
    return result;
  endfunction

  function automatic word_t clamp_blank(word_t value);
    return word_t'(limit(16'(value[FINE_W-1:0]), 16'd0, 16'(BLANK_MAX)));
  endfunction

  function automatic word_t clamp_peak(word_t value);
    word_t result;
    result        = '0;
    result[2:0]   = 3'(limit(16'(value[2:0]), 16'd1, 16'd4));
    result[15:8]  = value[15:8];
    result[21:16] = 6'(limit(16'(value[21:16]), 16'd8, 16'd63));
    return result;
  endfunction

  // Every MODE and ROW_SETTLE value is legal
  function automatic word_t clamp_flash(word_t value);
    return value & FLASH_BITS;
  endfunction

  // Access decode
  logic pready_r;
  logic access;
  logic write;
  logic aligned;
  logic [4:0] walk_idx;
  logic walk_sel;
  logic [1:0] page;
  logic [4:0] ch_idx;
  logic [4:0] ch_word;
  logic ch_exists;
  logic ch_sel;
  logic st_sel;
  logic ch_mapped;
  logic st_mapped;
  logic mapped;

  assign access = i_psel && i_penable && pready_r;
  assign write = access && i_pwrite;
  assign aligned = (i_paddr[1:0] == 2'b00);
  assign walk_idx = i_paddr[6:2];
  assign walk_sel = aligned && (i_paddr[11:7] == WALK_PAGE);

  // Channel and statistics blocks share the channel index and word
  assign page = i_paddr[11:10];
  assign ch_idx = i_paddr[9:5];
  assign ch_word = i_paddr[4:0];
  assign ch_exists = (32'(ch_idx) < NUM_CH);
  assign ch_sel = aligned && (page == CH_PAGE) && ch_exists;
  assign st_sel = aligned && (page == ST_PAGE) && ch_exists;
  assign ch_mapped = ch_sel && (ch_word == REG_CH_MASK || ch_word == REG_CH_T0
      || ch_word == REG_CH_CAL || ch_word == REG_CH_ALARM || ch_word == REG_CH_SINGLES
      || ch_word == REG_CH_ACCEPTS);
  assign st_mapped = st_sel && (ch_word <= REG_ST_AMBIENT);

  always_comb begin
    unique case (i_paddr)
      REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_PIX_ROW,
          REG_SPATIAL, REG_LINE, REG_PERIOD, REG_LINE_COUNT, REG_DITHER, REG_COINC, REG_BLANK,
          REG_PEAK, REG_FLASH, REG_STAT_PERIOD, REG_STAT_STATUS, REG_ALARM_NORET, REG_ALARM_SAT,
          REG_DMA_BASE, REG_DMA_MASK, REG_DMA_CTRL, REG_DMA_STATUS, REG_DMA_ADDR:
      mapped = 1'b1;
      default: mapped = walk_sel || ch_mapped || st_mapped;
    endcase
  end

  function automatic logic hit(logic [APB_ADDR_W-1:0] paddr, logic [APB_ADDR_W-1:0] offset);
    return paddr == offset;
  endfunction

  // Port ready, closed through reset
  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      pready_r <= 1'b0;
    end else begin
      pready_r <= 1'b1;
    end
  end

  // Control, status and interrupts
  logic enable_r;
  logic pending_r;
  logic cnt_clr_r;
  logic [15:0] lines_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic irq_r;
  logic ctrl_write;

  assign ctrl_write = write && hit(i_paddr, REG_CTRL) && i_pstrb[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= 1'b0;
      pending_r    <= 1'b0;
      cnt_clr_r    <= 1'b0;
      lines_r      <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      // A counted run ending wins over a simultaneous EN write
      if (i_enable_clr) begin
        enable_r <= 1'b0;
      end else if (ctrl_write) begin
        enable_r <= i_pwdata[0];
      end

      if (ctrl_write && i_pwdata[1]) begin
        pending_r <= 1'b1;
      end else if (i_apply) begin
        pending_r <= 1'b0;
      end

      cnt_clr_r <= ctrl_write && i_pwdata[2];

      if (i_irq_event[IRQ_LINE]) begin
        lines_r <= lines_r + 1'b1;
      end

      if (write && hit(i_paddr, REG_IRQ_STATUS) && i_pstrb[0]) begin
        irq_status_r <= (irq_status_r & ~i_pwdata[IRQ_W-1:0]) | i_irq_event;
      end else begin
        irq_status_r <= irq_status_r | i_irq_event;
      end

      if (write && hit(i_paddr, REG_IRQ_ENABLE) && i_pstrb[0]) begin
        irq_enable_r <= i_pwdata[IRQ_W-1:0];
      end

      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_enable      = enable_r;
  assign o_upd_pending = pending_r;
  assign o_cnt_clr     = cnt_clr_r;
  assign o_irq         = irq_r;

  // Global staged settings
  word_t stg_spatial_r;
  word_t stg_line_r;
  word_t stg_period_r;
  word_t stg_line_count_r;
  word_t stg_dither_r;
  word_t stg_coinc_r;
  word_t stg_blank_r;
  word_t stg_peak_r;
  word_t stg_flash_r;
  word_t act_spatial;
  word_t act_line;
  word_t act_period;
  word_t act_dither;
  word_t act_coinc;
  word_t act_blank;
  word_t act_peak;
  word_t act_flash;

  assign act_spatial = clamp_spatial(stg_spatial_r);
  assign act_line    = clamp_line(stg_line_r);
  assign act_period  = clamp_period(stg_period_r);
  assign act_dither  = clamp_dither(stg_dither_r);
  assign act_coinc   = clamp_coinc(stg_coinc_r);
  assign act_blank   = clamp_blank(stg_blank_r);
  assign act_peak    = clamp_peak(stg_peak_r);
  assign act_flash   = clamp_flash(stg_flash_r);

  function automatic word_t staged(word_t current, word_t clamped, logic apply, logic wr,
                                   word_t data, logic [APB_DATA_W/8-1:0] strb, word_t bits);
    word_t result;
    result = apply ? clamped : current;
    if (wr) begin
      result = merge(result, data, strb) & bits;
    end
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stg_spatial_r    <= RST_SPATIAL;
      stg_line_r       <= RST_LINE;
      stg_period_r     <= word_t'(RST_PERIOD);
      stg_line_count_r <= '0;
      stg_dither_r     <= RST_DITHER;
      stg_coinc_r      <= RST_COINC;
      stg_blank_r      <= '0;
      stg_peak_r       <= RST_PEAK;
      stg_flash_r      <= RST_FLASH;
    end else begin
      stg_spatial_r <= staged(
          stg_spatial_r,
          act_spatial,
          i_apply,
          write && hit(
              i_paddr, REG_SPATIAL
          ),
          i_pwdata,
          i_pstrb,
          SPATIAL_BITS
      );
      stg_line_r <= staged(
          stg_line_r,
          act_line,
          i_apply,
          write && hit(
              i_paddr, REG_LINE
          ),
          i_pwdata,
          i_pstrb,
          LINE_BITS
      );
      stg_period_r <= staged(
          stg_period_r,
          act_period,
          i_apply,
          write && hit(
              i_paddr, REG_PERIOD
          ),
          i_pwdata,
          i_pstrb,
          PERIOD_BITS
      );
      stg_line_count_r <= staged(
          stg_line_count_r,
          stg_line_count_r,
          i_apply,
          write && hit(
              i_paddr, REG_LINE_COUNT
          ),
          i_pwdata,
          i_pstrb,
          LINE_COUNT_BITS
      );
      stg_dither_r <= staged(
          stg_dither_r,
          act_dither,
          i_apply,
          write && hit(
              i_paddr, REG_DITHER
          ),
          i_pwdata,
          i_pstrb,
          DITHER_BITS
      );
      stg_coinc_r <= staged(
          stg_coinc_r,
          act_coinc,
          i_apply,
          write && hit(
              i_paddr, REG_COINC
          ),
          i_pwdata,
          i_pstrb,
          COINC_BITS
      );
      stg_blank_r <= staged(
          stg_blank_r,
          act_blank,
          i_apply,
          write && hit(
              i_paddr, REG_BLANK
          ),
          i_pwdata,
          i_pstrb,
          BLANK_BITS
      );
      stg_peak_r <= staged(
          stg_peak_r,
          act_peak,
          i_apply,
          write && hit(
              i_paddr, REG_PEAK
          ),
          i_pwdata,
          i_pstrb,
          PEAK_BITS
      );
      stg_flash_r <= staged(
          stg_flash_r,
          act_flash,
          i_apply,
          write && hit(
              i_paddr, REG_FLASH
          ),
          i_pwdata,
          i_pstrb,
          FLASH_BITS
      );
    end
  end

  cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r.kc         <= RST_KC;
      cfg_r.kf         <= RST_KF;
      cfg_r.period     <= RST_PERIOD;
      cfg_r.line_count <= '0;
      cfg_r.seed       <= RST_SEED;
      cfg_r.dither_en  <= 1'b0;
      cfg_r.coinc_n    <= RST_COINC_N;
      cfg_r.window     <= RST_WINDOW;
      cfg_r.holdoff    <= RST_HOLDOFF;
      cfg_r.blank      <= '0;
      cfg_r.boxcar     <= RST_BOXCAR;
      cfg_r.cfar_k     <= RST_CFAR_K;
      cfg_r.min_sep    <= RST_MIN_SEP;
      cfg_r.flash      <= 1'b0;
      cfg_r.row_settle <= RST_ROW_SETTLE;
      cfg_r.sp_mode    <= RST_SP_MODE;
      cfg_r.sp_n       <= RST_SP_N;
      cfg_r.sp_win     <= RST_SP_WIN;
    end else if (i_apply) begin
      cfg_r.kc         <= act_line[7:0];
      cfg_r.kf         <= act_line[15:8];
      cfg_r.period     <= act_period[15:0];
      cfg_r.line_count <= stg_line_count_r[15:0];
      cfg_r.seed       <= act_dither[15:0];
      cfg_r.dither_en  <= act_dither[16];
      cfg_r.coinc_n    <= act_coinc[4:0];
      cfg_r.window     <= act_coinc[13:8];
      cfg_r.holdoff    <= act_coinc[21:16];
      cfg_r.blank      <= act_blank[FINE_W-1:0];
      cfg_r.boxcar     <= act_peak[2:0];
      cfg_r.cfar_k     <= act_peak[15:8];
      cfg_r.min_sep    <= act_peak[21:16];
      cfg_r.flash      <= act_flash[0];
      cfg_r.row_settle <= act_flash[15:8];
      cfg_r.sp_mode    <= act_spatial[1:0];
      cfg_r.sp_n       <= act_spatial[12:8];
      cfg_r.sp_win     <= act_spatial[19:16];
    end
  end

  assign o_cfg = cfg_r;

  // MODE is masked to zero in staging when ROWS is 1, so no change shows
  assign o_mode_change = (stg_flash_r[0] != cfg_r.flash);

  // Walk table, every value legal
  walk_t stg_walk_r;
  walk_t walk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stg_walk_r <= '0;
      walk_r     <= '0;
    end else begin
      for (int entry = 0; entry < WALK_ENTRIES; entry++) begin
        if (write && walk_sel && walk_idx == 5'(entry)) begin
          stg_walk_r[entry] <= WALK_W'(merge(word_t'(stg_walk_r[entry]), i_pwdata, i_pstrb));
        end
      end
      if (i_apply) begin
        walk_r <= stg_walk_r;
      end
    end
  end

  assign o_walk = walk_r;

  // Row of the per-pixel settings in the channel block, acting at once
  logic [ROW_W-1:0] pix_row_r;
  logic [ROW_W-1:0] pix_row_data;

  assign pix_row_data = ROW_W'(merge(word_t'(pix_row_r), i_pwdata, i_pstrb));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pix_row_r <= '0;
    end else if (write && hit(i_paddr, REG_PIX_ROW)) begin
      pix_row_r <= (32'(pix_row_data) >= ROWS) ? LAST_ROW : pix_row_data;
    end
  end

  // Pixel settings, every value legal
  ch_cfg_t [ROWS-1:0][NUM_CH-1:0] stg_pix_r;
  ch_cfg_t [ROWS-1:0][NUM_CH-1:0] pix_r;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_pix
      logic pix_write;

      assign pix_write = write && ch_sel && (ch_idx == 5'(ch)) && (pix_row_r == ROW_W'(row));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          stg_pix_r[row][ch].mask <= '1;
          stg_pix_r[row][ch].t0   <= '0;
          stg_pix_r[row][ch].cal  <= '0;
          pix_r[row][ch].mask     <= '1;
          pix_r[row][ch].t0       <= '0;
          pix_r[row][ch].cal      <= '0;
        end else begin
          if (pix_write && ch_word == REG_CH_MASK) begin
            stg_pix_r[row][ch].mask <=
                SPADS'(merge(word_t'(stg_pix_r[row][ch].mask), i_pwdata, i_pstrb));
          end
          if (pix_write && ch_word == REG_CH_T0) begin
            stg_pix_r[row][ch].t0 <=
                T0_W'(merge(word_t'(stg_pix_r[row][ch].t0), i_pwdata, i_pstrb));
          end
          if (pix_write && ch_word == REG_CH_CAL) begin
            stg_pix_r[row][ch].cal <=
                CAL_W'(merge(word_t'(stg_pix_r[row][ch].cal), i_pwdata, i_pstrb));
          end
          if (i_apply) begin
            pix_r[row][ch] <= stg_pix_r[row][ch];
          end
        end
      end
    end
  end

  assign o_pix_cfg = pix_r;

  // Usable neighbours of every pixel
  // Each adjacent pair of a row shares one T0 comparison. Taken from the
  // active copies, the result follows an apply in the second cycle after it.
  function automatic logic within_skew(logic [T0_W-1:0] first, logic [T0_W-1:0] second);
    logic [T0_W-1:0] gap;
    gap = (first >= second) ? first - second : second - first;
    return gap <= T0_W'(SKEW_MAX);
  endfunction

  // Reset settings: every SPAD enabled and every T0 equal
  function automatic logic [ROWS-1:0][NUM_CH-1:0][1:0] reset_usable();
    logic [ROWS-1:0][NUM_CH-1:0][1:0] result;
    result = '0;
    for (int row = 0; row < ROWS; row++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        result[row][ch][NBR_LO] = (ch > 0) && (SPADS >= RST_SP_N);
        result[row][ch][NBR_HI] = (ch < NUM_CH - 1) && (SPADS >= RST_SP_N);
      end
    end
    return result;
  endfunction

  localparam logic [ROWS-1:0][NUM_CH-1:0][1:0] RST_USABLE = reset_usable();

  logic [ROWS-1:0][NUM_CH-1:0] sp_enough;
  logic [ROWS-1:0][NUM_CH-1:0] sp_near_hi;
  logic [ROWS-1:0][NUM_CH-1:0][1:0] sp_usable;
  logic [ROWS-1:0][NUM_CH-1:0][1:0] sp_usable_r;

  for (genvar row = 0; row < ROWS; row++) begin : g_sp_row
    for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_sp_pix
      assign sp_enough[row][ch] = ($countones(pix_r[row][ch].mask) >= 32'(cfg_r.sp_n));

      if (ch < NUM_CH - 1) begin : g_pair
        assign sp_near_hi[row][ch] = within_skew(pix_r[row][ch].t0, pix_r[row][ch+1].t0);
        assign sp_usable[row][ch][NBR_HI] = sp_near_hi[row][ch] && sp_enough[row][ch+1];
      end else begin : g_last
        assign sp_near_hi[row][ch] = 1'b0;
        assign sp_usable[row][ch][NBR_HI] = 1'b0;
      end

      if (ch > 0) begin : g_lower
        assign sp_usable[row][ch][NBR_LO] = sp_near_hi[row][ch-1] && sp_enough[row][ch-1];
      end else begin : g_first
        assign sp_usable[row][ch][NBR_LO] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_usable_r <= RST_USABLE;
    end else begin
      sp_usable_r <= sp_usable;
    end
  end

  assign o_sp_usable = sp_usable_r;

  // Alarm thresholds, per channel whatever the row
  stat_thr_t [NUM_CH-1:0] thr_r;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    logic ch_write;

    assign ch_write = write && ch_sel && (ch_idx == 5'(ch));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        thr_r[ch] <= '0;
      end else if (ch_write && ch_word == REG_CH_ALARM) begin
        thr_r[ch] <= stat_thr_t'(merge(word_t'(thr_r[ch]), i_pwdata, i_pstrb));
      end
    end
  end

  assign o_stat_thr = thr_r;

  // Histogram readout
  logic [AXI_ADDR_W-1:DMA_ALIGN_W] dma_base_r;
  logic [NUM_CH-1:0] dma_mask_r;
  word_t dma_base_word;
  logic arm_write;

  assign dma_base_word = {dma_base_r, DMA_ALIGN_W'(0)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dma_base_r <= '0;
      dma_mask_r <= '0;
    end else begin
      if (write && hit(i_paddr, REG_DMA_BASE)) begin
        dma_base_r <=
            (AXI_ADDR_W - DMA_ALIGN_W)'(merge(dma_base_word, i_pwdata, i_pstrb) >> DMA_ALIGN_W);
      end
      if (write && hit(i_paddr, REG_DMA_MASK)) begin
        dma_mask_r <= NUM_CH'(merge(word_t'(dma_mask_r), i_pwdata, i_pstrb));
      end
    end
  end

  // The readout takes the arm only in an access phase that sees it idle
  assign o_dma_cfg.base = dma_base_word;
  assign o_dma_cfg.mask = dma_mask_r;
  assign arm_write = write && hit(i_paddr, REG_DMA_CTRL) && i_pstrb[0] && i_pwdata[0];
  assign o_dma_arm = arm_write && !i_dma_status.busy;

  // Statistics
  logic [STAT_PERIOD_W-1:0] stat_period_r;
  logic [NUM_CH-1:0] alarm_clr;

  assign alarm_clr = NUM_CH'(merge('0, i_pwdata, i_pstrb));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_period_r <= '0;
    end else if (write && hit(i_paddr, REG_STAT_PERIOD)) begin
      stat_period_r <= STAT_PERIOD_W'(merge(word_t'(stat_period_r), i_pwdata, i_pstrb));
    end
  end

  // A write restarts the period even when no byte lane is strobed
  assign o_stat_period = stat_period_r;
  assign o_stat_restart = write && hit(i_paddr, REG_STAT_PERIOD);
  assign o_alarm_clr_noret = (write && hit(i_paddr, REG_ALARM_NORET)) ? alarm_clr : '0;
  assign o_alarm_clr_sat = (write && hit(i_paddr, REG_ALARM_SAT)) ? alarm_clr : '0;

  // Read data
  typedef struct packed {
    ch_cfg_t stg;
    stat_thr_t thr;
    logic [31:0] singles;
    logic [31:0] accepts;
    stat_snap_t snap;
    logic [AMB_W-1:0] ambient;
  } ch_view_t;

  ch_cfg_t [NUM_CH-1:0] stg_row;
  ch_view_t [CH_SLOTS-1:0] views;
  ch_view_t view;
  word_t ch_rdata;
  word_t st_rdata;
  word_t dma_status_rdata;
  word_t rdata;

  // Staging of the pixels in the PIX_ROW row
  always_comb begin
    stg_row = stg_pix_r[0];
    for (int row = 1; row < ROWS; row++) begin
      if (pix_row_r == ROW_W'(row)) begin
        stg_row = stg_pix_r[row];
      end
    end
  end

  for (genvar slot = 0; slot < CH_SLOTS; slot++) begin : g_view
    if (slot < NUM_CH) begin : g_used
      assign views[slot] = '{
              stg: stg_row[slot],
              thr: thr_r[slot],
              singles: i_singles[slot],
              accepts: i_accepts[slot],
              snap: i_stat_snap[slot],
              ambient: i_stat_ambient[slot]
          };
    end else begin : g_unused
      assign views[slot] = '0;
    end
  end

  // One channel mux shared by both blocks, then the word
  assign view = views[ch_idx];
  assign dma_status_rdata = {26'd0, i_dma_status.err, 2'd0, i_dma_status.done, i_dma_status.busy};

  always_comb begin
    unique case (ch_word)
      REG_CH_MASK:    ch_rdata = word_t'(view.stg.mask);
      REG_CH_T0:      ch_rdata = word_t'(view.stg.t0);
      REG_CH_CAL:     ch_rdata = word_t'(view.stg.cal);
      REG_CH_ALARM:   ch_rdata = word_t'(view.thr);
      REG_CH_SINGLES: ch_rdata = view.singles;
      REG_CH_ACCEPTS: ch_rdata = view.accepts;
      default:        ch_rdata = '0;
    endcase
  end

  always_comb begin
    unique case (ch_word)
      REG_ST_SINGLES_LO: st_rdata = view.snap.singles[31:0];
      REG_ST_SINGLES_HI: st_rdata = word_t'(view.snap.singles[STAT_SINGLES_W-1:32]);
      REG_ST_ACCEPTS_LO: st_rdata = view.snap.accepts[31:0];
      REG_ST_ACCEPTS_HI: st_rdata = word_t'(view.snap.accepts[STAT_ACCEPTS_W-1:32]);
      REG_ST_NORET:      st_rdata = word_t'(view.snap.noret);
      REG_ST_SAT:        st_rdata = word_t'(view.snap.sat);
      REG_ST_AMBIENT:    st_rdata = word_t'(view.ambient);
      default:           st_rdata = '0;
    endcase
  end

  always_comb begin
    unique case (i_paddr)
      REG_ID:          rdata = ID_VALUE;
      REG_BUILD:       rdata = BUILD_VALUE;
      REG_CTRL:        rdata = {30'd0, pending_r, enable_r};
      REG_STATUS:      rdata = {lines_r, 14'd0, pending_r, i_busy};
      REG_IRQ_STATUS:  rdata = word_t'(irq_status_r);
      REG_IRQ_ENABLE:  rdata = word_t'(irq_enable_r);
      REG_PIX_ROW:     rdata = word_t'(pix_row_r);
      REG_SPATIAL:     rdata = stg_spatial_r;
      REG_LINE:        rdata = stg_line_r;
      REG_PERIOD:      rdata = stg_period_r;
      REG_LINE_COUNT:  rdata = stg_line_count_r;
      REG_DITHER:      rdata = stg_dither_r;
      REG_COINC:       rdata = stg_coinc_r;
      REG_BLANK:       rdata = stg_blank_r;
      REG_PEAK:        rdata = stg_peak_r;
      REG_FLASH:       rdata = stg_flash_r;
      REG_STAT_PERIOD: rdata = word_t'(stat_period_r);
      REG_STAT_STATUS: rdata = word_t'(i_stat_periods);
      REG_ALARM_NORET: rdata = word_t'(i_alarm_noret);
      REG_ALARM_SAT:   rdata = word_t'(i_alarm_sat);
      REG_DMA_BASE:    rdata = dma_base_word;
      REG_DMA_MASK:    rdata = word_t'(dma_mask_r);
      REG_DMA_STATUS:  rdata = dma_status_rdata;
      REG_DMA_ADDR:    rdata = i_dma_status.addr;
      default: begin
        if (walk_sel) begin
          rdata = word_t'(stg_walk_r[walk_idx]);
        end else if (ch_mapped) begin
          rdata = ch_rdata;
        end else if (st_mapped) begin
          rdata = st_rdata;
        end else begin
          rdata = '0;
        end
      end
    endcase
  end

  assign o_pready  = pready_r;
  assign o_prdata  = (access && !i_pwrite && mapped) ? rdata : '0;
  assign o_pslverr = access && !mapped;

  // Assertions
  a_irq_bits :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      (irq_status_r & ~IRQ_BITS[IRQ_W-1:0]) == '0);
  a_pready_reset :
  assert property (@(posedge i_clk) !i_port_rst_n |=> !o_pready);
  a_penable_setup :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_psel && !i_penable |=> i_psel && i_penable);
  a_arm_idle :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_dma_arm |-> write && !i_dma_status.busy);
  a_stat_writes :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_stat_restart || o_alarm_clr_noret != '0 || o_alarm_clr_sat != '0 |-> write);
  a_active_legal :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_apply |=> cfg_r.kc != '0 && cfg_r.kf != '0 && cfg_r.period >= 16'(PERIOD_MIN) && cfg_r.seed != '0
      && cfg_r.holdoff >= 6'(HOLDOFF_MIN) && cfg_r.holdoff <= 6'(HOLDOFF_MAX)
      && cfg_r.boxcar != '0 && cfg_r.boxcar <= 3'd4 && cfg_r.blank <= BLANK_MAX);
  a_spatial_legal :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      cfg_r.sp_mode <= SP_MODE_W'(2) && cfg_r.sp_n != '0 && 32'(cfg_r.sp_n) <= SPADS
      && cfg_r.sp_win <= SP_WIN_W'(SP_WIN_MAX));
  a_pix_row_range :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) 32'(pix_row_r) < ROWS);
  a_line_only :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      ROWS > 1 || (!cfg_r.flash && !stg_flash_r[0] && !o_mode_change));
  a_mode_change :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_apply && o_mode_change |=> cfg_r.flash != $past(
      cfg_r.flash
  ));

  // Usable neighbours move only in the second cycle after an apply
  a_sp_stable :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) $changed(
      sp_usable_r
  ) |-> $past(
      i_apply, 2
  ));

  for (genvar row = 0; row < ROWS; row++) begin : g_sp_check
    a_sp_edges :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        !sp_usable_r[row][0][NBR_LO] && !sp_usable_r[row][NUM_CH-1][NBR_HI]);
  end

endmodule
