// Coincidence events against the one-bin-per-step model that the proof uses
module clm_coinc_sva
  import clm_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input cfg_t             i_cfg,
    input gate_t            i_gate,
    input logic   [SUB-1:0] i_confirm,
    input logic             i_cnt_clr,
    input event_t           i_event,
    input logic   [   31:0] i_accepts
);

  localparam int unsigned LATENCY = 3;

  // Model
  // The detector applies the own-hit and confirmation terms in every mode.
  // The model leaves both out in a gate that reads as with SP_MODE 0, that
  // is with SP_MODE 0 and every confirmation set from the first beat on, as
  // the spatial stage gives them then. There the match is against the plain
  // N-of-M rule. Once a position of the gate has been refused, an unblocked
  // position can count N fresh SPADs without a hit of its own, so the terms
  // stay on for the rest of that gate.
  logic   model_double;
  logic   model_spatial;
  logic   plain;
  logic   plain_r;
  event_t model_event;

  assign plain = (i_cfg.sp_mode == '0) && (i_confirm == '1) && (i_gate.first || plain_r);
  assign model_spatial = !plain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plain_r <= 1'b0;
    end else if (i_gate.valid) begin
      plain_r <= plain;
    end
  end

  clm_coinc_model #(
      .LATENCY(LATENCY)
  ) u_model (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (i_cfg),
      .i_gate   (i_gate),
      .i_confirm(i_confirm),
      .i_spatial(model_spatial),
      .o_fresh  (),
      .o_blocked(),
      .o_double (model_double),
      .o_line   (),
      .o_event  (model_event)
  );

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

  // Confirmation and own hits of each position, aligned with its event
  logic [LATENCY-1:0][SUB-1:0] confirm_line_r;
  logic [LATENCY-1:0][SUB-1:0] own_line_r;
  logic [    SUB-1:0]          own;

  always_comb begin
    for (int p = 0; p < SUB; p++) begin
      own[p] = 1'b0;
      for (int s = 0; s < SPADS; s++) begin
        own[p] = own[p] | (i_gate.valid && i_gate.hits[s][p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    confirm_line_r <= {confirm_line_r[LATENCY-2:0], i_confirm};
    own_line_r     <= {own_line_r[LATENCY-2:0], own};
  end

  // Checks
  a_events_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_event == model_event)
  else
    $error("clm_coinc: event of gate cycle %0d differs from the model", $sampled(i_event.coarse));

  a_one_accept_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !model_double)
  else $error("clm_coinc: the model accepts twice in one gate cycle");

  a_accept_qualified :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event.hit |-> confirm_line_r[LATENCY-1][i_event.sub] && own_line_r[LATENCY-1][i_event.sub])
  else
    $error(
        "clm_coinc: accept at bin %0d of gate cycle %0d without its confirmation or own hit",
        $sampled(
            i_event.sub
        ),
        $sampled(
            i_event.coarse
        )
    );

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
    .i_confirm(i_confirm),
    .i_cnt_clr(i_cnt_clr),
    .i_event  (o_event),
    .i_accepts(o_accepts)
);
