// Blooming suppression with its pair compare and last hand-over brought out
module clm_bloom_probe
  import clm_pkg::*;
#(
    localparam int unsigned NBRS   = 2 * BL_RADIUS_MAX,
    localparam int unsigned SLOT_W = CH_W + ZONE_W + $bits(bl_echo_t)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  cfg_t                              i_cfg,
    input  logic      [ LANES-1:0]            i_res_valid,
    input  lane_res_t [ LANES-1:0]            i_res,
    output logic                              o_final_valid,
    output bl_final_t                         o_final,
    output logic                              o_idle,
    output logic                              o_hand_last,
    output logic                              o_cmp_valid,
    output logic      [SLOT_W-1:0]            o_cmp,
    output bl_echo_t  [  NBRS-1:0][ZONES-1:0] o_nbr,
    output logic                              o_mark_valid,
    output logic      [  NBRS-1:0][ZONES-1:0] o_mark_echo,
    output logic      [  NBRS-1:0][ZONES-1:0] o_mark_nbr
);

  clm_bloom u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_port_rst_n (i_rst_n),
      .i_cfg        (i_cfg),
      .i_res_valid  (i_res_valid),
      .i_res        (i_res),
      .o_final_valid(o_final_valid),
      .o_final      (o_final),
      .o_idle       (o_idle)
  );

  // The next row's results may arrive in the cycle of the last hand-over
  assign o_hand_last  = u_dut.hand_last;
  assign o_cmp_valid  = u_dut.cmp_valid_r;
  assign o_cmp        = u_dut.cmp_r;
  assign o_nbr        = u_dut.nbr_r;
  assign o_mark_valid = u_dut.mark_valid_r;
  assign o_mark_echo  = u_dut.mark_echo_r;
  assign o_mark_nbr   = u_dut.mark_nbr_r;

endmodule
