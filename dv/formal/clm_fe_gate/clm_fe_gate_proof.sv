// Front end gate timing and alignment against a count from the shot
//
// After a shot in cycle F with offset sub + T0, the model expects beat j of
// the gate in cycle F + ((sub + T0) >> 3) + 3 + j, for j from 0 to 767, and
// nothing else on the gate stream. Each beat must carry the input fine bins
// 8F + sub + T0 + 8j to + 7, masked and blanked, with T0 and the mask of the
// pixel of the shot's row. Hits, settings, shot rows and shot
// times are free, apart from no shot while beats are still expected.

`include "clm_check.svh"

module clm_fe_gate_proof
  import clm_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input shot_t                        i_shot,
    input cfg_t                         i_cfg,
    input ch_cfg_t [ ROWS-1:0]          i_pix_cfg,
    input logic    [SPADS-1:0][SUB-1:0] i_hit
);

  localparam int unsigned COUNT_W = 11;

  typedef logic [SPADS-1:0][SUB-1:0] hits_t;

  // Front end
  gate_t gate;
  logic  idle;

  clm_fe u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_shot  (i_shot),
      .i_cfg   (i_cfg),
      .i_pix_cfg(i_pix_cfg),
      .i_hit   (i_hit),
      .o_gate  (gate),
      .o_idle  (idle)
  );

  // Reset in the first step. The hit registers have no reset and hold
  // inputs from the second step on.
`ifdef STEP_CHECK
  // A step check starts from any state, as the induction step does
  logic init_r;
  logic warm_r;
  logic step_assumed;

  clm_step_window u_step (
      .i_clk    (i_clk),
      .o_assumed(step_assumed)
  );
`else
  logic init_r = 1'b1;
  logic warm_r = 1'b0;
`endif

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    warm_r <= !init_r;
  end

  // Shot tracker, beat j expected at count wait + 2 + j
  logic                 busy;
  logic   [COUNT_W-1:0] count;
  logic   [COUNT_W-1:0] wait_cycles;
  logic   [  SUB_W-1:0] shift;
  phase_t               phase;
  logic   [  SPADS-1:0] mask;
  logic                 beat_out;
  logic   [COUNT_W-1:0] beat;

  clm_shot_track #(
      .COUNT_W(COUNT_W),
      .LAST   (2 + GATE_CYCLES - 1)
  ) u_track (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_late  (1'b0),
      .i_shot  (i_shot),
      .i_pix_cfg(i_pix_cfg),
      .o_busy  (busy),
      .o_count (count),
      .o_wait  (wait_cycles),
      .o_shift (shift),
      .o_phase (phase),
      .o_mask  (mask)
  );

  assign beat_out = busy && (count >= wait_cycles + 2)
      && (count <= wait_cycles + 2 + (GATE_CYCLES - 1));
  assign beat = count - wait_cycles - 2;

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Inputs and settings as the output beat saw them
  hits_t              hit_d1_r;
  hits_t              hit_d2_r;
  hits_t              hit_d3_r;
  logic  [FINE_W-1:0] blank_r;

  always_ff @(posedge i_clk) begin
    hit_d1_r <= i_hit;
    hit_d2_r <= hit_d1_r;
    hit_d3_r <= hit_d2_r;
    blank_r  <= i_cfg.blank;
  end

  // Expected beat: input bin shift + p of the cycle three back, passed if
  // its SPAD is enabled in the shot's mask and its gate bin is at or above
  // the blanking limit
  hits_t expect_hits;

  always_comb begin
    for (int s = 0; s < SPADS; s++) begin
      for (int p = 0; p < SUB; p++) begin
        int unsigned bin;
        int unsigned gate_bin;
        bin = int'(shift) + p;
        gate_bin = SUB * int'(beat) + p;
        expect_hits[s][p] = ((bin < SUB) ? hit_d3_r[s][bin] : hit_d2_r[s][bin-SUB])
            && mask[s] && (gate_bin >= int'(blank_r));
      end
    end
  end

  // Beat of an open gate in the cycle before, as a_gate_opens_first states
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else begin
      open_r <= gate.valid && !gate.last;
    end
  end

  // Checks
  always_comb begin
    if (!init_r && i_rst_n) begin
      `CLM_CHECK(gate.valid == beat_out);
      if (gate.valid && !gate.first) begin
        `CLM_CHECK(open_r);
      end
      `CLM_CHECK(idle == !(busy && (count <= wait_cycles + GATE_CYCLES)));
      if (beat_out) begin
        `CLM_CHECK(gate.coarse == COARSE_W'(beat));
        `CLM_CHECK(gate.first == (beat == '0));
        `CLM_CHECK(gate.last == (beat == COUNT_W'(GATE_CYCLES - 1)));
        `CLM_CHECK(gate.phase == phase);
        `CLM_CHECK(gate.hits == expect_hits);
      end else begin
        `CLM_CHECK(gate == '0);
      end
    end
  end

  // Invariants for the induction, the unit's counters against the tracker
  // The gate counter is tied to the count, and the gate closes after exactly
  // GATE_CYCLES beats, so the gate length holds at any depth of the step.
  always_comb begin
    if (!init_r && i_rst_n) begin
      `CLM_CHECK(u_dut.hit_r == hit_d1_r);
      if (warm_r) begin
        `CLM_CHECK(u_dut.hit_prev_r == hit_d2_r);
      end
      `CLM_CHECK(u_dut.pending_r == (busy && (count <= wait_cycles)));
      if (u_dut.pending_r) begin
        `CLM_CHECK(COUNT_W'(u_dut.wait_r) == wait_cycles - count);
      end
      `CLM_CHECK(
          u_dut.active_r == (busy && (count >= wait_cycles + 1)
                                 && (count <= wait_cycles + GATE_CYCLES)));
      if (u_dut.active_r) begin
        `CLM_CHECK(u_dut.coarse_r == COARSE_W'(count - wait_cycles - 1));
      end else begin
        `CLM_CHECK(u_dut.coarse_r == '0);
      end
      `CLM_CHECK(u_dut.stop == (busy && (count == wait_cycles + GATE_CYCLES)));
      if (busy) begin
        `CLM_CHECK(u_dut.shift_r == shift);
        `CLM_CHECK(u_dut.phase_r == phase);
        `CLM_CHECK(u_dut.mask_r == mask);
      end
    end
  end

endmodule
