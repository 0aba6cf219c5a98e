// N-of-M coincidence detector with a spent-hit boundary
//
// We first find, for every SPAD and each of the eight positions of a cycle,
// the latest hit inside the window ending at that position. Because holdoff
// is at least 8, an accept only moves the spent boundary B for later cycles,
// so the single-cycle loop is just the compare of those latest hits with B,
// the count, the pick of the first accepted position and the update of B.
// B is kept relative to the cycle being evaluated and saturates far in the
// past. A position also needs a hit of its own and its spatial
// confirmation, and both are ANDed in as one registered bit per position.
// Events leave three cycles after their gate beat.
module clm_coinc
  import clm_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  cfg_t                   i_cfg,
    input  gate_t                  i_gate,
    input  logic   [      SUB-1:0] i_confirm,
    input  logic                   i_cnt_clr,
    output event_t                 o_event,
    output logic   [         31:0] o_singles,
    output logic   [         31:0] o_accepts,
    output logic   [SINGLES_W-1:0] o_singles_inc
);

  // Earlier cycles a window can reach into
  localparam int unsigned HIST = (WIN_MAX + SUB - 2) / SUB;
  localparam int unsigned SPAN = (HIST + 1) * SUB;
  // Positions relative to bin 0 of the evaluated cycle, signed
  localparam int unsigned REL_W = 6;
  localparam logic signed [REL_W-1:0] REL_NONE = -(2 ** (REL_W - 1));
  localparam int unsigned BIT_CNT_W = $clog2(SUB + 1);

  typedef logic [SPADS-1:0][SUB-1:0] hits_t;
  typedef logic signed [REL_W-1:0] rel_t;

  // Stage 1, beat and hit history
  gate_t                              beat1_r;
  hits_t                              hist_r      [HIST];
  logic  [WIN_MAX-1:0]                win_mask_r;
  logic  [  SPADS-1:0][BIT_CNT_W-1:0] spad_bits_r;
  logic  [    SUB-1:0]                confirm1_r;

  gate_t                              beat1_nxt;

  always_comb begin
    beat1_nxt = i_gate;
    if (!i_gate.valid) begin
      beat1_nxt.hits = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat1_r <= '0;
    end else begin
      beat1_r <= beat1_nxt;
    end
  end

  // History starts empty at every gate so hits before it never count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_gate.first) begin
      for (int h = 0; h < HIST; h++) begin
        hist_r[h] <= '0;
      end
    end else begin
      hist_r[0] <= beat1_r.hits;
      for (int h = 1; h < HIST; h++) begin
        hist_r[h] <= hist_r[h-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < WIN_MAX; d++) begin
      win_mask_r[d] <= (d < i_cfg.window);
    end
  end

  always_ff @(posedge i_clk) begin
    confirm1_r <= i_confirm;
  end

  // Singles, per-SPAD partial counts
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SPADS; s++) begin
      if (!i_rst_n) begin
        spad_bits_r[s] <= '0;
      end else begin
        spad_bits_r[s] <= $countones(beat1_nxt.hits[s]);
      end
    end
  end

  // Stage 2, latest hit per SPAD and position
  gate_t                          beat2_r;
  rel_t  [    SPADS-1:0][SUB-1:0] latest;
  rel_t  [    SPADS-1:0][SUB-1:0] latest_r;
  logic  [SINGLES_W-1:0]          singles_sum;
  logic  [SINGLES_W-1:0]          singles_sum_r;
  logic  [      SUB-1:0]          own_hit;
  logic  [      SUB-1:0]          qualify_r;

  always_comb begin
    for (int s = 0; s < SPADS; s++) begin
      logic [SPAN-1:0] line;
      line[SPAN-1-:SUB] = beat1_r.hits[s];
      for (int h = 0; h < HIST; h++) begin
        line[SPAN-1-(h+1)*SUB-:SUB] = hist_r[h][s];
      end
      for (int p = 0; p < SUB; p++) begin
        latest[s][p] = REL_NONE;
        // Scan from the oldest bin, so the nearest hit is the one kept
        for (int d = WIN_MAX - 1; d >= 0; d--) begin
          if (win_mask_r[d] && line[HIST*SUB+p-d]) begin
            latest[s][p] = rel_t'(p - d);
          end
        end
      end
    end
  end

  always_comb begin
    singles_sum = '0;
    for (int s = 0; s < SPADS; s++) begin
      singles_sum = singles_sum + SINGLES_W'(spad_bits_r[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat2_r <= '0;
    end else begin
      beat2_r <= beat1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    latest_r <= latest;
  end

  // Own hit and confirmation per position
  always_comb begin
    for (int p = 0; p < SUB; p++) begin
      own_hit[p] = 1'b0;
      for (int s = 0; s < SPADS; s++) begin
        own_hit[p] = own_hit[p] | beat1_r.hits[s][p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    qualify_r <= own_hit & confirm1_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      singles_sum_r <= '0;
    end else begin
      singles_sum_r <= singles_sum;
    end
  end

  // Stage 3, the accept loop
  rel_t                             bound_r;
  rel_t                             bound_nxt;
  rel_t                             bound_step;
  rel_t [  SUB-1:0]                 bound_accept;
  logic [  SUB-1:0][SPAD_CNT_W-1:0] fresh_cnt;
  logic [  SUB-1:0]                 accept;
  logic                             accept_any;
  logic [SUB_W-1:0]                 accept_sub;

  always_comb begin
    for (int p = 0; p < SUB; p++) begin
      fresh_cnt[p] = '0;
      for (int s = 0; s < SPADS; s++) begin
        fresh_cnt[p] = fresh_cnt[p] + SPAD_CNT_W'($signed(latest_r[s][p]) > $signed(bound_r));
      end
      accept[p] = beat2_r.valid && qualify_r[p] && ($signed(rel_t'(p)) > $signed(bound_r)) &&
          (int'(fresh_cnt[p]) >= int'(i_cfg.coinc_n));
    end
  end

  always_comb begin
    accept_any = 1'b0;
    accept_sub = '0;
    for (int p = SUB - 1; p >= 0; p--) begin
      if (accept[p]) begin
        accept_any = 1'b1;
        accept_sub = SUB_W'(p);
      end
    end
  end

  // Boundary for the next cycle, B = g + holdoff - 1 taken 8 bins later
  always_comb begin
    for (int p = 0; p < SUB; p++) begin
      bound_accept[p] = rel_t'(p) + rel_t'(i_cfg.holdoff) - rel_t'(SUB + 1);
    end
    if (bound_r < REL_NONE + rel_t'(SUB)) begin
      bound_step = REL_NONE;
    end else begin
      bound_step = bound_r - rel_t'(SUB);
    end
  end

  always_comb begin
    if (beat2_r.valid && !beat2_r.last && beat1_r.valid && !beat1_r.first) begin
      bound_nxt = accept_any ? bound_accept[accept_sub] : bound_step;
    end else begin
      bound_nxt = REL_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r <= REL_NONE;
    end else begin
      bound_r <= bound_nxt;
    end
  end

  // Events
  event_t event_nxt;

  always_comb begin
    event_nxt        = '0;
    event_nxt.valid  = beat2_r.valid;
    event_nxt.first  = beat2_r.first;
    event_nxt.last   = beat2_r.last;
    event_nxt.coarse = beat2_r.coarse;
    event_nxt.phase  = beat2_r.phase;
    event_nxt.hit    = accept_any;
    event_nxt.sub    = accept_sub;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_event <= '0;
    end else begin
      o_event <= event_nxt;
    end
  end

  // Counters
  assign o_singles_inc = singles_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cnt_clr) begin
      o_singles <= '0;
      o_accepts <= '0;
    end else begin
      o_singles <= o_singles + 32'(singles_sum_r);
      o_accepts <= o_accepts + 32'(o_event.hit);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [FINE_W-1:0] last_accept_r;
  logic              accepted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (o_event.valid && o_event.last)) begin
      accepted_r <= 1'b0;
    end else if (o_event.valid && o_event.hit) begin
      accepted_r    <= 1'b1;
      last_accept_r <= {o_event.coarse, o_event.sub};
    end
  end

  a_accept_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event.valid && o_event.hit && !o_event.first && accepted_r
    |-> ({o_event.coarse, o_event.sub} >= last_accept_r + FINE_W'(i_cfg.holdoff)))
  else $error("clm_coinc: accepts closer than the holdoff");

  a_event_in_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event.hit |-> o_event.valid)
  else $error("clm_coinc: event outside a gate beat");

  a_gate_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_gate.valid && !i_gate.last |=> i_gate.valid && !i_gate.first)
  else $error("clm_coinc: gate beats not contiguous");

  a_gate_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_gate.valid && !i_gate.last) |=> !i_gate.valid || i_gate.first)
  else $error("clm_coinc: gate beat without a gate start");

  a_settings_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_gate.valid |-> (int'(i_cfg.window) >= 2) && (int'(i_cfg.window) <= WIN_MAX)
                     && (int'(i_cfg.holdoff) >= HOLDOFF_MIN) && (int'(i_cfg.holdoff) <= HOLDOFF_MAX)
                     && (int'(i_cfg.coinc_n) >= 1) && (int'(i_cfg.coinc_n) <= SPADS))
  else $error("clm_coinc: coincidence settings out of range");
`endif

endmodule
