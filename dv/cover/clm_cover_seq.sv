// Cover points of the sequencer
module clm_cover_seq
  import clm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic i_apply,
    input logic i_credit_hold
);

  c_credit_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_credit_hold);

  c_apply_running :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply && i_enable);

endmodule
