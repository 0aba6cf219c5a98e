// Cover points of the record packer
module clm_cover_out
  import clm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tvalid,
    input logic i_tready,
    input logic i_tlast,
    input logic i_final_wait
);

  c_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !i_tready);

  c_stall_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !i_tready && i_tlast);

  c_stall_long :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_tvalid && !i_tready) [*4] ##1 (i_tvalid && i_tready));

  // The next slot is written but its pixel is not yet final, with room in
  // the queue and the sink ready
  c_final_wait_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_final_wait && i_tready);

endmodule
