// Tap words of the last coarse shot against a count from the shot
//
// Front end, spatial stage, coincidence detector and accumulator run as in a
// channel. After a last coarse shot in cycle F, word w must be tapped in
// cycle F + ((sub + T0) >> 3) + 16 + 8w for w from 0 to 95 with SP_MODE 0,
// and exactly SP_DELAY cycles later with SP_MODE above 0, and no other tap
// may come. Any other shot gives no tap. Hits, settings, shot phases and
// readout requests are free, apart from no shot until the last tap has come
// and the spatial delay line has emptied, and SP_MODE held over that time,
// as an apply leaves it.

`include "clm_check.svh"

module clm_tap_timing_proof
  import clm_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input shot_t                              i_shot,
    input cfg_t                               i_cfg,
    input ch_cfg_t [       ROWS-1:0]          i_pix_cfg,
    input logic    [      SPADS-1:0][SUB-1:0] i_hit,
    input logic                               i_cnt_clr,
    input logic                               i_dma_req,
    input logic                               i_dma_bank,
    input logic    [BANK_ADDR_W-1:0]          i_dma_addr
);

  localparam int unsigned COUNT_W = 11;
  // Counted from the cycle after the shot, gate beat j leaves the front end
  // at wait + 2 + j, and a word is tapped 6 cycles after its last beat.
  localparam int unsigned TAP_FIRST = 2 + (WORD_BINS - 1) + 6;
  localparam int unsigned TAP_LAST = TAP_FIRST + WORD_BINS * (CH_WORDS - 1);

  // The spatial delay line empties SP_DELAY cycles after the gate end,
  // which is after the last tap with SP_MODE 0, so the tracked shot ends
  // only there. A change of SP_MODE then finds the whole chain empty.
  localparam int unsigned DRAIN_LAST = 2 + (GATE_CYCLES - 1) + SP_DELAY;
  localparam int unsigned TRACK_LAST = (DRAIN_LAST > TAP_LAST) ? DRAIN_LAST : TAP_LAST;

  // Cycles the spatial stage adds to every stage after it
  logic               late;
  logic [COUNT_W-1:0] delay;

  assign late  = (i_cfg.sp_mode != '0);
  assign delay = late ? COUNT_W'(SP_DELAY) : '0;

  // Channel path up to the tap
  logic                   tap_valid;
  logic   [CH_ADDR_W-1:0] tap_addr;
  logic                   fe_pending;
  logic   [  COUNT_W-1:0] fe_wait;
  logic                   fe_active;
  logic                   fe_stop;
  logic   [ COARSE_W-1:0] fe_coarse;
  phase_t                 fe_phase;
  gate_t                  gate;
  gate_t  [ SP_DELAY-1:0] delay_line;
  gate_t                  beat1;
  gate_t                  beat2;
  event_t                 event_s;
  event_t                 acc_event;
  logic                   sum_valid;
  logic   [CH_ADDR_W-1:0] sum_addr;
  logic                   sum_last;
  logic                   wr_valid;
  logic   [CH_ADDR_W-1:0] wr_addr;
  logic                   wr_last;

  clm_tap_chain u_chain (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_shot      (i_shot),
      .i_cfg       (i_cfg),
      .i_pix_cfg   (i_pix_cfg),
      .i_hit       (i_hit),
      .i_cnt_clr   (i_cnt_clr),
      .i_dma_req   (i_dma_req),
      .i_dma_bank  (i_dma_bank),
      .i_dma_addr  (i_dma_addr),
      .o_tap_valid (tap_valid),
      .o_tap_addr  (tap_addr),
      .o_fe_pending(fe_pending),
      .o_fe_wait   (fe_wait),
      .o_fe_active (fe_active),
      .o_fe_stop   (fe_stop),
      .o_fe_coarse (fe_coarse),
      .o_fe_phase  (fe_phase),
      .o_gate      (gate),
      .o_delay     (delay_line),
      .o_beat1     (beat1),
      .o_beat2     (beat2),
      .o_event     (event_s),
      .o_acc_event (acc_event),
      .o_sum_valid (sum_valid),
      .o_sum_addr  (sum_addr),
      .o_sum_last  (sum_last),
      .o_wr_valid  (wr_valid),
      .o_wr_addr   (wr_addr),
      .o_wr_last   (wr_last)
  );

  // Reset in the first step
`ifdef STEP_CHECK
  // A step check starts from any state, as the induction step does
  logic init_r;
  logic step_assumed;

  clm_step_window u_step (
      .i_clk    (i_clk),
      .o_assumed(step_assumed)
  );
