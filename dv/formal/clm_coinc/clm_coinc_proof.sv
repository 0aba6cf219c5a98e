// Coincidence detector against a one-bin-per-step model of the spent-hit rule
//
// The model walks the eight fine bins of a beat one after the other. It keeps
// a window of fresh hits per SPAD and a count of blocked positions left, and
// clears the window at every blocked position and at every accept, so a hit
// at or before the spent boundary can never count again. Its events are
// delayed by the detector latency and must match the detector exactly. The
// settings are free but constant, and every input bit is free apart from
// the shape of the gate stream (clm_gate_env).
// With SP_MODE 0 the confirmation is all ones, as the spatial stage gives
// it, and the model has no own-hit or confirmation term, so the match also
// shows that the detector's own-hit term changes nothing there. Above 0 the
// confirmation of each position is free and the model applies both terms.
module clm_coinc_proof
  import clm_pkg::*;
(
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_valid,
    input logic                            i_first,
    input logic                            i_last,
    input logic   [ COARSE_W-1:0]          i_coarse,
    input logic   [    SPADS-1:0][SUB-1:0] i_hits,
    input phase_t                          i_phase,
    input logic   [          5:0]          i_window,
    input logic   [          4:0]          i_coinc_n,
    input logic   [          5:0]          i_holdoff,
    input logic   [SP_MODE_W-1:0]          i_sp_mode,
    input logic   [          4:0]          i_sp_n,
    input logic   [ SP_WIN_W-1:0]          i_sp_win,
    input logic   [      SUB-1:0]          i_confirm,
    input logic                            i_cnt_clr
);

  localparam int unsigned LATENCY = 3;

  // Detector
  cfg_t cfg;
  gate_t gate;
  logic [SUB-1:0] confirm;
  event_t dut_event;
  logic [31:0] singles;
  logic [31:0] accepts;

  always_comb begin
    cfg         = '0;
    cfg.window  = i_window;
    cfg.coinc_n = i_coinc_n;
    cfg.holdoff = i_holdoff;
    cfg.sp_mode = i_sp_mode;
    cfg.sp_n    = i_sp_n;
    cfg.sp_win  = i_sp_win;
    gate        = '0;
    gate.valid  = i_valid;
    gate.first  = i_first;
    gate.last   = i_last;
    gate.coarse = i_coarse;
    gate.hits   = i_hits;
    gate.phase  = i_phase;
    confirm     = (i_sp_mode == '0) ? '1 : i_confirm;
  end

  clm_coinc u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (cfg),
      .i_gate   (gate),
      .i_confirm(confirm),
      .i_cnt_clr(i_cnt_clr),
      .o_event  (dut_event),
      .o_singles(singles),
      .o_accepts(accepts)
  );

  // Settings and gate stream
  logic init_r;
  cfg_t cfg_r;

  clm_gate_env u_env (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (cfg),
      .i_gate (gate),
      .o_init (init_r),
      .o_cfg  (cfg_r)
  );

  // Model
  logic   [  SPADS-1:0][WIN_MAX-1:0] fresh_in;
  logic   [        5:0]              blocked_in;
  logic                              model_double;
  event_t [LATENCY-1:0]              expect_line;

  clm_coinc_model #(
      .LATENCY(LATENCY)
  ) u_model (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (cfg),
      .i_gate   (gate),
      .i_confirm(confirm),
      .i_spatial(i_sp_mode != '0),
      .o_fresh  (fresh_in),
      .o_blocked(blocked_in),
      .o_double (model_double),
      .o_line   (expect_line),
      .o_event  ()
  );

  // Accept counter follows the events a cycle later
  logic [31:0] accepts_r;
  logic        hit_r;
  logic        counted_r;
  logic        clear_r;

  always_ff @(posedge i_clk) begin
    accepts_r <= accepts;
    hit_r     <= dut_event.hit;
    counted_r <= i_rst_n && !init_r;
    clear_r   <= !i_rst_n || i_cnt_clr;
  end

  // Model state and hits as seen by each detector stage, for the invariants
  typedef logic [SPADS-1:0][SUB-1:0] hits_t;

  hits_t                          hits_in;
  hits_t                          hits_d1_r;
  hits_t                          hits_d2_r;
  hits_t                          hits_d3_r;
  logic  [  SUB-1:0]              confirm_d1_r;
  logic  [  SUB-1:0]              confirm_d2_r;
  logic  [  SUB-1:0]              confirm_d3_r;
  logic  [  SUB-1:0]              own_d3;
  logic  [      5:0]              blocked_d1_r;
  logic  [      5:0]              blocked_d2_r;
  logic  [SPADS-1:0][WIN_MAX-1:0] fresh_d1_r;
  logic  [SPADS-1:0][WIN_MAX-1:0] fresh_d2_r;

  assign hits_in = i_valid ? i_hits : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hits_d1_r <= '0;
      hits_d2_r <= '0;
      hits_d3_r <= '0;
    end else begin
      hits_d1_r <= hits_in;
      hits_d2_r <= hits_d1_r;
      hits_d3_r <= hits_d2_r;
    end
    confirm_d1_r <= confirm;
    confirm_d2_r <= confirm_d1_r;
    confirm_d3_r <= confirm_d2_r;
    blocked_d1_r <= blocked_in;
    blocked_d2_r <= blocked_d1_r;
    fresh_d1_r   <= fresh_in;
    fresh_d2_r   <= fresh_d1_r;
  end

  always_comb begin
    for (int p = 0; p < SUB; p++) begin
      own_d3[p] = 1'b0;
      for (int s = 0; s < SPADS; s++) begin
        own_d3[p] = own_d3[p] | hits_d3_r[s][p];
      end
    end
  end

  // The detector boundary, relative to its stage 2 beat, gives the blocked
  // positions and the fresh hits the model holds at the start of that beat.
  logic signed [      5:0]              bound;
  logic        [      5:0]              blocked_expect;
  logic        [SPADS-1:0][WIN_MAX-1:0] fresh_expect;

  assign bound = $signed(u_dut.bound_r);

  always_comb begin
    blocked_expect = (bound >= 0) ? 6'(bound + 1) : '0;
    for (int s = 0; s < SPADS; s++) begin
      for (int d = 0; d < WIN_MAX; d++) begin
        fresh_expect[s][d] = !u_dut.beat2_r.first && (d < int'(cfg_r.window))
                             && hits_d3_r[s][SUB-1-d] && ($signed(-1 - d) > int'(bound));
      end
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (u_dut.beat1_r.valid == expect_line[0].valid);
      assert (u_dut.beat1_r.first == expect_line[0].first);
      assert (u_dut.beat1_r.last == expect_line[0].last);
      assert (u_dut.beat1_r.coarse == expect_line[0].coarse);
      assert (u_dut.beat1_r.phase == expect_line[0].phase);
      assert (u_dut.beat1_r.hits == hits_d1_r);
      assert (u_dut.beat2_r.valid == expect_line[1].valid);
      assert (u_dut.beat2_r.first == expect_line[1].first);
      assert (u_dut.beat2_r.last == expect_line[1].last);
      assert (u_dut.beat2_r.coarse == expect_line[1].coarse);
      assert (u_dut.beat2_r.phase == expect_line[1].phase);
      assert (u_dut.beat2_r.hits == hits_d2_r);
      assert (u_dut.hist_r[0] == (u_dut.beat1_r.first ? '0 : hits_d2_r));
      if (u_dut.beat2_r.valid) begin
        assert (blocked_d2_r == blocked_expect);
        assert (fresh_d2_r == fresh_expect);
      end
      if (u_dut.beat2_r.valid && !u_dut.beat2_r.first) begin
        assert (expect_line[2].valid && !expect_line[2].last);
      end
    end
  end

  // Checks
  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (dut_event == expect_line[LATENCY-1]);
      assert (!model_double);
    end

    // No accept at a position without its confirmation or a hit of its own
    if (!init_r && i_rst_n && dut_event.hit) begin
      assert (confirm_d3_r[dut_event.sub] && own_d3[dut_event.sub]);
    end
    if (counted_r && i_rst_n) begin
      if (clear_r) begin
        assert (accepts == '0);
      end else begin
        assert (accepts == accepts_r + 32'(hit_r));
      end
    end
  end

endmodule
