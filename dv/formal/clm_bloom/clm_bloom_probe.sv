// Blooming suppression with its queue, table, pair compare, marks and
// hand-over state brought out
module clm_bloom_probe
  import clm_pkg::*;
#(
    localparam int unsigned NBRS = 2 * BL_RADIUS_MAX,
    localparam int unsigned QUEUE_DEPTH = 2
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  cfg_t                                                    i_cfg,
    input  logic      [      LANES-1:0]                             i_res_valid,
    input  lane_res_t [      LANES-1:0]                             i_res,
    output logic                                                    o_final_valid,
    output bl_final_t                                               o_final,
    output logic                                                    o_idle,
    output logic                                                    o_hand_last,
    output logic                                                    o_cmp_valid,
    output bl_slot_t                                                o_cmp,
    output bl_echo_t  [       NBRS-1:0][ZONES-1:0]                  o_nbr,
    output logic                                                    o_mark_valid,
    output logic      [       NBRS-1:0][ZONES-1:0]                  o_mark_echo,
    output logic      [       NBRS-1:0][ZONES-1:0]                  o_mark_nbr,
    output logic                                                    o_row_active,
    output logic                                                    o_row_parity,
    output logic      [      ROW_W-1:0]                             o_row,
    output logic      [            1:0]                             o_queue_cnt,
    output bl_slot_t  [QUEUE_DEPTH-1:0]                             o_queue,
    output logic      [     NUM_CH-1:0][ZONES-1:0]                  o_tab_valid,
    output logic      [     NUM_CH-1:0][ZONES-1:0]                  o_tab_source,
    output logic      [     NUM_CH-1:0][ZONES-1:0][    RANGE_W-1:0] o_tab_range,
    output logic      [     NUM_CH-1:0][ZONES-1:0][INTENSITY_W-1:0] o_tab_intensity,
    output logic      [       CH_W-1:0]                             o_mark_chan,
    output logic      [     ZONE_W-1:0]                             o_mark_zone,
    output logic      [     NUM_CH-1:0][ZONES-1:0]                  o_mark,
    output logic      [     NUM_CH-1:0][ZONES-1:0]                  o_done,
    output logic      [       CH_W-1:0]                             o_next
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
  assign o_hand_last     = u_dut.hand_last;
  assign o_cmp_valid     = u_dut.cmp_valid_r;
  assign o_cmp           = u_dut.cmp_r;
  assign o_nbr           = u_dut.nbr_r;
  assign o_mark_valid    = u_dut.mark_valid_r;
  assign o_mark_echo     = u_dut.mark_echo_r;
  assign o_mark_nbr      = u_dut.mark_nbr_r;

  // State for the lemmas of the marks proof
  assign o_row_active    = u_dut.row_active_r;
  assign o_row_parity    = u_dut.row_parity_r;
  assign o_row           = u_dut.row_r;
  assign o_queue_cnt     = u_dut.queue_cnt_r;
  assign o_queue         = u_dut.queue_r;
  assign o_tab_valid     = u_dut.tab_valid_r;
  assign o_tab_source    = u_dut.tab_source_r;
  assign o_tab_range     = u_dut.tab_range_r;
  assign o_tab_intensity = u_dut.tab_intensity_r;
  assign o_mark_chan     = u_dut.mark_chan_r;
  assign o_mark_zone     = u_dut.mark_zone_r;
  assign o_mark          = u_dut.mark_r;
  assign o_done          = u_dut.done_r;
  assign o_next          = u_dut.next_r;

endmodule
