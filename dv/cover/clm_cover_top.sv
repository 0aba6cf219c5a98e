// Coverage window of the whole block
module clm_cover_top (
    input logic i_clk,
    input logic i_rst_n
);

`ifdef VERILATOR
  // Every flop starts random, and before the staged reset first reaches the
  // units they can run a cycle from that state. We zero all coverage counts
  // once, in the first cycle of internal reset, so that such a cycle never
  // counts as a line, a branch or a cover point reached.
  logic zeroed_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n && !zeroed_r) begin
      zeroed_r <= 1'b1;
      $c("\n#if VM_COVERAGE\nVerilated::threadContextp()->coveragep()->zero();\n#endif\n");
    end
  end
`endif

endmodule
