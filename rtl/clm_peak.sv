// Zone decision of one channel from the final coarse-shot tap
//
// The tapped words are serialised into one coarse bin per cycle, which keeps
// pace with the tap (eight bins per eight cycles), so the boxcar sums, the
// peak test and the greedy selection (clm_peak_sel) run in a single pass
// while the last coarse shot streams in, and the bank is never read back. The
// ambient path (clm_peak_amb) runs beside it, and the picks that clear its
// threshold are sorted into range order. In flash mode each row's last coarse
// shot is a tap of its own, and its decision must end before the next row's
// tap begins, so the rows share this one decision path.
module clm_peak
  import clm_pkg::*;
  import clm_peak_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  cfg_t                      i_cfg,
    input  logic                      i_tap_valid,
    input  logic      [CH_ADDR_W-1:0] i_tap_addr,
    input  logic      [    ROW_W-1:0] i_tap_row,
    input  logic      [   WORD_W-1:0] i_tap_data,
    output logic                      o_zone_load,
    output logic      [    ROW_W-1:0] o_zone_row,
    output zone_set_t                 o_zones,
    output logic      [    AMB_W-1:0] o_ambient
);

  localparam int unsigned BOX_MAX = 4;
  localparam int unsigned PAD_BINS = BOX_MAX;
  localparam int unsigned STEPS = GATE_CYCLES + PAD_BINS;
  localparam int unsigned STEP_W = $clog2(STEPS + 1);
  localparam int unsigned RING = (ZONES > 2) ? 128 : 64;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned SORT_W = (ZONES > 1) ? $clog2(ZONES + 1) : 1;
  localparam int unsigned DECISION_BUDGET = 160;
  // Front end, coincidence and accumulator lie between the gate end and
  // the last tap, so we keep a few cycles more than their sum
  localparam int unsigned TAP_LATENCY = 12;
  localparam logic [CH_ADDR_W-1:0] LAST_WORD = CH_ADDR_W'(CH_WORDS - 1);

  logic [2:0] box_len;
  logic [5:0] sep;

  assign box_len = i_cfg.boxcar;
  assign sep     = i_cfg.min_sep;

  // Tap buffer and bin serialiser
  logic              restart;
  logic              pend_valid_r;
  logic [WORD_W-1:0] pend_data_r;
  logic [WORD_W-1:0] ser_data_r;
  logic [       3:0] ser_left_r;
  logic [STEP_W-1:0] step_r;
  logic              ser_run_r;
  logic              emit;
  logic              emit_pad;
  logic              ser_load;
  logic [ BIN_W-1:0] emit_bin;

  assign restart  = i_tap_valid && (i_tap_addr == '0);
  assign emit_pad = ser_run_r && (ser_left_r == '0) && (step_r >= STEP_W'(GATE_CYCLES));
  assign emit     = (ser_left_r != '0) || emit_pad;
  assign emit_bin = (ser_left_r != '0) ? ser_data_r[BIN_W-1:0] : '0;
  assign ser_load = pend_valid_r && (ser_left_r <= 4'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
      ser_left_r   <= '0;
      step_r       <= '0;
      ser_run_r    <= 1'b0;
    end else begin
      if (i_tap_valid) begin
        pend_valid_r <= 1'b1;
      end else if (ser_load) begin
        pend_valid_r <= 1'b0;
      end

      if (ser_load) begin
        ser_left_r <= 4'(WORD_BINS);
      end else if (ser_left_r != '0) begin
        ser_left_r <= ser_left_r - 1'b1;
      end

      if (restart) begin
        step_r    <= '0;
        ser_run_r <= 1'b1;
      end else if (emit) begin
        step_r <= step_r + 1'b1;
        if (step_r == STEP_W'(STEPS - 1)) begin
          ser_run_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tap_valid) begin
      pend_data_r <= i_tap_data;
    end
    if (ser_load) begin
      ser_data_r <= pend_data_r;
    end else if (ser_left_r != '0) begin
      ser_data_r <= ser_data_r >> BIN_W;
    end
  end

  // Boxcar sums
  logic        [BOX_MAX-1:0][BIN_W-1:0] win_r;
  logic        [BOX_MAX-1:0][BIN_W-1:0] win_nxt;
  logic        [    Y_W-1:0]            box_nxt;
  logic        [    Y_W-1:0]            box0_r;
  logic        [    Y_W-1:0]            box1_r;
  logic        [    Y_W-1:0]            box2_r;
  logic                                 box_valid_r;
  logic                                 box_last_r;
  logic signed [  REL_W-1:0]            box_pos_r;

  always_comb begin
    win_nxt = {win_r[BOX_MAX-2:0], emit_bin};
    box_nxt = '0;
    for (int i = 0; i < BOX_MAX; i++) begin
      if (i < box_len) begin
        box_nxt = box_nxt + Y_W'(win_nxt[i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_r       <= '0;
      box0_r      <= '0;
      box1_r      <= '0;
      box2_r      <= '0;
      box_valid_r <= 1'b0;
      box_last_r  <= 1'b0;
      box_pos_r   <= '0;
    end else begin
      box_valid_r <= emit;
      box_last_r  <= emit && (step_r == STEP_W'(STEPS - 1));
      if (restart) begin
        win_r  <= '0;
        box0_r <= '0;
        box1_r <= '0;
        box2_r <= '0;
      end else if (emit) begin
        win_r     <= win_nxt;
        box0_r    <= box_nxt;
        box1_r    <= box0_r;
        box2_r    <= box1_r;
        box_pos_r <= REL_W'(step_r) - REL_W'(box_len);
      end
    end
  end

  // Peak test, y[j] in box1 with its neighbours in box2 and box0, and the
  // peak stream delayed by S and 2S from a ring of recent peak sums
  logic                    pos_ok;
  logic        [  Y_W-1:0] y_left;
  logic                    is_peak;
  logic        [POS_W-1:0] peak_pos;
  logic        [  Y_W-1:0] peak_y;
  logic signed [REL_W-1:0] pos_b;
  logic signed [REL_W-1:0] pos_c;
  logic        [  Y_W-1:0] ring_r    [RING];
  logic                    a_valid_r;
  logic                    a_last_r;
  cand_t                   a_r;
  cand_t                   b_r;
  cand_t                   c_r;

  assign pos_ok   = (box_pos_r >= 0) && (box_pos_r < REL_W'(GATE_CYCLES));
  assign y_left   = (box_pos_r == 0) ? '0 : box2_r;
  assign is_peak  = pos_ok && (box1_r > y_left) && (box1_r >= box0_r);
  assign peak_pos = POS_W'(box_pos_r);
  assign peak_y   = is_peak ? box1_r : '0;
  assign pos_b    = box_pos_r - REL_W'(sep);
  assign pos_c    = box_pos_r - REL_W'({sep, 1'b0});

  always_ff @(posedge i_clk) begin
    if (box_valid_r && pos_ok) begin
      ring_r[peak_pos[RING_W-1:0]] <= peak_y;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      a_last_r  <= 1'b0;
    end else begin
      a_valid_r <= box_valid_r && pos_ok;
      a_last_r  <= box_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (box_valid_r) begin
      a_r.pos <= peak_pos;
      a_r.y   <= peak_y;
      b_r.pos <= POS_W'(pos_b);
      b_r.y   <= (pos_b >= 0) ? ring_r[pos_b[RING_W-1:0]] : '0;
      c_r.pos <= POS_W'(pos_c);
      c_r.y   <= (pos_c >= 0) ? ring_r[pos_c[RING_W-1:0]] : '0;
    end
  end

  // Greedy picks
  cand_t [ZONES-1:0] picks;

  clm_peak_sel u_sel (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (i_cfg),
      .i_restart(restart),
      .i_valid  (a_valid_r),
      .i_peak   (a_r),
      .i_peak_s (b_r),
      .i_peak_2s(c_r),
      .o_picks  (picks)
  );

  // Ambient and threshold
  logic             thr_load;
  logic [THR_W-1:0] thr;
  logic [AMB_W-1:0] amb;

  clm_peak_amb u_amb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_tap_valid(i_tap_valid),
      .i_tap_addr (i_tap_addr),
      .i_tap_data (i_tap_data),
      .o_thr_load (thr_load),
      .o_thr      (thr),
      .o_ambient  (amb)
  );

  // Join of the two paths
  logic peaks_ready_r;
  logic thr_ready_r;
  logic decide;

  assign decide = peaks_ready_r && thr_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      peaks_ready_r <= 1'b0;
      thr_ready_r   <= 1'b0;
    end else if (decide) begin
      peaks_ready_r <= 1'b0;
      thr_ready_r   <= 1'b0;
    end else begin
      if (a_last_r) begin
        peaks_ready_r <= 1'b1;
      end
      if (thr_load) begin
        thr_ready_r <= 1'b1;
      end
    end
  end

  // Threshold test and range order, odd-even transposition over ZONES passes
  logic      [ ZONES-1:0]            sort_valid_r;
  logic      [ ZONES-1:0][POS_W-1:0] sort_pos_r;
  logic      [ ZONES-1:0]            sort_valid_nxt;
  logic      [ ZONES-1:0][POS_W-1:0] sort_pos_nxt;
  logic      [SORT_W-1:0]            sort_pass_r;
  logic                              sort_busy_r;
  logic                              load_r;
  zone_set_t                         zones_r;
  logic      [ AMB_W-1:0]            ambient_r;
  logic      [ ROW_W-1:0]            tap_row_r;
  logic      [ ROW_W-1:0]            zone_row_r;

  always_comb begin
    sort_valid_nxt = sort_valid_r;
    sort_pos_nxt   = sort_pos_r;
    for (int i = 0; i + 1 < ZONES; i++) begin
      if ((i % 2) == int'(sort_pass_r[0])) begin
        if ({!sort_valid_r[i], sort_pos_r[i]} > {!sort_valid_r[i+1], sort_pos_r[i+1]}) begin
          sort_valid_nxt[i]   = sort_valid_r[i+1];
          sort_pos_nxt[i]     = sort_pos_r[i+1];
          sort_valid_nxt[i+1] = sort_valid_r[i];
          sort_pos_nxt[i+1]   = sort_pos_r[i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sort_busy_r <= 1'b0;
      sort_pass_r <= '0;
      load_r      <= 1'b0;
    end else begin
      load_r <= sort_busy_r && (sort_pass_r == SORT_W'(ZONES - 1));
      if (decide) begin
        sort_busy_r <= 1'b1;
        sort_pass_r <= '0;
      end else if (sort_busy_r) begin
        sort_pass_r <= sort_pass_r + 1'b1;
        if (sort_pass_r == SORT_W'(ZONES - 1)) begin
          sort_busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide) begin
      for (int z = 0; z < ZONES; z++) begin
        sort_valid_r[z] <= (picks[z].y != '0) && (THR_W'({picks[z].y, 8'd0}) > THR_W'(thr));
        sort_pos_r[z]   <= picks[z].pos;
      end
    end else if (sort_busy_r) begin
      sort_valid_r <= sort_valid_nxt;
      sort_pos_r   <= sort_pos_nxt;
    end
  end

  // Row of the decision, taken with the last tap word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_row_r <= '0;
    end else if (i_tap_valid && (i_tap_addr == LAST_WORD)) begin
      tap_row_r <= i_tap_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zones_r    <= '0;
      ambient_r  <= '0;
      zone_row_r <= '0;
    end else if (sort_busy_r && (sort_pass_r == SORT_W'(ZONES - 1))) begin
      ambient_r  <= amb;
      zone_row_r <= tap_row_r;
      for (int z = 0; z < ZONES; z++) begin
        zones_r.valid[z] <= sort_valid_nxt[z];
        zones_r.base[z]  <= sort_valid_nxt[z]
            ? BASE_W'({sort_pos_nxt[z], 3'd0}) + BASE_W'({box_len, 2'd0}) - BASE_W'(64) : '0;
      end
    end
  end

  assign o_zone_load = load_r;
  assign o_zone_row  = zone_row_r;
  assign o_zones     = zones_r;
  assign o_ambient   = ambient_r;

  // Checks
  logic [7:0] budget_r;
  logic       budget_run_r;
  logic       decision_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_open_r <= 1'b0;
    end else if (i_tap_valid && (i_tap_addr == LAST_WORD)) begin
      decision_open_r <= 1'b1;
    end else if (load_r) begin
      decision_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      budget_run_r <= 1'b0;
      budget_r     <= '0;
    end else if (i_tap_valid && (i_tap_addr == LAST_WORD)) begin
      budget_run_r <= 1'b1;
      budget_r     <= '0;
    end else if (load_r) begin
      budget_run_r <= 1'b0;
    end else if (budget_run_r) begin
      budget_r <= budget_r + 1'b1;
    end
  end

  // The spare window bin is not needed by the single-pass search
  logic unused_peak;
  assign unused_peak = ^win_r[BOX_MAX-1];

  // With spatial coincidence on, the taps come SP_DELAY cycles later after
  // the same gate end, so the decision has that much less time after them
  logic [7:0] budget_allow;

  assign budget_allow = (i_cfg.sp_mode == '0) ? 8'(DECISION_BUDGET - TAP_LATENCY)
      : 8'(DECISION_BUDGET - TAP_LATENCY - SP_DELAY);

  a_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) budget_run_r |-> (budget_r < budget_allow))
  else $error("clm_peak: zone decision over budget");

  // A restart clears the decision path, so a row's zone set must be loaded
  // before the first tap word of the next row arrives
  a_load_before_next_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart |-> !decision_open_r || load_r)
  else
    $error("clm_peak: tap of row %0d began before the zone load of row %0d", i_tap_row, tap_row_r);

  a_tap_row_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tap_valid && (i_tap_addr != '0) |-> (i_tap_row == $past(
      i_tap_row, 8
  )))
  else $error("clm_peak: tap row changed inside a shot");

  a_tap_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tap_valid |-> !pend_valid_r || ser_load)
  else $error("clm_peak: tap word arrived before the previous one was taken");

  a_ring_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) box_valid_r |-> (sep >= 6'(WORD_BINS)))
  else $error("clm_peak: minimum separation below 8");

  a_load_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_zone_load |=> !o_zone_load)
  else $error("clm_peak: zone load longer than one cycle");

endmodule
