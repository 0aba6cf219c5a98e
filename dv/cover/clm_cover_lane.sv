// Cover points of a ranging lane
module clm_cover_lane
  import clm_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_amb_step,
    input logic      [1:0] i_grp_ok,
    input logic            i_div_step,
    input logic            i_num_neg,
    input logic            i_num_zero,
    input logic            i_result_step,
    input logic            i_echo_found,
    input logic            i_res_valid,
    input lane_res_t       i_res
);

  covergroup cg_lane @(posedge i_clk);
    cp_groups: coverpoint i_grp_ok iff (i_rst_n && i_amb_step) {
      bins none = {2'b00}; bins first = {2'b01}; bins second = {2'b10}; bins both = {2'b11};
    }
    cp_offset: coverpoint {
      i_num_neg, i_num_zero
    } iff (i_rst_n && i_div_step) {
      bins negative = {2'b10}; bins zero = {2'b01}; bins positive = {2'b00};
    }
  endgroup

  cg_lane cg_lane_inst = new();

  c_saturated_echo :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid && i_res.valid && i_res.saturated);

  c_invalid_echo_valid_zone :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_result_step && !i_echo_found);

endmodule
