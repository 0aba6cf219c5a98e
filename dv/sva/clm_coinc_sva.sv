// Coincidence events against the one-bin-per-step model of the proof
module clm_coinc_sva
  import clm_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input cfg_t          i_cfg,
    input gate_t         i_gate,
    input logic          i_cnt_clr,
    input event_t        i_event,
    input logic   [31:0] i_accepts
);

  localparam int unsigned LATENCY = 3;

  typedef logic [SPADS-1:0][WIN_MAX-1:0] fresh_t;

  // Window of the current settings
  logic [WIN_MAX-1:0] window_mask;

  always_comb begin
    for (int d = 0; d < WIN_MAX; d++) begin
      window_mask[d] = (d < int'(i_cfg.window));
    end
  end

  // Model, one fine bin per step
  // A blocked position and an accept both empty the window, so a hit at or
  // before the spent boundary never counts again.
  fresh_t             fresh_r;
  logic   [      5:0] blocked_r;
  fresh_t             fresh_nxt;
  logic   [      5:0] blocked_nxt;
  logic               model_hit;
  logic   [SUB_W-1:0] model_sub;
  logic               model_double;

  always_comb begin
    fresh_t       fresh;
    logic   [5:0] blocked;
    int           count;

    fresh        = i_gate.first ? '0 : fresh_r;
    blocked      = i_gate.first ? '0 : blocked_r;
    model_hit    = 1'b0;
    model_sub    = '0;
    model_double = 1'b0;

    for (int p = 0; p < SUB; p++) begin
      count = 0;
      for (int s = 0; s < SPADS; s++) begin
        fresh[s] = {fresh[s][WIN_MAX-2:0], i_gate.hits[s][p]} & window_mask;
        count    = count + int'(fresh[s] != '0);
      end

      if (blocked != '0) begin
        blocked = blocked - 1'b1;
        fresh   = '0;
      end else if (count >= int'(i_cfg.coinc_n)) begin
        if (model_hit) begin
          model_double = 1'b1;
        end else begin
          model_hit = 1'b1;
          model_sub = SUB_W'(p);
        end
        blocked = i_cfg.holdoff - 1'b1;
        fresh   = '0;
      end
    end

    if (!i_gate.valid) begin
      model_hit = 1'b0;
      model_sub = '0;
    end

    fresh_nxt   = fresh;
    blocked_nxt = blocked;
  end

  always_ff @(posedge i_clk) begin
    if (i_gate.valid) begin
      fresh_r   <= fresh_nxt;
      blocked_r <= blocked_nxt;
    end
  end

  // Expected events, delayed to the detector output
  event_t model_event;
  event_t expect_r    [LATENCY];

  always_comb begin
    model_event        = '0;
    model_event.valid  = i_gate.valid;
    model_event.first  = i_gate.first;
    model_event.last   = i_gate.last;
    model_event.coarse = i_gate.coarse;
    model_event.phase  = i_gate.phase;
    model_event.hit    = model_hit;
    model_event.sub    = model_sub;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < LATENCY; i++) begin
        expect_r[i] <= '0;
      end
    end else begin
      expect_r[0] <= model_event;
      for (int i = 1; i < LATENCY; i++) begin
        expect_r[i] <= expect_r[i-1];
      end
    end
  end

  // Accept counter of the previous cycle
  logic [31:0] accepts_r;
  logic        hit_r;
  logic        counted_r;
  logic        clear_r;

  always_ff @(posedge i_clk) begin
    accepts_r <= i_accepts;
    hit_r     <= i_event.hit;
    counted_r <= i_rst_n;
    clear_r   <= !i_rst_n || i_cnt_clr;
  end

  // Checks
  a_events_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event == expect_r[LATENCY-1])
  else
    $error("clm_coinc: event of gate cycle %0d differs from the model", $sampled(i_event.coarse));

  a_one_accept_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !model_double)
  else $error("clm_coinc: the model accepts twice in one gate cycle");

  a_accept_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      counted_r |-> i_accepts == (clear_r ? '0 : accepts_r + 32'(hit_r)))
  else $error("clm_coinc: accept counter %0d does not follow the events", $sampled(i_accepts));

endmodule

bind clm_coinc clm_coinc_sva u_coinc_sva (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_cfg    (i_cfg),
    .i_gate   (i_gate),
    .i_cnt_clr(i_cnt_clr),
    .i_event  (o_event),
    .i_accepts(o_accepts)
);
