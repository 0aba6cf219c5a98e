// Record credits and counted runs of the sequencer
module clm_seq_sva
  import clm_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_port_rst_n,
    input logic                 i_credit,
    input logic  [CREDIT_W-1:0] i_credits,
    input logic  [CREDIT_W-1:0] i_pool,
    input logic                 i_in_line,
    input logic                 i_enable,
    input logic  [        15:0] i_line_count,
    input logic                 i_line_start,
    input shot_t                i_shot,
    input logic                 i_enable_clr
);

  // Credits that may come back
  // The buffer writes the last row of a line only after the line's last fine
  // gate, so while a line is in progress that row's credits are still out. In
  // line mode that row is the whole line. The miter proof of the sequencer
  // assumes the same rule term for term, so the two must change together.
  logic returnable;

  assign returnable = 32'(i_credits) + (i_in_line ? NUM_CH : 0) < 32'(i_pool);

  // Lines since the last EN rise
  // A line that starts in the cycle of the rise is the first of the new run.
  // The count saturates rather than wraps, so a long free run never looks
  // like a fresh one.
  logic        enable_last_r;
  logic        rise;
  logic [31:0] run_lines_r;
  logic [31:0] run_lines_nxt;

  assign rise = i_enable && !enable_last_r;

  always_comb begin
    run_lines_nxt = rise ? '0 : run_lines_r;
    if (i_line_start && run_lines_nxt != '1) run_lines_nxt = run_lines_nxt + 1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_last_r <= 1'b0;
      run_lines_r   <= '0;
    end else begin
      enable_last_r <= i_enable;
      run_lines_r   <= run_lines_nxt;
    end
  end

  // Self-clear of EN
  // The last fine shot of a line fires at most 31 cycles after its slot and
  // long before the next one, so the count at that fire is still the count
  // of its own line, or zero after a rise. A rise in the fire cycle itself
  // also takes the clear away.
  logic             line_end_fire;
  logic             clear_due_r;
  logic [ROW_W-1:0] last_row;

  assign last_row = i_shot.phase.flash ? ROW_W'(ROWS - 1) : '0;
  assign line_end_fire = i_shot.fire && !i_shot.phase.coarse && i_shot.phase.last
      && (i_shot.phase.row == last_row);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_due_r <= 1'b0;
    end else begin
      clear_due_r <= line_end_fire && !rise && (i_line_count != '0)
          && (run_lines_r == 32'(i_line_count));
    end
  end

  // Checks
  a_credit_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_credit |-> returnable)
  else $error("clm_seq: credit returned with none out but the last row of a line in progress");

  // The counted-run checks wait for the port reset, which is low from the
  // first clock edge, because the delayed reset starts from a random value
  // in Verilator
  a_run_clear :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) i_enable_clr == clear_due_r)
  else $error("clm_seq: o_enable_clr does not match the lines run since the last EN rise");

  a_run_count :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_line_start |-> rise || (i_line_count == '0) || (run_lines_r < 32'(i_line_count)))
  else $error("clm_seq: line started with LINE_COUNT lines run since the last EN rise");

endmodule

bind clm_seq clm_seq_sva u_seq_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_port_rst_n(i_port_rst_n),
    .i_credit    (i_credit),
    .i_credits   (credit_r),
    .i_pool      (pool),
    .i_in_line   (in_line_r),
    .i_enable    (i_enable),
    .i_line_count(i_cfg.line_count),
    .i_line_start(line_start),
    .i_shot      (o_shot),
    .i_enable_clr(o_enable_clr)
);
