// Reset distribution of the top level, for testbenches of single units
module clm_tb_reset
  import clm_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_pin,
    output logic o_rst_n,
    output logic o_port_rst_n
);

  logic [RST_STAGES-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_pin) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[RST_STAGES-2:0], 1'b1};
    end
  end

  assign o_rst_n      = stage_r[RST_STAGES-1];
  assign o_port_rst_n = i_rst_pin & o_rst_n;

endmodule
