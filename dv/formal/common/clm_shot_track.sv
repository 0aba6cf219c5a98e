// Shot tracker of the front-end and tap-timing proofs, counting from the shot

`include "clm_check.svh"

module clm_shot_track
  import clm_pkg::*;
#(
    parameter int unsigned COUNT_W = 11,
    parameter int unsigned LAST    = 0,
    parameter int unsigned LATE    = 0
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_late,
    input  shot_t                 i_shot,
    input  ch_cfg_t [   ROWS-1:0] i_pix_cfg,
    output logic                  o_busy,
    output logic    [COUNT_W-1:0] o_count,
    output logic    [COUNT_W-1:0] o_wait,
    output logic    [  SUB_W-1:0] o_shift,
    output phase_t                o_phase,
    output logic    [  SPADS-1:0] o_mask
);

  localparam int unsigned OFFSET_W = T0_W + 1;
  localparam int unsigned WAIT_MAX = ((SUB - 1) + (2 ** T0_W - 1)) >> SUB_W;

  // Pixel of the shot's row and its offset
  ch_cfg_t                pix;
  logic    [OFFSET_W-1:0] offset;

  assign pix = (32'(i_shot.phase.row) < ROWS) ? i_pix_cfg[i_shot.phase.row] : i_pix_cfg[0];
  assign offset = OFFSET_W'(i_shot.sub) + OFFSET_W'(pix.t0);

  // The count starts at 0 in the cycle after the shot and stops at
  // wait + LAST, where wait is the cycle part of the offset, or LATE cycles
  // later while i_late is set.
  logic                 busy_r;
  logic   [COUNT_W-1:0] count_r;
  logic   [COUNT_W-1:0] wait_r;
  logic   [  SUB_W-1:0] shift_r;
  phase_t               phase_r;
  logic   [  SPADS-1:0] mask_r;
  logic   [COUNT_W-1:0] last;
  logic                 done;

  assign last = COUNT_W'(LAST) + (i_late ? COUNT_W'(LATE) : '0);
  assign done = busy_r && (count_r == wait_r + last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      count_r <= '0;
    end else if (i_shot.fire) begin
      busy_r  <= 1'b1;
      count_r <= '0;
      wait_r  <= COUNT_W'(offset >> SUB_W);
      shift_r <= offset[SUB_W-1:0];
      phase_r <= i_shot.phase;
      mask_r  <= pix.mask;
    end else if (done) begin
      busy_r  <= 1'b0;
      count_r <= '0;
    end else if (busy_r) begin
      count_r <= count_r + 1'b1;
    end
  end

  // No shot until the tracked one is done
  always_comb begin
    if (busy_r && !done) begin
      assume (!i_shot.fire);
    end
  end

  // Range of the count, for the induction
`ifdef STEP_CHECK
  logic step_assumed;

  clm_step_window u_step (
      .i_clk    (i_clk),
      .o_assumed(step_assumed)
  );
`endif

  always_comb begin
    if (i_rst_n && busy_r) begin
      `CLM_CHECK(wait_r <= COUNT_W'(WAIT_MAX));
      `CLM_CHECK(count_r <= wait_r + last);
    end
  end

  assign o_busy  = busy_r;
  assign o_count = count_r;
  assign o_wait  = wait_r;
  assign o_shift = shift_r;
  assign o_phase = phase_r;
  assign o_mask  = mask_r;

endmodule
