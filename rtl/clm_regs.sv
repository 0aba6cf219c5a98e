// APB4 register file. Staged settings keep a staging copy for software and
// an active copy for the units, and an apply from the sequencer clamps every
// staging field to its legal range and copies it over. Accesses complete
// without wait states, so reads are decoded in the access phase.
module clm_regs
  import clm_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_port_rst_n,
    input  logic                             i_psel,
    input  logic                             i_penable,
    input  logic                             i_pwrite,
    input  logic    [  APB_ADDR_W-1:0]       i_paddr,
    input  logic    [  APB_DATA_W-1:0]       i_pwdata,
    input  logic    [APB_DATA_W/8-1:0]       i_pstrb,
    output logic    [  APB_DATA_W-1:0]       o_prdata,
    output logic                             o_pready,
    output logic                             o_pslverr,
    input  logic                             i_apply,
    output logic                             o_upd_pending,
    output logic                             o_enable,
    input  logic                             i_enable_clr,
    input  logic                             i_busy,
    input  logic    [       IRQ_W-1:0]       i_irq_event,
    output logic                             o_irq,
    output cfg_t                             o_cfg,
    output walk_t                            o_walk,
    output ch_cfg_t [      NUM_CH-1:0]       o_ch_cfg,
    output logic                             o_cnt_clr,
    input  logic    [      NUM_CH-1:0][31:0] i_singles,
    input  logic    [      NUM_CH-1:0][31:0] i_accepts
);

  typedef logic [APB_DATA_W-1:0] word_t;

  // Defined bits of the staged registers
  localparam word_t LINE_BITS = 32'h0000_FFFF;
  localparam word_t PERIOD_BITS = 32'h0000_FFFF;
  localparam word_t LINE_COUNT_BITS = 32'h0000_FFFF;
  localparam word_t DITHER_BITS = 32'h0001_FFFF;
  localparam word_t COINC_BITS = 32'h003F_3F1F;
  localparam word_t BLANK_BITS = 32'h0000_1FFF;
  localparam word_t PEAK_BITS = 32'h003F_FF07;
  localparam word_t IRQ_BITS = word_t'((1 << IRQ_W) - 1);

  localparam logic [FINE_W-1:0] BLANK_MAX = FINE_W'(GATE_BINS - 1);
  localparam logic [4:0] WALK_PAGE = 5'b00001;
  localparam logic [1:0] CH_PAGE = 2'b01;

  localparam word_t BUILD_VALUE = {4'd0, 4'(ZONES), 8'(WIN_MAX), 8'(SPADS), 8'(NUM_CH)};

  localparam word_t RST_LINE = {16'd0, RST_KF, RST_KC};
  localparam word_t RST_DITHER = {15'd0, 1'b0, RST_SEED};
  localparam word_t RST_COINC = {10'd0, RST_HOLDOFF, 2'd0, RST_WINDOW, 3'd0, RST_COINC_N};
  localparam word_t RST_PEAK = {10'd0, RST_MIN_SEP, RST_CFAR_K, 5'd0, RST_BOXCAR};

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

  // Access decode
  logic pready_r;
  logic access;
  logic write;
  logic aligned;
  logic [4:0] walk_idx;
  logic walk_sel;
  logic ch_sel;
  logic [4:0] ch_idx;
  logic [4:0] ch_word;
  logic ch_mapped;
  logic mapped;

  assign access = i_psel && i_penable && pready_r;
  assign write = access && i_pwrite;
  assign aligned = (i_paddr[1:0] == 2'b00);
  assign walk_idx = i_paddr[6:2];
  assign walk_sel = aligned && (i_paddr[11:7] == WALK_PAGE);
  assign ch_idx = i_paddr[9:5];
  assign ch_word = i_paddr[4:0];
  assign ch_sel = aligned && (i_paddr[11:10] == CH_PAGE) && (32'(ch_idx) < NUM_CH);
  assign ch_mapped = ch_sel && (ch_word == REG_CH_MASK || ch_word == REG_CH_T0
      || ch_word == REG_CH_CAL || ch_word == REG_CH_SINGLES || ch_word == REG_CH_ACCEPTS);

  always_comb begin
    unique case (i_paddr)
      REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_LINE,
          REG_PERIOD, REG_LINE_COUNT, REG_DITHER, REG_COINC, REG_BLANK, REG_PEAK:
      mapped = 1'b1;
      default: mapped = walk_sel || ch_mapped;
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
  word_t stg_line_r;
  word_t stg_period_r;
  word_t stg_line_count_r;
  word_t stg_dither_r;
  word_t stg_coinc_r;
  word_t stg_blank_r;
  word_t stg_peak_r;
  word_t act_line;
  word_t act_period;
  word_t act_dither;
  word_t act_coinc;
  word_t act_blank;
  word_t act_peak;

  assign act_line   = clamp_line(stg_line_r);
  assign act_period = clamp_period(stg_period_r);
  assign act_dither = clamp_dither(stg_dither_r);
  assign act_coinc  = clamp_coinc(stg_coinc_r);
  assign act_blank  = clamp_blank(stg_blank_r);
  assign act_peak   = clamp_peak(stg_peak_r);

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
      stg_line_r       <= RST_LINE;
      stg_period_r     <= word_t'(RST_PERIOD);
      stg_line_count_r <= '0;
      stg_dither_r     <= RST_DITHER;
      stg_coinc_r      <= RST_COINC;
      stg_blank_r      <= '0;
      stg_peak_r       <= RST_PEAK;
    end else begin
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
    end
  end

  assign o_cfg = cfg_r;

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

  // Channel settings, every value legal
  ch_cfg_t [NUM_CH-1:0] stg_ch_r;
  ch_cfg_t [NUM_CH-1:0] ch_r;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    logic ch_write;

    assign ch_write = write && ch_sel && (ch_idx == 5'(ch));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stg_ch_r[ch].mask <= '1;
        stg_ch_r[ch].t0   <= '0;
        stg_ch_r[ch].cal  <= '0;
        ch_r[ch].mask     <= '1;
        ch_r[ch].t0       <= '0;
        ch_r[ch].cal      <= '0;
      end else begin
        if (ch_write && ch_word == REG_CH_MASK) begin
          stg_ch_r[ch].mask <= SPADS'(merge(word_t'(stg_ch_r[ch].mask), i_pwdata, i_pstrb));
        end
        if (ch_write && ch_word == REG_CH_T0) begin
          stg_ch_r[ch].t0 <= T0_W'(merge(word_t'(stg_ch_r[ch].t0), i_pwdata, i_pstrb));
        end
        if (ch_write && ch_word == REG_CH_CAL) begin
          stg_ch_r[ch].cal <= CAL_W'(merge(word_t'(stg_ch_r[ch].cal), i_pwdata, i_pstrb));
        end
        if (i_apply) begin
          ch_r[ch] <= stg_ch_r[ch];
        end
      end
    end
  end

  assign o_ch_cfg = ch_r;

  // Read data
  word_t ch_rdata;
  word_t rdata;

  always_comb begin
    ch_rdata = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (ch_idx == 5'(ch)) begin
        unique case (ch_word)
          REG_CH_MASK:    ch_rdata = word_t'(stg_ch_r[ch].mask);
          REG_CH_T0:      ch_rdata = word_t'(stg_ch_r[ch].t0);
          REG_CH_CAL:     ch_rdata = word_t'(stg_ch_r[ch].cal);
          REG_CH_SINGLES: ch_rdata = i_singles[ch];
          REG_CH_ACCEPTS: ch_rdata = i_accepts[ch];
          default:        ch_rdata = '0;
        endcase
      end
    end
  end

  always_comb begin
    unique case (i_paddr)
      REG_ID:         rdata = ID_VALUE;
      REG_BUILD:      rdata = BUILD_VALUE;
      REG_CTRL:       rdata = {30'd0, pending_r, enable_r};
      REG_STATUS:     rdata = {lines_r, 14'd0, pending_r, i_busy};
      REG_IRQ_STATUS: rdata = word_t'(irq_status_r);
      REG_IRQ_ENABLE: rdata = word_t'(irq_enable_r);
      REG_LINE:       rdata = stg_line_r;
      REG_PERIOD:     rdata = stg_period_r;
      REG_LINE_COUNT: rdata = stg_line_count_r;
      REG_DITHER:     rdata = stg_dither_r;
      REG_COINC:      rdata = stg_coinc_r;
      REG_BLANK:      rdata = stg_blank_r;
      REG_PEAK:       rdata = stg_peak_r;
      default: begin
        if (walk_sel) begin
          rdata = word_t'(stg_walk_r[walk_idx]);
        end else if (ch_mapped) begin
          rdata = ch_rdata;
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
  a_active_legal :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_apply |=> cfg_r.kc != '0 && cfg_r.kf != '0 && cfg_r.period >= 16'(PERIOD_MIN) && cfg_r.seed != '0
      && cfg_r.holdoff >= 6'(HOLDOFF_MIN) && cfg_r.holdoff <= 6'(HOLDOFF_MAX)
      && cfg_r.boxcar != '0 && cfg_r.boxcar <= 3'd4 && cfg_r.blank <= BLANK_MAX);

endmodule
