// Ranging lane, serving its channels one after the other
//
// Stage A streams the 64 data bins of a zone from the fine histogram, turns
// them into rates in one half of a double zone buffer and hands a summary of
// the zone to stage B. Stage B ranges the previous zone from the other half
// over 16 cycles, so both stages take a new zone every 16 cycles.
module clm_rng_lane
  import clm_pkg::*;
  import clm_rng_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned NCH  = 1
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  cfg_t                                                  i_cfg,
    input  walk_t                                                 i_walk,
    input  logic       [       NCH-1:0][     ROWS-1:0][CAL_W-1:0] i_cal,
    input  logic       [       NCH-1:0]                           i_ready,
    input  fine_info_t [       NCH-1:0]                           i_info,
    output logic       [       NCH-1:0]                           o_done,
    output logic       [    ZONE_W-1:0]                           o_rd_zone,
    output logic       [ZONE_IDX_W-1:0]                           o_rd_idx_a,
    output logic       [ZONE_IDX_W-1:0]                           o_rd_idx_b,
    input  logic       [       NCH-1:0][LANE_BINS-1:0][BIN_W-1:0] i_rd_bins_a,
    input  logic       [       NCH-1:0][LANE_BINS-1:0][BIN_W-1:0] i_rd_bins_b,
    output logic                                                  o_res_valid,
    output lane_res_t                                             o_res
);

  // Stage A to stage B
  logic                               rate_we;
  logic                               rate_half;
  logic     [BEAT_IDX_W-1:0]          rate_beat;
  logic     [ LANE_BINS-1:0][R_W-1:0] rates;
  logic                               push;
  summary_t                           summary;

  // Stage B to stage A
  logic     [           1:0]          held;
  logic                               taken;
  logic                               taken_half;

  clm_rng_stage_a #(
      .NCH(NCH)
  ) u_stage_a (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_ready     (i_ready),
      .i_info      (i_info),
      .o_done      (o_done),
      .o_rd_zone   (o_rd_zone),
      .o_rd_idx_a  (o_rd_idx_a),
      .o_rd_idx_b  (o_rd_idx_b),
      .i_rd_bins_a (i_rd_bins_a),
      .i_rd_bins_b (i_rd_bins_b),
      .o_rate_we   (rate_we),
      .o_rate_half (rate_half),
      .o_rate_beat (rate_beat),
      .o_rates     (rates),
      .o_push      (push),
      .o_summary   (summary),
      .i_held      (held),
      .i_taken     (taken),
      .i_taken_half(taken_half),
      .i_result    (o_res_valid)
  );

  clm_rng_stage_b #(
      .LANE(LANE),
      .NCH (NCH)
  ) u_stage_b (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_walk      (i_walk),
      .i_cal       (i_cal),
      .i_rate_we   (rate_we),
      .i_rate_half (rate_half),
      .i_rate_beat (rate_beat),
      .i_rates     (rates),
      .i_push      (push),
      .i_summary   (summary),
      .o_held      (held),
      .o_taken     (taken),
      .o_taken_half(taken_half),
      .o_res_valid (o_res_valid),
      .o_res       (o_res)
  );

endmodule
