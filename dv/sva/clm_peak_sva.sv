// Zone decision within its budget after the last tap word, for the tap's row
module clm_peak_sva
  import clm_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_tap_valid,
    input logic [CH_ADDR_W-1:0] i_tap_addr,
    input logic [    ROW_W-1:0] i_tap_row,
    input logic                 i_zone_load,
    input logic [    ROW_W-1:0] i_zone_row
);

  localparam int unsigned BUDGET = 160;
  localparam int unsigned TAP_AFTER_GATE = 9;
  localparam int unsigned BOUND = BUDGET - TAP_AFTER_GATE;
  localparam logic [CH_ADDR_W-1:0] LAST_WORD = CH_ADDR_W'(CH_WORDS - 1);

  logic             tap_last;
  logic             open_r;
  logic [ROW_W-1:0] row_r;
  // Cycles since the last tap word while its decision is open. A counter
  // rather than a sequence over BOUND cycles, which a simulator unrolls
  // into BOUND states in every channel.
  logic [      7:0] age_r;

  assign tap_last = i_tap_valid && (i_tap_addr == LAST_WORD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      age_r  <= '0;
    end else if (tap_last) begin
      open_r <= 1'b1;
      row_r  <= i_tap_row;
      age_r  <= 8'd1;
    end else if (i_zone_load) begin
      open_r <= 1'b0;
    end else if (open_r && (age_r <= 8'(BOUND))) begin
      age_r <= age_r + 1'b1;
    end
  end

  a_decision_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r && (age_r == 8'(BOUND)) |-> i_zone_load)
  else $error("clm_peak: zone set not loaded within %0d cycles of the last tap word", BOUND);

  a_load_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zone_load |-> (i_zone_row == row_r))
  else $error("clm_peak: zone set of row %0d loaded for row %0d", row_r, i_zone_row);

  a_next_row_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tap_valid && (i_tap_addr == '0) |-> !open_r || i_zone_load)
  else
    $error("clm_peak: first tap word of row %0d before the zone load of row %0d", i_tap_row, row_r);

  a_load_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zone_load |-> open_r)
  else $error("clm_peak: zone set loaded with no decision pending");

endmodule

bind clm_peak clm_peak_sva u_peak_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_tap_valid(i_tap_valid),
    .i_tap_addr (i_tap_addr),
    .i_tap_row  (i_tap_row),
    .i_zone_load(o_zone_load),
    .i_zone_row (o_zone_row)
);
