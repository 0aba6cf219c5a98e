// One receiver channel, from the sampled hits to the fine histogram
module clm_chan
  import clm_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  shot_t                                   i_shot,
    input  cfg_t                                    i_cfg,
    input  ch_cfg_t    [       ROWS-1:0]            i_pix_cfg,
    input  logic       [      SPADS-1:0][  SUB-1:0] i_hit,
    input  logic       [       ROWS-1:0][      1:0] i_sp_usable,
    input  sp_flag_t                                i_sp_flag_lo,
    input  sp_flag_t                                i_sp_flag_hi,
    output sp_flag_t                                o_sp_flag,
    input  logic                                    i_cnt_clr,
    output logic                                    o_idle,
    output logic       [           31:0]            o_singles,
    output logic       [           31:0]            o_accepts,
    output stat_cnt_t                               o_stat_cnt,
    output logic                                    o_zone_load,
    output logic       [      AMB_W-1:0]            o_ambient,
    output logic                                    o_ready,
    output fine_info_t                              o_info,
    input  logic                                    i_done,
    input  logic       [     ZONE_W-1:0]            i_rd_zone,
    input  logic       [ ZONE_IDX_W-1:0]            i_rd_idx_a,
    input  logic       [ ZONE_IDX_W-1:0]            i_rd_idx_b,
    output logic       [  LANE_BINS-1:0][BIN_W-1:0] o_rd_bins_a,
    output logic       [  LANE_BINS-1:0][BIN_W-1:0] o_rd_bins_b,
    input  logic                                    i_dma_req,
    input  logic                                    i_dma_bank,
    input  logic       [BANK_ADDR_W-1:0]            i_dma_addr,
    output logic                                    o_dma_gnt,
    output logic                                    o_dma_valid,
    output logic       [     WORD_W-1:0]            o_dma_data,
    output logic       [            1:0]            o_bank_readable,
    output logic       [            1:0]            o_bank_lost
);

  // Local copy of the settings
  // The active settings fan out to every channel, so each channel takes its
  // own registered copy. They change only between lines, so the extra cycle
  // is never seen.
  cfg_t               cfg_r;
  ch_cfg_t [ROWS-1:0] pix_cfg_r;

  always_ff @(posedge i_clk) begin
    cfg_r     <= i_cfg;
    pix_cfg_r <= i_pix_cfg;
  end

  gate_t                     gate;
  gate_t                     spatial_gate;
  logic      [      SUB-1:0] confirm;
  event_t                    event_s;
  zone_set_t                 zones;
  logic      [SINGLES_W-1:0] singles_inc;
  logic                      tap_valid;
  logic      [CH_ADDR_W-1:0] tap_addr;
  logic      [    ROW_W-1:0] tap_row;
  logic      [   WORD_W-1:0] tap_data;
  logic      [    ROW_W-1:0] zone_row;

  clm_fe u_fe (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_shot   (i_shot),
      .i_cfg    (cfg_r),
      .i_pix_cfg(pix_cfg_r),
      .i_hit    (i_hit),
      .o_gate   (gate),
      .o_idle   (o_idle)
  );

  clm_spatial u_spatial (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (cfg_r),
      .i_usable (i_sp_usable),
      .i_gate   (gate),
      .o_flag   (o_sp_flag),
      .i_flag_lo(i_sp_flag_lo),
      .i_flag_hi(i_sp_flag_hi),
      .o_gate   (spatial_gate),
      .o_confirm(confirm)
  );

  clm_coinc u_coinc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg_r),
      .i_gate       (spatial_gate),
      .i_confirm    (confirm),
      .i_cnt_clr    (i_cnt_clr),
      .o_event      (event_s),
      .o_singles    (o_singles),
      .o_accepts    (o_accepts),
      .o_singles_inc(singles_inc)
  );

  // Statistics counts
  // The singles of a beat leave the detector one cycle before its event, so
  // they take one more register here to travel with it.
  logic [SINGLES_W-1:0] singles_inc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      singles_inc_r <= '0;
    end else begin
      singles_inc_r <= singles_inc;
    end
  end

  always_comb begin
    o_stat_cnt         = '0;
    o_stat_cnt.valid   = event_s.valid;
    o_stat_cnt.parity  = event_s.phase.parity;
    o_stat_cnt.accept  = event_s.hit;
    o_stat_cnt.singles = singles_inc_r;
  end

  clm_chist u_chist (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_event        (event_s),
      .o_tap_valid    (tap_valid),
      .o_tap_addr     (tap_addr),
      .o_tap_row      (tap_row),
      .o_tap_data     (tap_data),
      .i_dma_req      (i_dma_req),
      .i_dma_bank     (i_dma_bank),
      .i_dma_addr     (i_dma_addr),
      .o_dma_gnt      (o_dma_gnt),
      .o_dma_valid    (o_dma_valid),
      .o_dma_data     (o_dma_data),
      .o_bank_readable(o_bank_readable),
      .o_bank_lost    (o_bank_lost)
  );

  clm_peak u_peak (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (cfg_r),
      .i_tap_valid(tap_valid),
      .i_tap_addr (tap_addr),
      .i_tap_row  (tap_row),
      .i_tap_data (tap_data),
      .o_zone_load(o_zone_load),
      .o_zone_row (zone_row),
      .o_zones    (zones),
      .o_ambient  (o_ambient)
  );

  clm_fhist u_fhist (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (cfg_r),
      .i_event    (event_s),
      .i_zone_load(o_zone_load),
      .i_zone_row (zone_row),
      .i_zones    (zones),
      .o_ready    (o_ready),
      .o_info     (o_info),
      .i_done     (i_done),
      .i_rd_zone  (i_rd_zone),
      .i_rd_idx_a (i_rd_idx_a),
      .i_rd_idx_b (i_rd_idx_b),
      .o_rd_bins_a(o_rd_bins_a),
      .o_rd_bins_b(o_rd_bins_b)
  );

endmodule