`else
  logic init_r = 1'b1;
`endif

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Shot tracker, word w expected at count wait + TAP_FIRST + 8w
  logic                   busy;
  logic   [  COUNT_W-1:0] count;
  logic   [  COUNT_W-1:0] wait_cycles;
  phase_t                 phase;
  logic                   tapped;
  logic   [  COUNT_W-1:0] since_first;
  logic                   tap_expect;
  logic   [CH_ADDR_W-1:0] tap_word;

  clm_shot_track #(
      .COUNT_W(COUNT_W),
      .LAST   (TRACK_LAST),
      .LATE   (TAP_LAST + SP_DELAY - TRACK_LAST)
  ) u_track (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_late  (late),
      .i_shot  (i_shot),
      .i_pix_cfg(i_pix_cfg),
      .o_busy  (busy),
      .o_count (count),
      .o_wait  (wait_cycles),
      .o_shift (),
      .o_phase (phase),
      .o_mask  ()
  );

  assign tapped = phase.coarse && phase.last;
  assign since_first = count - wait_cycles - delay - COUNT_W'(TAP_FIRST);
  assign tap_expect = busy && tapped && (count >= wait_cycles + delay + COUNT_W'(TAP_FIRST))
      && (count <= wait_cycles + delay + COUNT_W'(TAP_LAST)) && (since_first[SUB_W-1:0] == '0);
  assign tap_word = CH_ADDR_W'(since_first >> SUB_W);

  logic [SP_MODE_W-1:0] sp_mode_r;

  always_ff @(posedge i_clk) begin
    sp_mode_r <= i_cfg.sp_mode;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (i_cfg.sp_mode <= SP_MODE_W'(2));
    if (busy) begin
      assume (i_cfg.sp_mode == sp_mode_r);
    end
  end

  // Checks
  always_comb begin
    if (!init_r && i_rst_n) begin
      `CLM_CHECK(tap_valid == tap_expect);
      if (tap_valid) begin
        `CLM_CHECK(tap_addr == tap_word);
      end
    end
  end

  // Invariants for the induction
  // Each stage holds gate beat j exactly k cycles after the front end output
  // would have, and is empty otherwise. The spatial delay line shifts in
  // every mode, and the stages after it are delay cycles later.
  localparam int unsigned STAGES = 5 + SP_DELAY;

  logic   [STAGES-1:0]               stage_valid;
  logic   [STAGES-1:0]               stage_first;
  logic   [STAGES-1:0]               stage_last;
  logic   [STAGES-1:0][COARSE_W-1:0] stage_coarse;
  phase_t [STAGES-1:0]               stage_phase;
  logic   [STAGES-1:0][ COUNT_W-1:0] stage_lag;

  always_comb begin
    gate_t [STAGES-1:0] stage;

    stage[0] = gate;
    for (int i = 0; i < SP_DELAY; i++) begin
      stage[1+i] = delay_line[i];
      stage_lag[1+i] = COUNT_W'(1 + i);
    end
    stage[SP_DELAY+1] = beat1;
    stage[SP_DELAY+2] = beat2;
    stage[SP_DELAY+3] = '{
        valid: event_s.valid,
        first: event_s.first,
        last: event_s.last,
        coarse: event_s.coarse,
        phase: event_s.phase,
        default: '0
    };
    stage[SP_DELAY+4] = '{
        valid: acc_event.valid,
        first: acc_event.first,
        last: acc_event.last,
        coarse: acc_event.coarse,
        phase: acc_event.phase,
        default: '0
    };
    stage_lag[0] = '0;
    for (int k = 1; k < 5; k++) begin
      stage_lag[SP_DELAY+k] = delay + COUNT_W'(k);
    end

    for (int k = 0; k < STAGES; k++) begin
      stage_valid[k]  = stage[k].valid;
      stage_first[k]  = stage[k].first;
      stage_last[k]   = stage[k].last;
      stage_coarse[k] = stage[k].coarse;
      stage_phase[k]  = stage[k].phase;
    end
  end

  function automatic logic in_gate(logic [COUNT_W-1:0] count, logic [COUNT_W-1:0] wait_cycles,
                                   logic [COUNT_W-1:0] lag);
    return (count >= wait_cycles + COUNT_W'(2) + lag)
        && (count <= wait_cycles + COUNT_W'(2 + GATE_CYCLES - 1) + lag);
  endfunction

  always_comb begin
    if (!init_r && i_rst_n) begin
      `CLM_CHECK(fe_pending == (busy && (count <= wait_cycles)));
      if (fe_pending) begin
        `CLM_CHECK(fe_wait == wait_cycles - count);
      end
      `CLM_CHECK(
          fe_active == (busy && (count >= wait_cycles + 1)
                            && (count <= wait_cycles + GATE_CYCLES)));
      if (fe_active) begin
        `CLM_CHECK(fe_coarse == COARSE_W'(count - wait_cycles - 1));
      end else begin
        `CLM_CHECK(fe_coarse == '0);
      end
      `CLM_CHECK(fe_stop == (busy && (count == wait_cycles + GATE_CYCLES)));
      if (busy) begin
        `CLM_CHECK(fe_phase == phase);
      end
      for (int k = 0; k < STAGES; k++) begin
        logic [COUNT_W-1:0] beat;
        beat = count - wait_cycles - COUNT_W'(2) - stage_lag[k];
        if (busy && in_gate(count, wait_cycles, stage_lag[k])) begin
          `CLM_CHECK(stage_valid[k]);
          `CLM_CHECK(stage_coarse[k] == COARSE_W'(beat));
          `CLM_CHECK(stage_first[k] == (beat == '0));
          `CLM_CHECK(stage_last[k] == (beat == COUNT_W'(GATE_CYCLES - 1)));
          `CLM_CHECK(stage_phase[k] == phase);
        end else begin
          `CLM_CHECK(!stage_valid[k]);
          `CLM_CHECK(stage_coarse[k] == '0);
          `CLM_CHECK(!stage_first[k]);
          `CLM_CHECK(!stage_last[k]);
          `CLM_CHECK(stage_phase[k] == '0);
        end
      end
      begin
        logic [COUNT_W-1:0] beat;
        beat = count - wait_cycles - COUNT_W'(2 + 5) - delay;
        `CLM_CHECK(sum_valid == (busy && in_gate(count, wait_cycles, delay + COUNT_W'(5)
                   ) && phase.coarse && (beat[SUB_W-1:0] == '1)));
        if (sum_valid) begin
          `CLM_CHECK(sum_addr == CH_ADDR_W'(beat >> SUB_W));
          `CLM_CHECK(sum_last == phase.last);
        end
        beat = count - wait_cycles - COUNT_W'(3 + 5) - delay;
        `CLM_CHECK(wr_valid == (busy && in_gate(count, wait_cycles, delay + COUNT_W'(6)
                   ) && phase.coarse && (beat[SUB_W-1:0] == '1)));
        if (wr_valid) begin
          `CLM_CHECK(wr_addr == CH_ADDR_W'(beat >> SUB_W));
          `CLM_CHECK(wr_last == phase.last);
        end
      end
    end
  end

endmodule
