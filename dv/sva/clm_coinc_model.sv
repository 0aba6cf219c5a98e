// Coincidence detector reference, one fine bin per step
module clm_coinc_model
  import clm_pkg::*;
#(
    parameter int unsigned LATENCY = 3
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  cfg_t                              i_cfg,
    input  gate_t                             i_gate,
    input  logic   [    SUB-1:0]              i_confirm,
    input  logic                              i_spatial,
    output logic   [  SPADS-1:0][WIN_MAX-1:0] o_fresh,
    output logic   [        5:0]              o_blocked,
    output logic                              o_double,
    output event_t [LATENCY-1:0]              o_line,
    output event_t                            o_event
);

  typedef logic [SPADS-1:0][WIN_MAX-1:0] fresh_t;

  // Window of the current settings
  logic [WIN_MAX-1:0] window_mask;

  always_comb begin
    for (int d = 0; d < WIN_MAX; d++) begin
      window_mask[d] = (d < int'(i_cfg.window));
    end
  end

  // State the beat starts from
  fresh_t       fresh_r;
  logic   [5:0] blocked_r;

  assign o_fresh   = i_gate.first ? '0 : fresh_r;
  assign o_blocked = i_gate.first ? '0 : blocked_r;

  // Walk of the eight bins
  // A blocked position and an accept both empty the window, so a hit at or
  // before the spent boundary never counts again. With i_spatial set a
  // position also needs a hit of its own and its confirmation, and one that
  // lacks either leaves the window as it is. Without it the rule is the
  // plain N-of-M count, as with SP_MODE 0.
  fresh_t             fresh_nxt;
  logic   [      5:0] blocked_nxt;
  logic               hit;
  logic   [SUB_W-1:0] sub;

  always_comb begin
    fresh_t       fresh;
    logic   [5:0] blocked;
    int           count;
    logic         own;

    fresh    = o_fresh;
    blocked  = o_blocked;
    hit      = 1'b0;
    sub      = '0;
    o_double = 1'b0;

    for (int p = 0; p < SUB; p++) begin
      count = 0;
      own   = 1'b0;
      for (int s = 0; s < SPADS; s++) begin
        fresh[s] = {fresh[s][WIN_MAX-2:0], i_gate.hits[s][p]} & window_mask;
        count    = count + int'(fresh[s] != '0);
        own      = own | i_gate.hits[s][p];
      end

      if (blocked != '0) begin
        blocked = blocked - 1'b1;
        fresh   = '0;
      end else if ((count >= int'(i_cfg.coinc_n)) && (!i_spatial || (own && i_confirm[p]))) begin
        if (hit) begin
          o_double = 1'b1;
        end else begin
          hit = 1'b1;
          sub = SUB_W'(p);
        end
        blocked = i_cfg.holdoff - 1'b1;
        fresh   = '0;
      end
    end

    if (!i_gate.valid) begin
      hit = 1'b0;
      sub = '0;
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

  // Expected events, one stage per cycle of detector latency
  event_t model_event;

  always_comb begin
    model_event        = '0;
    model_event.valid  = i_gate.valid;
    model_event.first  = i_gate.first;
    model_event.last   = i_gate.last;
    model_event.coarse = i_gate.coarse;
    model_event.phase  = i_gate.phase;
    model_event.hit    = hit;
    model_event.sub    = sub;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_line <= '0;
    end else begin
      o_line <= {o_line[LATENCY-2:0], model_event};
    end
  end

  assign o_event = o_line[LATENCY-1];

endmodule
