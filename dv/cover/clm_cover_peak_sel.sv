// Cover points of the greedy zone selection
module clm_cover_peak_sel (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic i_peak,
    input logic i_lead,
    input logic i_far
);

  c_close_suppressed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_peak && !i_lead && !i_far);

endmodule
