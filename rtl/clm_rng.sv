module clm_rng
  import clm_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  cfg_t                                          i_cfg,
    input  walk_t                                         i_walk,
    input  ch_cfg_t    [NUM_CH-1:0]                       i_ch_cfg,
    input  logic       [NUM_CH-1:0]                       i_ready,
    input  fine_info_t [NUM_CH-1:0]                       i_info,
    output logic       [NUM_CH-1:0]                       o_done,
    output logic       [NUM_CH-1:0][ZONE_W-1:0]           o_rd_zone,
    output logic       [NUM_CH-1:0][ZONE_IDX_W-1:0]       o_rd_idx_a,
    output logic       [NUM_CH-1:0][ZONE_IDX_W-1:0]       o_rd_idx_b,
    input  logic       [NUM_CH-1:0][LANE_BINS-1:0][BIN_W-1:0] i_rd_bins_a,
    input  logic       [NUM_CH-1:0][LANE_BINS-1:0][BIN_W-1:0] i_rd_bins_b,
    output logic       [LANES-1:0]                        o_res_valid,
    output lane_res_t  [LANES-1:0]                        o_res,
    output logic                                          o_busy
);
endmodule
