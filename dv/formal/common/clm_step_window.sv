// High in the first STEP_CHECK steps of a step check
module clm_step_window (
    input  logic i_clk,
    output logic o_assumed
);

  logic [7:0] step_r = '0;

  assign o_assumed = (step_r < 8'(`STEP_CHECK));

  always_ff @(posedge i_clk) begin
    if (o_assumed) begin
      step_r <= step_r + 1'b1;
    end
  end

endmodule
