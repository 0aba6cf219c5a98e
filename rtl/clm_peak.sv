// Zone decision of one channel from the final coarse-shot tap
//
// The tapped words are serialised into one coarse bin per cycle, which keeps
// pace with the tap (eight bins per eight cycles), so the whole greedy peak
// selection runs in a single pass while the last coarse shot streams in and
// the bank is never read back. Exactness comes from splitting every pick
// at the running leader: a prefix machine on the peak stream delayed by S bins
// holds the best pair left of the leader, and a suffix machine that restarts
// when the leader moves holds the best pair right of it. The ambient path
// keeps the largest word sums in a small insertion list and finishes with a
// bit-serial square root, both well inside the decision budget.
module clm_peak
  import clm_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  cfg_t                      i_cfg,
    input  logic                      i_tap_valid,
    input  logic      [CH_ADDR_W-1:0] i_tap_addr,
    input  logic      [   WORD_W-1:0] i_tap_data,
    output logic                      o_zone_load,
    output zone_set_t                 o_zones,
    output logic      [    AMB_W-1:0] o_ambient
);

  localparam int unsigned POS_W = COARSE_W;
  localparam int unsigned Y_W = BIN_W + 2;
  localparam int unsigned BOX_MAX = 4;
  localparam int unsigned PAD_BINS = BOX_MAX;
  localparam int unsigned STEPS = GATE_CYCLES + PAD_BINS;
  localparam int unsigned STEP_W = $clog2(STEPS + 1);
  localparam int unsigned REL_W = POS_W + 2;
  localparam int unsigned RING = (ZONES > 2) ? 128 : 64;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned TOP = 2 * ZONES;
  localparam int unsigned THR_W = 20;
  localparam int unsigned ROOT_STEPS = THR_W / 2;
  localparam int unsigned PROD_W = TOTAL_W + AMB_SHIFT;
  localparam int unsigned SORT_W = (ZONES > 1) ? $clog2(ZONES + 1) : 1;
  localparam int unsigned DECISION_BUDGET = 160;
  // Front end, coincidence and accumulator lie between the gate end and
  // the last tap, so we keep a few cycles more than their sum
  localparam int unsigned TAP_LATENCY = 12;
  localparam logic [CH_ADDR_W-1:0] LAST_WORD = CH_ADDR_W'(CH_WORDS - 1);

  typedef struct packed {
    logic [POS_W-1:0] pos;
    logic [Y_W-1:0]   y;
  } cand_t;

  // A candidate at a lower position wins a tie
  function automatic cand_t better(cand_t lower, cand_t upper);
    return (lower.y >= upper.y) ? lower : upper;
  endfunction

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

  // Peak test, y[j] in box1 with its neighbours in box2 and box0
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

  // Selection machines
  cand_t lead_r;
  cand_t left_r;
  cand_t left_second_r;
  cand_t pre_c_r;
  cand_t lead_b_r;
  cand_t left_b_r;
  cand_t right_b_r;
  cand_t lead_s_r;
  cand_t left_s_r;
  cand_t right_s_r;
  cand_t pre_s_r;

  cand_t lead_nxt;
  cand_t left_nxt;
  cand_t left_second_nxt;
  cand_t pre_c_nxt;
  cand_t lead_b_nxt;
  cand_t left_b_nxt;
  cand_t right_b_nxt;
  cand_t lead_s_nxt;
  cand_t left_s_nxt;
  cand_t right_s_nxt;
  cand_t pre_s_nxt;

  logic new_lead;
  logic new_lead_b;
  logic in_suffix;
  logic [POS_W:0] lead_reach;
  logic [POS_W:0] lead_b_reach;
  logic [POS_W:0] lead_s_reach;

  assign new_lead     = a_r.y > lead_r.y;
  assign new_lead_b   = b_r.y > lead_b_r.y;
  assign lead_reach   = {1'b0, lead_r.pos} + (POS_W + 1)'(sep);
  assign lead_b_reach = {1'b0, lead_b_r.pos} + (POS_W + 1)'(sep);
  assign lead_s_reach = {1'b0, lead_s_r.pos} + (POS_W + 1)'(sep);
  assign in_suffix    = {1'b0, a_r.pos} >= lead_reach;

  always_comb begin
    // Prefix machine on the stream delayed by S, its left side delayed by 2S
    pre_c_nxt   = (c_r.y > pre_c_r.y) ? c_r : pre_c_r;
    lead_b_nxt  = new_lead_b ? b_r : lead_b_r;
    left_b_nxt  = new_lead_b ? pre_c_nxt : left_b_r;
    right_b_nxt = right_b_r;
    if (new_lead_b) begin
      right_b_nxt = '0;
    end else if (({1'b0, b_r.pos} >= lead_b_reach) && (b_r.y > right_b_r.y)) begin
      right_b_nxt = b_r;
    end

    // Leader and the snapshot of everything at least S to its left
    lead_nxt        = new_lead ? a_r : lead_r;
    left_nxt        = new_lead ? lead_b_nxt : left_r;
    left_second_nxt = new_lead ? better(left_b_nxt, right_b_nxt) : left_second_r;

    // Suffix machine from the leader plus S on
    lead_s_nxt      = lead_s_r;
    left_s_nxt      = left_s_r;
    right_s_nxt     = right_s_r;
    pre_s_nxt       = pre_s_r;
    if (new_lead) begin
      lead_s_nxt  = '0;
      left_s_nxt  = '0;
      right_s_nxt = '0;
      pre_s_nxt   = '0;
    end else begin
      if (({1'b0, b_r.pos} >= lead_reach) && (b_r.y > pre_s_r.y)) begin
        pre_s_nxt = b_r;
      end
      if (in_suffix && (a_r.y > lead_s_r.y)) begin
        lead_s_nxt  = a_r;
        left_s_nxt  = pre_s_nxt;
        right_s_nxt = '0;
      end else if (in_suffix && ({1'b0, a_r.pos} >= lead_s_reach) && (a_r.y > right_s_r.y)) begin
        right_s_nxt = a_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      lead_r        <= '0;
      left_r        <= '0;
      left_second_r <= '0;
      pre_c_r       <= '0;
      lead_b_r      <= '0;
      left_b_r      <= '0;
      right_b_r     <= '0;
      lead_s_r      <= '0;
      left_s_r      <= '0;
      right_s_r     <= '0;
      pre_s_r       <= '0;
    end else if (a_valid_r) begin
      lead_r        <= lead_nxt;
      left_r        <= left_nxt;
      left_second_r <= left_second_nxt;
      pre_c_r       <= pre_c_nxt;
      lead_b_r      <= lead_b_nxt;
      left_b_r      <= left_b_nxt;
      right_b_r     <= right_b_nxt;
      lead_s_r      <= lead_s_nxt;
      left_s_r      <= left_s_nxt;
      right_s_r     <= right_s_nxt;
      pre_s_r       <= pre_s_nxt;
    end
  end

  // Greedy picks in order
  cand_t [ZONES-1:0] picks;
  cand_t             second;
  cand_t             third;
  logic              second_left;

  assign second_left = left_r.y >= lead_s_r.y;
  assign second = second_left ? left_r : lead_s_r;
  assign third = second_left ? better(
      left_second_r, lead_s_r
  ) : better(
      left_r, better(left_s_r, right_s_r)
  );

  assign picks[0] = lead_r;

  if (ZONES > 1) begin : g_second
    assign picks[1] = second;
  end

  if (ZONES > 2) begin : g_third
    assign picks[2] = third;
  end

  // Word sums and the largest of them
  logic [WORD_SUM_W-1:0]                 wsum;
  logic [WORD_SUM_W-1:0]                 wsum_r;
  logic                                  wsum_valid_r;
  logic                                  wsum_first_r;
  logic                                  wsum_last_r;
  logic [   TOTAL_W-1:0]                 total_r;
  logic [       TOP-1:0][WORD_SUM_W-1:0] top_r;
  logic [       TOP-1:0][WORD_SUM_W-1:0] top_base;
  logic [       TOP-1:0]                 above;

  always_comb begin
    wsum = '0;
    for (int b = 0; b < WORD_BINS; b++) begin
      wsum = wsum + WORD_SUM_W'(i_tap_data[b*BIN_W+:BIN_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wsum_valid_r <= 1'b0;
      wsum_first_r <= 1'b0;
      wsum_last_r  <= 1'b0;
    end else begin
      wsum_valid_r <= i_tap_valid;
      wsum_first_r <= i_tap_valid && (i_tap_addr == '0);
      wsum_last_r  <= i_tap_valid && (i_tap_addr == LAST_WORD);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tap_valid) begin
      wsum_r <= wsum;
    end
  end

  always_comb begin
    top_base = wsum_first_r ? '0 : top_r;
    for (int i = 0; i < TOP; i++) begin
      above[i] = wsum_r > top_base[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (wsum_valid_r) begin
      total_r <= (wsum_first_r ? '0 : total_r) + TOTAL_W'(wsum_r);
      for (int i = 0; i < TOP; i++) begin
        if (i > 0 && above[i-1]) begin
          top_r[i] <= top_base[i-1];
        end else if (above[i]) begin
          top_r[i] <= wsum_r;
        end else begin
          top_r[i] <= top_base[i];
        end
      end
    end
  end

  // Ambient and threshold
  logic                            amb_go_r;
  logic                            rem_go_r;
  logic                            a8_go_r;
  logic                            box_go_r;
  logic [             TOTAL_W-1:0] top_sum_r;
  logic [             TOTAL_W-1:0] top_sum;
  logic [             TOTAL_W-1:0] rem_r;
  logic [              PROD_W-1:0] amb_prod;
  logic [               AMB_W-1:0] a8_r;
  logic [               THR_W-1:0] box_amb_r;
  logic [               THR_W-1:0] root_op_r;
  logic [               THR_W-1:0] root_res_r;
  logic [               THR_W-1:0] root_one_r;
  logic [               THR_W-1:0] root_try;
  logic [$clog2(ROOT_STEPS+1)-1:0] root_left_r;
  logic                            root_busy_r;
  logic                            thr_go_r;
  logic [               THR_W-1:0] thr_r;
  logic                            thr_ready_r;

  always_comb begin
    top_sum = '0;
    for (int i = 0; i < TOP; i++) begin
      top_sum = top_sum + TOTAL_W'(top_r[i]);
    end
  end

  assign amb_prod = PROD_W'(rem_r) * PROD_W'(AMB_RECIP);
  assign root_try = root_res_r + root_one_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      amb_go_r    <= 1'b0;
      rem_go_r    <= 1'b0;
      a8_go_r     <= 1'b0;
      box_go_r    <= 1'b0;
      root_busy_r <= 1'b0;
      root_left_r <= '0;
      thr_go_r    <= 1'b0;
    end else begin
      amb_go_r <= wsum_valid_r && wsum_last_r;
      rem_go_r <= amb_go_r;
      a8_go_r  <= rem_go_r;
      box_go_r <= a8_go_r;
      thr_go_r <= root_busy_r && (root_left_r == 1);
      if (box_go_r) begin
        root_busy_r <= 1'b1;
        root_left_r <= $bits(root_left_r)'(ROOT_STEPS);
      end else if (root_busy_r) begin
        root_left_r <= root_left_r - 1'b1;
        if (root_left_r == 1) begin
          root_busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (amb_go_r) begin
      top_sum_r <= top_sum;
    end
    if (rem_go_r) begin
      rem_r <= total_r - top_sum_r;
    end
    if (a8_go_r) begin
      a8_r <= AMB_W'(amb_prod >> AMB_SHIFT);
    end
    if (box_go_r) begin
      box_amb_r <= THR_W'(a8_r) * THR_W'(box_len);
    end
  end

  // Bit-serial integer square root of A8
  always_ff @(posedge i_clk) begin
    if (box_go_r) begin
      root_op_r  <= THR_W'(a8_r) * THR_W'(box_len);
      root_res_r <= '0;
      root_one_r <= THR_W'(1) << (THR_W - 2);
    end else if (root_busy_r) begin
      if (root_op_r >= root_try) begin
        root_op_r  <= root_op_r - root_try;
        root_res_r <= (root_res_r >> 1) + root_one_r;
      end else begin
        root_res_r <= root_res_r >> 1;
      end
      root_one_r <= root_one_r >> 2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (thr_go_r) begin
      thr_r <= box_amb_r + THR_W'(i_cfg.cfar_k) * root_res_r;
    end
  end

  // Join of the two paths
  logic peaks_ready_r;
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
      if (thr_go_r) begin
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
        sort_valid_r[z] <= (picks[z].y != '0) && (THR_W'({picks[z].y, 8'd0}) > THR_W'(thr_r));
        sort_pos_r[z]   <= picks[z].pos;
      end
    end else if (sort_busy_r) begin
      sort_valid_r <= sort_valid_nxt;
      sort_pos_r   <= sort_pos_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zones_r   <= '0;
      ambient_r <= '0;
    end else if (sort_busy_r && (sort_pass_r == SORT_W'(ZONES - 1))) begin
      ambient_r <= a8_r;
      for (int z = 0; z < ZONES; z++) begin
        zones_r.valid[z] <= sort_valid_nxt[z];
        zones_r.base[z]  <= sort_valid_nxt[z]
            ? BASE_W'({sort_pos_nxt[z], 3'd0}) + BASE_W'({box_len, 2'd0}) - BASE_W'(64) : '0;
      end
    end
  end

  assign o_zone_load = load_r;
  assign o_zones     = zones_r;
  assign o_ambient   = ambient_r;

  // Checks
  logic [7:0] budget_r;
  logic       budget_run_r;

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
  assign unused_peak = ^{second, third, win_r[BOX_MAX-1]};

  a_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    budget_run_r |-> (budget_r < 8'(DECISION_BUDGET - TAP_LATENCY)))
  else $error("clm_peak: zone decision over budget");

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
