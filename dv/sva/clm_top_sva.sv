// Lane results against the sequencer's open lines and credits
module clm_top_sva
  import clm_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [LANES-1:0] i_res_valid,
    input logic             i_lines_open,
    input logic             i_credits_back
);

  // The idle flag of blooming suppression leaves out the lane results of the
  // current cycle. A lane result always belongs to a line that is still open
  // and whose credits are out, so the apply and BUSY of the sequencer wait in
  // that cycle anyway.
  a_res_line_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_valid != '0 |-> i_lines_open && !i_credits_back)
  else $error("clm_top: lane result with no line open or every credit back");

endmodule

// The synthesized netlist keeps no sequencer to reach into
`ifndef CLM_TB_PORTS_ONLY
bind clm_top clm_top_sva u_top_sva (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n),
    .i_res_valid   (res_valid),
    .i_lines_open  (u_seq.open_lines_r != '0),
    .i_credits_back(u_seq.credits_back)
);
`endif
