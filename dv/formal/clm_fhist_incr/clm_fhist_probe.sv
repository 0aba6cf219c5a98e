// Fine histogram with its zone set and one chosen bin brought out
module clm_fhist_probe
  import clm_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  cfg_t                                   i_cfg,
    input  event_t                                 i_event,
    input  logic                                   i_zone_load,
    input  zone_set_t                              i_zones,
    output logic                                   o_ready,
    output fine_info_t                             o_info,
    input  logic                                   i_done,
    input  logic       [    ZONE_W-1:0]            i_rd_zone,
    input  logic       [ZONE_IDX_W-1:0]            i_rd_idx_a,
    input  logic       [ZONE_IDX_W-1:0]            i_rd_idx_b,
    output logic       [ LANE_BINS-1:0][BIN_W-1:0] o_rd_bins_a,
    output logic       [ LANE_BINS-1:0][BIN_W-1:0] o_rd_bins_b,
    input  logic                                   i_probe_parity,
    input  logic       [    ZONE_W-1:0]            i_probe_zone,
    input  logic       [ZONE_IDX_W-1:0]            i_probe_bin,
    output logic       [     BIN_W-1:0]            o_probe_count,
    output zone_set_t                              o_probe_zones
);

  clm_fhist u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_event    (i_event),
      .i_zone_load(i_zone_load),
      .i_zones    (i_zones),
      .o_ready    (o_ready),
      .o_info     (o_info),
      .i_done     (i_done),
      .i_rd_zone  (i_rd_zone),
      .i_rd_idx_a (i_rd_idx_a),
      .i_rd_idx_b (i_rd_idx_b),
      .o_rd_bins_a(o_rd_bins_a),
      .o_rd_bins_b(o_rd_bins_b)
  );

  assign o_probe_count = u_dut.bins_r[i_probe_parity][i_probe_zone][i_probe_bin];
  assign o_probe_zones = u_dut.zones_r;

endmodule
