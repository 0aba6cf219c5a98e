// Event and tap latency of a channel from its front end, with and without the spatial delay
module clm_chan_sva
  import clm_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input cfg_t                   i_cfg,
    input gate_t                  i_gate,
    input event_t                 i_event,
    input logic                   i_tap_valid,
    input logic   [CH_ADDR_W-1:0] i_tap_addr
);

  // A beat reaches the detector output 3 cycles after the front end, and
  // its word is tapped 6 cycles after the word's last beat. Both come
  // SP_DELAY cycles later with SP_MODE above 0.
  localparam int unsigned EVENT_LAG = 3;
  localparam int unsigned TAP_LAG = 6;
  localparam int unsigned LINE = TAP_LAG + SP_DELAY;
  localparam int unsigned WORD_W_BITS = $clog2(WORD_BINS);

  typedef struct packed {
    logic                valid;
    logic                first;
    logic                last;
    logic [COARSE_W-1:0] coarse;
    phase_t              phase;
  } beat_t;

  // Front-end beats of the last LINE cycles
  beat_t                         beat;
  logic                          word_end;
  beat_t [LINE:1]                beat_line_r;
  logic  [LINE:1]                word_end_line_r;
  logic  [LINE:1][CH_ADDR_W-1:0] word_line_r;

  assign beat = '{
          valid: i_gate.valid,
          first: i_gate.first,
          last: i_gate.last,
          coarse: i_gate.coarse,
          phase: i_gate.phase
      };
  assign word_end = i_gate.valid && i_gate.phase.coarse && i_gate.phase.last
      && (i_gate.coarse[WORD_W_BITS-1:0] == '1);

  always_ff @(posedge i_clk) begin
    beat_line_r     <= {beat_line_r[LINE-1:1], beat};
    word_end_line_r <= {word_end_line_r[LINE-1:1], word_end};
    word_line_r     <= {word_line_r[LINE-1:1], CH_ADDR_W'(i_gate.coarse >> WORD_W_BITS)};
  end

  // Cycles since reset, so the lines hold only beats from after it
  logic [4:0] settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else if (settled_r != '1) begin
      settled_r <= settled_r + 1'b1;
    end
  end

  // Lags of the active mode
  logic                  late;
  logic                  checked;
  beat_t                 event_beat;
  beat_t                 event_expect;
  logic                  tap_expect;
  logic  [CH_ADDR_W-1:0] tap_word;

  assign late = (i_cfg.sp_mode != '0);
  assign checked = (settled_r > 5'(LINE));
  assign event_beat = '{
          valid: i_event.valid,
          first: i_event.first,
          last: i_event.last,
          coarse: i_event.coarse,
          phase: i_event.phase
      };
  assign event_expect = late ? beat_line_r[EVENT_LAG+SP_DELAY] : beat_line_r[EVENT_LAG];
  assign tap_expect = late ? word_end_line_r[TAP_LAG+SP_DELAY] : word_end_line_r[TAP_LAG];
  assign tap_word = late ? word_line_r[TAP_LAG+SP_DELAY] : word_line_r[TAP_LAG];

  // Checks
  a_event_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checked |-> event_beat == event_expect)
  else
    $error(
        "clm_chan: event of gate cycle %0d not %0d cycles after its front-end beat",
        $sampled(
            i_event.coarse
        ),
        late ? EVENT_LAG + SP_DELAY : EVENT_LAG
    );

  a_tap_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checked |-> (i_tap_valid == tap_expect) && (!i_tap_valid || (i_tap_addr == tap_word)))
  else
    $error(
        "clm_chan: tap of word %0d not %0d cycles after the word's last front-end beat",
        $sampled(
            i_tap_addr
        ),
        late ? TAP_LAG + SP_DELAY : TAP_LAG
    );

endmodule

bind clm_chan clm_chan_sva u_chan_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cfg      (cfg_r),
    .i_gate     (gate),
    .i_event    (event_s),
    .i_tap_valid(tap_valid),
    .i_tap_addr (tap_addr)
);
