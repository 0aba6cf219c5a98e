// Zone finder with the step count of its bin serialiser brought out
module clm_peak_probe
  import clm_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  cfg_t                      i_cfg,
    input  logic                      i_tap_valid,
    input  logic      [CH_ADDR_W-1:0] i_tap_addr,
    input  logic      [    ROW_W-1:0] i_tap_row,
    input  logic      [   WORD_W-1:0] i_tap_data,
    output logic                      o_zone_load,
    output logic      [    ROW_W-1:0] o_zone_row,
    output zone_set_t                 o_zones,
    output logic      [    AMB_W-1:0] o_ambient,
    output logic      [         15:0] o_step
);

  clm_peak u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_tap_valid(i_tap_valid),
      .i_tap_addr (i_tap_addr),
      .i_tap_row  (i_tap_row),
      .i_tap_data (i_tap_data),
      .o_zone_load(o_zone_load),
      .o_zone_row (o_zone_row),
      .o_zones    (o_zones),
      .o_ambient  (o_ambient)
  );

  assign o_step = 16'(u_dut.step_r);

endmodule
