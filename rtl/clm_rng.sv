// Ranging, two lanes: lane 0 takes the even channels and lane 1 the odd ones,
// each with the calibration of every row of its channels
module clm_rng
  import clm_pkg::*;
(
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  cfg_t                                               i_cfg,
    input  walk_t                                              i_walk,
    input  ch_cfg_t    [  ROWS-1:0][    NUM_CH-1:0]            i_pix_cfg,
    input  logic       [NUM_CH-1:0]                            i_ready,
    input  fine_info_t [NUM_CH-1:0]                            i_info,
    output logic       [NUM_CH-1:0]                            o_done,
    output logic       [NUM_CH-1:0][    ZONE_W-1:0]            o_rd_zone,
    output logic       [NUM_CH-1:0][ZONE_IDX_W-1:0]            o_rd_idx_a,
    output logic       [NUM_CH-1:0][ZONE_IDX_W-1:0]            o_rd_idx_b,
    input  logic       [NUM_CH-1:0][ LANE_BINS-1:0][BIN_W-1:0] i_rd_bins_a,
    input  logic       [NUM_CH-1:0][ LANE_BINS-1:0][BIN_W-1:0] i_rd_bins_b,
    output logic       [ LANES-1:0]                            o_res_valid,
    output lane_res_t  [ LANES-1:0]                            o_res
);

  // Pixel settings of the front ends
  logic unused_ok;

  always_comb begin
    unused_ok = 1'b0;
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        unused_ok = unused_ok ^ (^{i_pix_cfg[r][c].mask, i_pix_cfg[r][c].t0});
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam int unsigned NCH = (NUM_CH + LANES - 1 - l) / LANES;

    if (NCH == 0) begin : g_empty
      assign o_res_valid[l] = 1'b0;
      assign o_res[l]       = '0;
    end else begin : g_used
      logic       [       NCH-1:0][     ROWS-1:0][CAL_W-1:0] cal;
      logic       [       NCH-1:0]                           ready;
      fine_info_t [       NCH-1:0]                           info;
      logic       [       NCH-1:0]                           done;
      logic       [       NCH-1:0][LANE_BINS-1:0][BIN_W-1:0] bins_a;
      logic       [       NCH-1:0][LANE_BINS-1:0][BIN_W-1:0] bins_b;
      logic       [    ZONE_W-1:0]                           rd_zone;
      logic       [ZONE_IDX_W-1:0]                           rd_idx_a;
      logic       [ZONE_IDX_W-1:0]                           rd_idx_b;

      for (genvar c = 0; c < NCH; c++) begin : g_ch
        for (genvar r = 0; r < ROWS; r++) begin : g_row
          assign cal[c][r] = i_pix_cfg[r][LANES*c+l].cal;
        end
        assign ready[c]              = i_ready[LANES*c+l];
        assign info[c]               = i_info[LANES*c+l];
        assign bins_a[c]             = i_rd_bins_a[LANES*c+l];
        assign bins_b[c]             = i_rd_bins_b[LANES*c+l];
        assign o_done[LANES*c+l]     = done[c];
        assign o_rd_zone[LANES*c+l]  = rd_zone;
        assign o_rd_idx_a[LANES*c+l] = rd_idx_a;
        assign o_rd_idx_b[LANES*c+l] = rd_idx_b;
      end

      clm_rng_lane #(
          .LANE(l),
          .NCH (NCH)
      ) u_lane (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_cfg      (i_cfg),
          .i_walk     (i_walk),
          .i_cal      (cal),
          .i_ready    (ready),
          .i_info     (info),
          .o_done     (done),
          .o_rd_zone  (rd_zone),
          .o_rd_idx_a (rd_idx_a),
          .o_rd_idx_b (rd_idx_b),
          .i_rd_bins_a(bins_a),
          .i_rd_bins_b(bins_b),
          .o_res_valid(o_res_valid[l]),
          .o_res      (o_res[l])
      );
    end
  end

endmodule
