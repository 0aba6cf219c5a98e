module clm_fhist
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
    input  logic [ZONE_W-1:0]                      i_rd_zone,
    input  logic [ZONE_IDX_W-1:0]                  i_rd_idx_a,
    input  logic [ZONE_IDX_W-1:0]                  i_rd_idx_b,
    output logic [LANE_BINS-1:0][BIN_W-1:0]        o_rd_bins_a,
    output logic [LANE_BINS-1:0][BIN_W-1:0]        o_rd_bins_b
);
endmodule
