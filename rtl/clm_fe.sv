// Channel front end, raw hits to aligned gate beats
//
// We register the raw hits and keep one more cycle of them, so every aligned
// gate cycle can be cut out of two consecutive input cycles with a shift by
// the sub-bin part of D + T0. A shot loads a wait counter with the cycle part
// of that offset and latches the SPAD mask of its row's pixel, and the gate
// then runs for 768 beats with that mask and the blanking limit applied.
// Output beats trail the hits by a fixed three cycles.
module clm_fe
  import clm_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  shot_t                        i_shot,
    input  cfg_t                         i_cfg,
    input  ch_cfg_t [ ROWS-1:0]          i_pix_cfg,
    input  logic    [SPADS-1:0][SUB-1:0] i_hit,
    output gate_t                        o_gate,
    output logic                         o_idle
);

  localparam int unsigned OFFSET_W = T0_W + 1;
  localparam int unsigned WAIT_W = OFFSET_W - SUB_W + 1;

  typedef logic [SPADS-1:0][SUB-1:0] hits_t;

  // Input stage
  hits_t hit_r;
  hits_t hit_prev_r;

  always_ff @(posedge i_clk) begin
    hit_r      <= i_hit;
    hit_prev_r <= hit_r;
  end

  // Pixel of the shot's row
  ch_cfg_t pix;

  always_comb begin
    pix = i_pix_cfg[0];
    for (int r = 1; r < ROWS; r++) begin
      if (i_shot.phase.row == ROW_W'(r)) begin
        pix = i_pix_cfg[r];
      end
    end
  end

  // Gate timing
  logic   [OFFSET_W-1:0] offset;
  logic                  pending_r;
  logic                  pending_nxt;
  logic   [  WAIT_W-1:0] wait_r;
  logic   [  WAIT_W-1:0] wait_nxt;
  logic   [   SUB_W-1:0] shift_r;
  logic   [   SUB_W-1:0] shift_nxt;
  phase_t                phase_r;
  phase_t                phase_nxt;
  logic                  active_r;
  logic                  active_nxt;
  logic   [COARSE_W-1:0] coarse_r;
  logic   [COARSE_W-1:0] coarse_nxt;
  logic                  start;
  logic                  stop;

  assign offset = OFFSET_W'(i_shot.sub) + OFFSET_W'(pix.t0);

  // Beat 0 is cut while hit_r holds cycle F + (offset >> 3) + 1, so active_r
  // must rise (offset >> 3) + 1 cycles after the shot is registered.
  assign start  = pending_r && (wait_r == '0);
  assign stop   = active_r && (coarse_r == COARSE_W'(GATE_CYCLES - 1));

  always_comb begin
    pending_nxt = pending_r;
    wait_nxt    = wait_r;
    shift_nxt   = shift_r;
    phase_nxt   = phase_r;
    active_nxt  = active_r;
    coarse_nxt  = coarse_r;

    if (pending_r) begin
      wait_nxt = wait_r - 1'b1;
    end
    if (start) begin
      pending_nxt = 1'b0;
      active_nxt  = 1'b1;
    end
    if (active_r) begin
      coarse_nxt = coarse_r + 1'b1;
    end
    if (stop) begin
      active_nxt = 1'b0;
      coarse_nxt = '0;
    end

    if (i_shot.fire) begin
      pending_nxt = 1'b1;
      wait_nxt    = WAIT_W'(offset >> SUB_W);
      shift_nxt   = offset[SUB_W-1:0];
      phase_nxt   = i_shot.phase;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      wait_r    <= '0;
      shift_r   <= '0;
      phase_r   <= '0;
      active_r  <= 1'b0;
      coarse_r  <= '0;
    end else begin
      pending_r <= pending_nxt;
      wait_r    <= wait_nxt;
      shift_r   <= shift_nxt;
      phase_r   <= phase_nxt;
      active_r  <= active_nxt;
      coarse_r  <= coarse_nxt;
    end
  end

  // The mask is taken with the shot, so the beats never select a pixel
  logic [SPADS-1:0] mask_r;

  always_ff @(posedge i_clk) begin
    if (i_shot.fire) begin
      mask_r <= pix.mask;
    end
  end

  assign o_idle = !pending_r && !active_r;

  // Calibration belongs to the lanes
  logic unused_cal;
  assign unused_cal = ^pix.cal;

  // Blanking mask of the current beat
  logic [COARSE_W-1:0] blank_cycle;
  logic [   SUB_W-1:0] blank_sub;
  logic [     SUB-1:0] keep;

  assign blank_cycle = i_cfg.blank[FINE_W-1:SUB_W];
  assign blank_sub   = i_cfg.blank[SUB_W-1:0];

  always_comb begin
    for (int k = 0; k < SUB; k++) begin
      if (coarse_r > blank_cycle) begin
        keep[k] = 1'b1;
      end else if (coarse_r == blank_cycle) begin
        keep[k] = (SUB_W'(k) >= blank_sub);
      end else begin
        keep[k] = 1'b0;
      end
    end
  end

  // Alignment, mask and blanking
  hits_t aligned;

  always_comb begin
    for (int s = 0; s < SPADS; s++) begin
      logic [2*SUB-1:0] pair;
      logic [  SUB-1:0] shifted;
      pair    = {hit_r[s], hit_prev_r[s]};
      shifted = SUB'(pair >> shift_r);
      aligned[s] = shifted[SUB-1:0] & keep & {SUB{mask_r[s] & active_r}};
    end
  end

  // Output beat
  gate_t gate_nxt;

  always_comb begin
    gate_nxt        = '0;
    gate_nxt.valid  = active_r;
    gate_nxt.first  = active_r && (coarse_r == '0);
    gate_nxt.last   = stop;
    gate_nxt.coarse = active_r ? coarse_r : '0;
    gate_nxt.hits   = aligned;
    gate_nxt.phase  = active_r ? phase_r : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_gate <= '0;
    end else begin
      o_gate <= gate_nxt;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_shot_outside_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_shot.fire |-> !pending_r && !active_r)
  else $error("clm_fe: shot inside an open gate");

  a_gate_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gate.valid && !o_gate.last |=> o_gate.valid && (o_gate.coarse == $past(
      o_gate.coarse
  ) + 1'b1))
  else $error("clm_fe: gate beats not contiguous");

  a_gate_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gate.valid |-> (o_gate.first == (o_gate.coarse == '0)))
  else $error("clm_fe: first flag out of place");

  // Beat of an open gate in the cycle before. The spatial stage counts its
  // hit history only from a first beat on, so a gate must open with one.
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else begin
      open_r <= o_gate.valid && !o_gate.last;
    end
  end

  a_gate_opens_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gate.valid && !o_gate.first |-> open_r)
  else $error("clm_fe: gate beat without an open gate before it");

  a_gate_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gate.valid |-> (o_gate.last == (o_gate.coarse == COARSE_W'(GATE_CYCLES - 1))))
  else $error("clm_fe: last flag out of place");

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_gate.valid |-> (o_gate.hits == '0) && !o_gate.first && !o_gate.last)
  else $error("clm_fe: hits outside the gate");

  a_row_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_shot.fire |-> (32'(i_shot.phase.row) < ROWS) && (i_shot.phase.flash || (i_shot.phase.row == '0)))
  else $error("clm_fe: shot for row %0d", i_shot.phase.row);

  a_blank_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_shot.fire |-> (i_cfg.blank < FINE_W'(GATE_BINS)))
  else $error("clm_fe: blanking limit past the gate");
`endif

endmodule
