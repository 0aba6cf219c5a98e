// Staged settings of the register file. Each keeps a staging copy for
// software and an active copy for the units, and an apply from the sequencer
// clamps every staging field to its legal range and copies it over. The
// per-pixel settings are reached through the channel block at the row in
// PIX_ROW.
module clm_regs_settings
  import clm_pkg::*;
  import clm_regs_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_port_rst_n,
    input  logic                                   i_write,
    input  logic    [  APB_ADDR_W-1:0]             i_paddr,
    input  logic    [  APB_DATA_W-1:0]             i_pwdata,
    input  logic    [APB_DATA_W/8-1:0]             i_pstrb,
    input  logic                                   i_walk_sel,
    input  logic                                   i_ch_sel,
    input  logic                                   i_apply,
    output logic                                   o_mode_change,
    output cfg_t                                   o_cfg,
    output walk_t                                  o_walk,
    output ch_cfg_t [        ROWS-1:0][NUM_CH-1:0] o_pix_cfg,
    output logic    [       ROW_W-1:0]             o_pix_row,
    output ch_cfg_t [      NUM_CH-1:0]             o_stg_row,
    output walk_t                                  o_stg_walk,
    output logic    [  APB_DATA_W-1:0]             o_stg_spatial,
    output logic    [  APB_DATA_W-1:0]             o_stg_line,
    output logic    [  APB_DATA_W-1:0]             o_stg_period,
    output logic    [  APB_DATA_W-1:0]             o_stg_line_count,
    output logic    [  APB_DATA_W-1:0]             o_stg_dither,
    output logic    [  APB_DATA_W-1:0]             o_stg_coinc,
    output logic    [  APB_DATA_W-1:0]             o_stg_blank,
    output logic    [  APB_DATA_W-1:0]             o_stg_peak,
    output logic    [  APB_DATA_W-1:0]             o_stg_flash,
    output logic    [  APB_DATA_W-1:0]             o_stg_bloom,
    output logic    [  APB_DATA_W-1:0]             o_stg_bloom_src
);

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

  localparam logic [FINE_W-1:0] BLANK_MAX = FINE_W'(GATE_BINS - 1);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS - 1);

  localparam word_t RST_SPATIAL = {12'd0, RST_SP_WIN, 3'd0, RST_SP_N, 6'd0, RST_SP_MODE};
  localparam word_t RST_LINE = {16'd0, RST_KF, RST_KC};
  localparam word_t RST_DITHER = {15'd0, 1'b0, RST_SEED};
  localparam word_t RST_COINC = {10'd0, RST_HOLDOFF, 2'd0, RST_WINDOW, 3'd0, RST_COINC_N};
  localparam word_t RST_PEAK = {10'd0, RST_MIN_SEP, RST_CFAR_K, 5'd0, RST_BOXCAR};
  localparam word_t RST_FLASH = {16'd0, RST_ROW_SETTLE, 8'd0};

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

  // Address fields, as decoded in clm_regs
  logic [4:0] walk_idx;
  logic [4:0] ch_idx;
  logic [4:0] ch_word;

  assign walk_idx = i_paddr[6:2];
  assign ch_idx   = i_paddr[9:5];
  assign ch_word  = i_paddr[4:0];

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
          i_write && hit(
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
          i_write && hit(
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
          i_write && hit(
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
          i_write && hit(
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
          i_write && hit(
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
          i_write && hit(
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
          i_write && hit(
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
          i_write && hit(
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
          i_write && hit(
              i_paddr, REG_FLASH
          ),
          i_pwdata,
          i_pstrb,
          FLASH_BITS
      );
    end
  end

  // Blooming settings, staged and clamped in a unit of their own
  logic [  BL_MODE_W-1:0] bl_mode;
  logic [BL_RADIUS_W-1:0] bl_radius;
  logic [ BL_SHIFT_W-1:0] bl_shift;
  logic [   BL_TOL_W-1:0] bl_tol;
  logic [INTENSITY_W-1:0] bl_src_min;

  clm_regs_bloom u_bloom (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_port_rst_n   (i_port_rst_n),
      .i_write        (i_write),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_apply        (i_apply),
      .o_stg_bloom    (o_stg_bloom),
      .o_stg_bloom_src(o_stg_bloom_src),
      .o_mode         (bl_mode),
      .o_radius       (bl_radius),
      .o_shift        (bl_shift),
      .o_tol          (bl_tol),
      .o_src_min      (bl_src_min)
  );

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
      cfg_r.bl_mode    <= RST_BL_MODE;
      cfg_r.bl_radius  <= RST_BL_RADIUS;
      cfg_r.bl_shift   <= RST_BL_SHIFT;
      cfg_r.bl_tol     <= RST_BL_TOL;
      cfg_r.bl_src_min <= RST_BL_SRC_MIN;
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
      cfg_r.bl_mode    <= bl_mode;
      cfg_r.bl_radius  <= bl_radius;
      cfg_r.bl_shift   <= bl_shift;
      cfg_r.bl_tol     <= bl_tol;
      cfg_r.bl_src_min <= bl_src_min;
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
        if (i_write && i_walk_sel && walk_idx == 5'(entry)) begin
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
    end else if (i_write && hit(i_paddr, REG_PIX_ROW)) begin
      pix_row_r <= (32'(pix_row_data) >= ROWS) ? LAST_ROW : pix_row_data;
    end
  end

  // Pixel settings, every value legal
  ch_cfg_t [ROWS-1:0][NUM_CH-1:0] stg_pix_r;
  ch_cfg_t [ROWS-1:0][NUM_CH-1:0] pix_r;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_pix
      logic pix_write;

      assign pix_write = i_write && i_ch_sel && (ch_idx == 5'(ch)) && (pix_row_r == ROW_W'(row));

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

  // Staging of the pixels in the PIX_ROW row
  ch_cfg_t [NUM_CH-1:0] stg_row;

  always_comb begin
    stg_row = stg_pix_r[0];
    for (int row = 1; row < ROWS; row++) begin
      if (pix_row_r == ROW_W'(row)) begin
        stg_row = stg_pix_r[row];
      end
    end
  end

  // Staging copies for the read data
  assign o_pix_row        = pix_row_r;
  assign o_stg_row        = stg_row;
  assign o_stg_walk       = stg_walk_r;
  assign o_stg_spatial    = stg_spatial_r;
  assign o_stg_line       = stg_line_r;
  assign o_stg_period     = stg_period_r;
  assign o_stg_line_count = stg_line_count_r;
  assign o_stg_dither     = stg_dither_r;
  assign o_stg_coinc      = stg_coinc_r;
  assign o_stg_blank      = stg_blank_r;
  assign o_stg_peak       = stg_peak_r;
  assign o_stg_flash      = stg_flash_r;

  // Assertions
  a_active_legal :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_apply |=> cfg_r.kc != '0 && cfg_r.kf != '0 && cfg_r.period >= 16'(PERIOD_MIN) && cfg_r.seed != '0
      && cfg_r.holdoff >= 6'(HOLDOFF_MIN) && cfg_r.holdoff <= 6'(HOLDOFF_MAX)
      && cfg_r.boxcar != '0 && cfg_r.boxcar <= 3'd4 && cfg_r.blank <= BLANK_MAX);
  a_spatial_legal :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      cfg_r.sp_mode <= SP_MODE_W'(2) && cfg_r.sp_n != '0 && 32'(cfg_r.sp_n) <= SPADS
      && cfg_r.sp_win <= SP_WIN_W'(SP_WIN_MAX));
  a_bloom_legal :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      cfg_r.bl_mode <= BL_MODE_W'(2) && cfg_r.bl_radius != '0
      && cfg_r.bl_radius <= BL_RADIUS_W'(BL_RADIUS_MAX) && cfg_r.bl_shift != '0
      && cfg_r.bl_shift <= BL_SHIFT_W'(BL_SHIFT_MAX));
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

endmodule
