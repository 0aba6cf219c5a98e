// Record credits that the output buffer may return to the sequencer
module clm_seq_sva
  import clm_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_credit,
    input logic [CREDIT_W-1:0] i_credits,
    input logic [CREDIT_W-1:0] i_pool,
    input logic                i_in_line
);

  // Credits that may come back
  // The buffer writes the last row of a line only after the line's last fine
  // gate, so while a line is in progress that row's credits are still out. In
  // line mode that row is the whole line. The miter proof of the sequencer
  // assumes the same rule term for term, so the two must change together.
  logic returnable;

  assign returnable = 32'(i_credits) + (i_in_line ? NUM_CH : 0) < 32'(i_pool);

  // Checks
  a_credit_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_credit |-> returnable)
  else $error("clm_seq: credit returned with none out but the last row of a line in progress");

endmodule

bind clm_seq clm_seq_sva u_seq_sva (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_credit (i_credit),
    .i_credits(credit_r),
    .i_pool   (pool),
    .i_in_line(in_line_r)
);
