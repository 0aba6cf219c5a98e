// Zone decision within its budget after the last tap word
module clm_peak_sva
  import clm_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_tap_valid,
    input logic [CH_ADDR_W-1:0] i_tap_addr,
    input logic                 i_zone_load
);

  localparam int unsigned BUDGET = 160;
  localparam int unsigned TAP_AFTER_GATE = 9;
  localparam int unsigned BOUND = BUDGET - TAP_AFTER_GATE;
  localparam logic [CH_ADDR_W-1:0] LAST_WORD = CH_ADDR_W'(CH_WORDS - 1);

  logic tap_last;
  logic open_r;

  assign tap_last = i_tap_valid && (i_tap_addr == LAST_WORD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (tap_last) begin
      open_r <= 1'b1;
    end else if (i_zone_load) begin
      open_r <= 1'b0;
    end
  end

  a_decision_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap_last |-> ##[1:BOUND] i_zone_load)
  else $error("clm_peak: zone set not loaded within %0d cycles of the last tap word", BOUND);

  a_load_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zone_load |-> open_r)
  else $error("clm_peak: zone set loaded with no decision pending");

endmodule

bind clm_peak clm_peak_sva u_peak_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_tap_valid(i_tap_valid),
    .i_tap_addr (i_tap_addr),
    .i_zone_load(o_zone_load)
);
