// Blooming suppression against the contract of the ranging lanes
//
// Lane results are free apart from the contract below. The harness keeps
// its own copy of the echoes of each row, in two banks so that the last
// pixel of a row can still be checked while the next row arrives.
// HAND_CHECKS checks the order and row of the hand-over, BOUND_CHECKS its
// bound and rate, and MARK_CHECKS the mark of a tracked echo against the rule.
// MARK_LEMMAS adds the lemmas that make the last two inductive, which tie the
// harness's copy of the row to the unit's queue, table, pair results and
// pointer.
module clm_bloom_proof
  import clm_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input cfg_t                   i_cfg,
    input logic      [ LANES-1:0] i_res_valid,
    input lane_res_t [ LANES-1:0] i_res,
    input logic      [  CH_W-1:0] i_track_chan,
    input logic      [ZONE_W-1:0] i_track_zone
);

  // Least cycles between two valid echoes of one lane, 16 in the design. The
  // unit needs only two, for its input queue of two echoes. An invalid echo
  // may follow any result in the next cycle.
  localparam int unsigned GAP = `BL_GAP;

  // A pixel is handed over at most BOUND cycles after the last echo of its
  // window arrives, or after the hand-over of the pixel before it if that is
  // later
  localparam int unsigned BOUND = `BL_BOUND;

  localparam int unsigned NBRS = 2 * BL_RADIUS_MAX;
  localparam int unsigned LANE_SLOTS_MAX = ((NUM_CH + 1) / 2) * ZONES;
  localparam int unsigned CNT_W = $clog2(LANE_SLOTS_MAX + 1);
  localparam int unsigned GAP_W = $clog2(GAP + 1);
  localparam int unsigned AGE_W = $clog2(BOUND + 1);
  localparam int unsigned DIFF_W = RANGE_W + 2;
  localparam int unsigned SCALED_W = INTENSITY_W + BL_SHIFT_MAX;
  localparam int unsigned QUEUE_DEPTH = 2;

  typedef struct packed {
    logic                   valid;
    logic                   saturated;
    logic [RANGE_W-1:0]     range;
    logic [INTENSITY_W-1:0] intensity;
  } echo_t;

  function automatic int unsigned lane_slots(int unsigned lane);
    return ((NUM_CH + 1 - lane) / 2) * ZONES;
  endfunction

  // Neighbour k at c - 2, c - 1, c + 1 and c + 2, as the unit numbers them
  function automatic int nbr_offset(int unsigned k);
    return (k < BL_RADIUS_MAX) ? int'(k) - int'(BL_RADIUS_MAX) : int'(k) - int'(BL_RADIUS_MAX) + 1;
  endfunction

  function automatic logic in_window(int c, int other, logic [BL_RADIUS_W-1:0] radius);
    return (other >= 0) && (other < int'(NUM_CH)) && (other - c <= int'(radius)) &&
        (c - other <= int'(radius));
  endfunction

  // Every echo of the pixel's window in, by one bank's seen bits
  function automatic logic window_in(int c, logic [NUM_CH-1:0][ZONES-1:0] seen,
                                     logic [BL_RADIUS_W-1:0] radius);
    for (int other = 0; other < NUM_CH; other++) begin
      if (in_window(c, other, radius) && seen[other] != '1) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic is_source(echo_t echo, logic [INTENSITY_W-1:0] src_min);
    return echo.valid && (echo.saturated || echo.intensity >= src_min);
  endfunction

  // Unit
  logic                                                    final_valid;
  bl_final_t                                               final_pix;
  logic                                                    idle;
  logic                                                    hand_last;
  logic                                                    cmp_valid;
  bl_slot_t                                                cmp;
  bl_echo_t  [       NBRS-1:0][ZONES-1:0]                  nbr;
  logic                                                    mark_valid;
  logic      [       NBRS-1:0][ZONES-1:0]                  mark_echo;
  logic      [       NBRS-1:0][ZONES-1:0]                  mark_nbr;
  logic                                                    row_active;
  logic                                                    row_parity;
  logic      [      ROW_W-1:0]                             row;
  logic      [            1:0]                             queue_cnt;
  bl_slot_t  [QUEUE_DEPTH-1:0]                             queue;
  logic      [     NUM_CH-1:0][ZONES-1:0]                  tab_valid;
  logic      [     NUM_CH-1:0][ZONES-1:0]                  tab_source;
  logic      [     NUM_CH-1:0][ZONES-1:0][    RANGE_W-1:0] tab_range;
  logic      [     NUM_CH-1:0][ZONES-1:0][INTENSITY_W-1:0] tab_intensity;
  logic      [       CH_W-1:0]                             mark_chan;
  logic      [     ZONE_W-1:0]                             mark_zone;
  logic      [     NUM_CH-1:0][ZONES-1:0]                  mark;
  logic      [     NUM_CH-1:0][ZONES-1:0]                  done;
  logic      [       CH_W-1:0]                             unit_next;

  clm_bloom_probe u_probe (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_res_valid    (i_res_valid),
      .i_res          (i_res),
      .o_final_valid  (final_valid),
      .o_final        (final_pix),
      .o_idle         (idle),
      .o_hand_last    (hand_last),
      .o_cmp_valid    (cmp_valid),
      .o_cmp          (cmp),
      .o_nbr          (nbr),
      .o_mark_valid   (mark_valid),
      .o_mark_echo    (mark_echo),
      .o_mark_nbr     (mark_nbr),
      .o_row_active   (row_active),
      .o_row_parity   (row_parity),
      .o_row          (row),
      .o_queue_cnt    (queue_cnt),
      .o_queue        (queue),
      .o_tab_valid    (tab_valid),
      .o_tab_source   (tab_source),
      .o_tab_range    (tab_range),
      .o_tab_intensity(tab_intensity),
      .o_mark_chan    (mark_chan),
      .o_mark_zone    (mark_zone),
      .o_mark         (mark),
      .o_done         (done),
      .o_next         (unit_next)
  );

  // Reset in the first step
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Lane contract
  // Lane l delivers the slots of channels l, l + 2 and so on, echo 0 up in
  // each, at most one valid echo every GAP cycles. The first result of a row
  // comes only once the last row is delivered and its last pixel is handed
  // over, at the earliest in the cycle of that hand-over.
  logic [LANES-1:0][CNT_W-1:0] lane_cnt_r;
  logic [LANES-1:0][GAP_W-1:0] lane_gap_r;
  logic [LANES-1:0][ CH_W-1:0] lane_chan_r;
  logic [LANES-1:0][      1:0] lane_echo_r;
  logic                        arr_started_r;
  logic                        arr_bank_r;
  logic                        arr_parity_r;
  logic [ROW_W-1:0]            arr_row_r;
  logic                        arr_complete;
  logic                        new_row;
  logic                        start_lane;
  logic                        bank;
  logic                        take_now;

  // Hand-over side
  logic                        hand_open_r;
  logic                        hand_bank_r;
  logic                        hand_parity_r;
  logic [ROW_W-1:0]            hand_row_r;
  logic [ CH_W-1:0]            next_pix_r;
  logic                        queued_r;
  logic                        last_gone;
  logic                        hand_done;

  always_comb begin
    arr_complete = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (32'(lane_cnt_r[lane]) != lane_slots(lane)) begin
        arr_complete = 1'b0;
      end
    end
    arr_complete = arr_complete || !arr_started_r;
  end

  assign new_row    = (i_res_valid != '0) && arr_complete;
  assign start_lane = !i_res_valid[0];
  assign bank       = new_row ? !arr_bank_r : arr_bank_r;
  assign take_now   = (i_cfg.bl_mode != '0);
  assign hand_done  = final_valid && (next_pix_r == CH_W'(NUM_CH - 1));
  assign last_gone  = !(hand_open_r || queued_r) || hand_last || (hand_done && !queued_r);

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_res_valid[lane]) begin
        assume (i_rst_n);
        if (i_res[lane].valid) begin
          assume (32'(lane_gap_r[lane]) >= GAP);
        end
        if (new_row) begin
          assume (last_gone);
          assume (i_res[lane].chan == CH_W'(lane));
          assume (i_res[lane].echo == '0);
          assume (i_res[lane].parity == i_res[start_lane].parity);
          assume (i_res[lane].row == i_res[start_lane].row);
        end else begin
          assume (32'(lane_cnt_r[lane]) < lane_slots(lane));
          assume (i_res[lane].chan == lane_chan_r[lane]);
          assume (i_res[lane].echo == lane_echo_r[lane]);
          assume (i_res[lane].parity == arr_parity_r);
          assume (i_res[lane].row == arr_row_r);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_cnt_r    <= '0;
      arr_started_r <= 1'b0;
      arr_bank_r    <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_gap_r[lane]  <= GAP_W'(GAP);
        lane_chan_r[lane] <= CH_W'(lane);
        lane_echo_r[lane] <= '0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_res_valid[lane] && i_res[lane].valid) begin
          lane_gap_r[lane] <= GAP_W'(1);
        end else if (32'(lane_gap_r[lane]) < GAP) begin
          lane_gap_r[lane] <= lane_gap_r[lane] + 1'b1;
        end
        if (new_row) begin
          lane_cnt_r[lane] <= CNT_W'(i_res_valid[lane]);
        end else if (i_res_valid[lane]) begin
          lane_cnt_r[lane] <= lane_cnt_r[lane] + 1'b1;
        end
        if (new_row && !i_res_valid[lane]) begin
          lane_chan_r[lane] <= CH_W'(lane);
          lane_echo_r[lane] <= '0;
        end else if (i_res_valid[lane]) begin
          if (i_res[lane].echo == 2'(ZONES - 1)) begin
            lane_chan_r[lane] <= i_res[lane].chan + CH_W'(2);
            lane_echo_r[lane] <= '0;
          end else begin
            lane_chan_r[lane] <= i_res[lane].chan;
            lane_echo_r[lane] <= i_res[lane].echo + 1'b1;
          end
        end
      end
      if (new_row) begin
        arr_started_r <= 1'b1;
        arr_bank_r    <= !arr_bank_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_row) begin
      arr_parity_r <= i_res[start_lane].parity;
      arr_row_r    <= i_res[start_lane].row;
    end
  end

  // Settings legal, and constant while a row is delivered or the unit works
  logic cfg_held_r;
  cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    cfg_held_r <= i_rst_n && (!idle || !arr_complete || new_row);
    cfg_r      <= i_cfg;
  end

  always_comb begin
    assume (i_cfg.bl_mode <= BL_MODE_W'(2));
    if (i_cfg.bl_mode != '0) begin
      assume (i_cfg.bl_radius != '0 && 32'(i_cfg.bl_radius) <= BL_RADIUS_MAX);
`ifdef BL_RADIUS
      assume (i_cfg.bl_radius == BL_RADIUS_W'(`BL_RADIUS));
`endif
      assume (i_cfg.bl_shift != '0 && 32'(i_cfg.bl_shift) <= BL_SHIFT_MAX);
    end
    if (!init_r && cfg_held_r) begin
      assume (i_cfg.bl_mode == cfg_r.bl_mode);
      assume (i_cfg.bl_radius == cfg_r.bl_radius);
      assume (i_cfg.bl_shift == cfg_r.bl_shift);
      assume (i_cfg.bl_tol == cfg_r.bl_tol);
      assume (i_cfg.bl_src_min == cfg_r.bl_src_min);
    end
  end

  // Echoes of the last two rows, one bank each
  logic  [1:0][NUM_CH-1:0][ZONES-1:0] seen_r;
  logic  [1:0][NUM_CH-1:0][ZONES-1:0] seen_q;
  echo_t [1:0][NUM_CH-1:0][ZONES-1:0] echo_r;

  // Slots are decoded in loops, which the solvers take far better than
  // shifts by a variable index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
      seen_q <= '0;
    end else begin
      seen_q <= seen_r;
      for (int b = 0; b < 2; b++) begin
        for (int c = 0; c < NUM_CH; c++) begin
          for (int z = 0; z < ZONES; z++) begin
            if (new_row && bank == b[0]) begin
              seen_r[b][c][z] <= 1'b0;
            end
            for (int lane = 0; lane < LANES; lane++) begin
              if (i_res_valid[lane] && bank == b[0] && i_res[lane].chan == CH_W'(c) &&
                  i_res[lane].echo == 2'(z)) begin
                seen_r[b][c][z] <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int z = 0; z < ZONES; z++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (i_res_valid[lane] && bank == b[0] && i_res[lane].chan == CH_W'(c) &&
                i_res[lane].echo == 2'(z)) begin
              echo_r[b][c][z].valid     <= i_res[lane].valid;
              echo_r[b][c][z].saturated <= i_res[lane].saturated;
              echo_r[b][c][z].range     <= i_res[lane].range;
              echo_r[b][c][z].intensity <= i_res[lane].intensity;
            end
          end
        end
      end
    end
  end

  function automatic logic row_seen_now(logic [CH_W-1:0] chan, logic [ZONE_W-1:0] zone);
    logic seen;
    seen = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int z = 0; z < ZONES; z++) begin
        if (chan == CH_W'(c) && zone == ZONE_W'(z)) begin
          seen = arr_bank_r ? seen_r[1][c][z] : seen_r[0][c][z];
        end
      end
    end
    return seen;
  endfunction

  // Rows wait here for the last pixel of the row before them
  logic             queued_bank_r;
  logic             queued_parity_r;
  logic [ROW_W-1:0] queued_row_r;
  logic             hand_switch;

  assign hand_switch = queued_r && (!hand_open_r || hand_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hand_open_r <= 1'b0;
      next_pix_r  <= '0;
      queued_r    <= 1'b0;
    end else begin
      if (final_valid) begin
        next_pix_r <= hand_done ? '0 : next_pix_r + 1'b1;
        if (hand_done) begin
          hand_open_r <= 1'b0;
        end
      end
      if (hand_switch) begin
        hand_open_r <= 1'b1;
        queued_r    <= 1'b0;
      end
      if (new_row && take_now) begin
        queued_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_row) begin
      queued_bank_r   <= bank;
      queued_parity_r <= i_res[start_lane].parity;
      queued_row_r    <= i_res[start_lane].row;
    end
    if (hand_switch) begin
      hand_bank_r   <= queued_bank_r;
      hand_parity_r <= queued_parity_r;
      hand_row_r    <= queued_row_r;
    end
  end

  // Pixels whose window has been in for a cycle, for how long, and for how
  // long with their turn come
  logic [NUM_CH-1:0]            window_seen;
  logic [NUM_CH-1:0][AGE_W-1:0] age_r;
  logic [NUM_CH-1:0][AGE_W-1:0] turn_age_r;
  logic [NUM_CH-1:0]            pending;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      window_seen[c] = window_in(c, hand_bank_r ? seen_q[1] : seen_q[0], i_cfg.bl_radius);
      pending[c] = hand_open_r &&
          ((32'(c) > 32'(next_pix_r)) || (32'(c) == 32'(next_pix_r) && !final_valid));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || hand_switch) begin
      age_r      <= '0;
      turn_age_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (window_seen[c] && 32'(age_r[c]) < BOUND) begin
          age_r[c] <= age_r[c] + 1'b1;
        end
        if (window_seen[c] && hand_open_r && next_pix_r == CH_W'(c) &&
            32'(turn_age_r[c]) < BOUND) begin
          turn_age_r[c] <= turn_age_r[c] + 1'b1;
        end
      end
    end
  end

  // Tracked echo, free but constant
  logic [  CH_W-1:0] track_chan_r;
  logic [ZONE_W-1:0] track_zone_r;

  always_ff @(posedge i_clk) begin
    track_chan_r <= i_track_chan;
    track_zone_r <= i_track_zone;
  end

  always_comb begin
    assume (32'(i_track_chan) < NUM_CH && 32'(i_track_zone) < ZONES);
    if (!init_r) begin
      assume (i_track_chan == track_chan_r && i_track_zone == track_zone_r);
    end
  end


  // Checks
  logic checking;

  assign checking = !init_r && i_rst_n;

`ifdef HAND_CHECKS
  always_comb begin
    if (checking) begin
      if (i_cfg.bl_mode == '0) begin
        assert (!final_valid);
        assert (idle);
      end
      if (final_valid) begin
        assert (hand_open_r);
        assert (final_pix.chan == next_pix_r);
        assert (final_pix.parity == hand_parity_r);
        assert (final_pix.row == hand_row_r);
        assert (final_pix.clear == (i_cfg.bl_mode == BL_MODE_W'(2)));
        for (int c = 0; c < NUM_CH; c++) begin
          if (next_pix_r == CH_W'(c)) begin
            assert (window_seen[c]);
          end
        end
      end
    end
  end
`endif

`ifdef BOUND_CHECKS
  // Pixels leave one a cycle. With one zone both lanes can free a pixel in
  // the same cycle, so a pixel may wait behind the pixels before it, and its
  // bound counts from its turn. The bound from the window alone is asserted
  // only with two zones or more. WINDOW_BOUND asserts it with one zone as
  // well, for a bounded check that shows it fail. With two zones or more the
  // bound from the turn follows from it, because a pixel's turn never comes
  // before its window is in, so it is asserted there only with TURN_BOUND.
`ifdef WINDOW_BOUND
  localparam bit WINDOW_ALONE = 1'b1;
`else
  localparam bit WINDOW_ALONE = (ZONES > 1);
`endif
`ifdef TURN_BOUND
  localparam bit FROM_TURN = 1'b1;
`else
  localparam bit FROM_TURN = (ZONES == 1);
`endif

  always_comb begin
    if (checking) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (FROM_TURN && pending[c] && window_seen[c] && next_pix_r == CH_W'(c)) begin
          assert (32'(turn_age_r[c]) + 2 < BOUND);
        end
        if (WINDOW_ALONE && pending[c] && window_seen[c]) begin
          assert (32'(age_r[c]) + 2 < BOUND);
        end
      end
    end
  end

  // Hand-over rate
  // A pixel is handed over in the cycle after the one in which its turn has
  // come and its window is final, that is, every echo of the window is in
  // and none is still in the queue or the compare. The turn of a pixel comes
  // with the hand-over of the pixel before it, and that of pixel 0 once the
  // last row is gone. The bound alone would let pixels final together leave
  // every other cycle.
  logic              rate_open;
  logic              rate_bank;
  logic [  CH_W-1:0] rate_pix;
  logic [NUM_CH-1:0] window_final;
  logic              rate_due;
  logic              rate_due_r;
  logic [  CH_W-1:0] rate_pix_r;

  assign rate_open = hand_open_r && !hand_done;
  assign rate_bank = rate_open ? hand_bank_r : queued_bank_r;
  assign rate_pix  = !rate_open ? '0 : final_valid ? next_pix_r + 1'b1 : next_pix_r;

  always_comb begin
    rate_due = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      window_final[c] = window_in(c, rate_bank ? seen_r[1] : seen_r[0], i_cfg.bl_radius);
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (32'(queue_cnt) > entry && in_window(c, int'(queue[entry].chan), i_cfg.bl_radius)) begin
          window_final[c] = 1'b0;
        end
      end
      if (cmp_valid && in_window(c, int'(cmp.chan), i_cfg.bl_radius)) begin
        window_final[c] = 1'b0;
      end
      if (mark_valid && in_window(c, int'(mark_chan), i_cfg.bl_radius)) begin
        window_final[c] = 1'b0;
      end
      if ((rate_open || queued_r) && rate_pix == CH_W'(c) && window_final[c]) begin
        rate_due = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rate_due_r <= checking && rate_due;
    rate_pix_r <= rate_pix;
  end

  always_comb begin
    if (checking && rate_due_r) begin
      assert (final_valid && final_pix.chan == rate_pix_r);
    end
  end
`endif

`ifdef MARK_CHECKS
  // Each pair of echoes is compared once, by the later echo, in the unit's
  // C1 step. There the unit's two echoes must be those of the row, and its
  // pair results one cycle later must follow the rule on them. The harness
  // keeps every pair result, so at the hand-over the tracked echo's mark is
  // checked against the rule over every echo of its window.
  logic  [       1:0][NUM_CH-1:0][ZONES-1:0][NUM_CH-1:0][ZONES-1:0] pair_seen_r;
  logic  [       1:0][NUM_CH-1:0][ZONES-1:0][NUM_CH-1:0][ZONES-1:0] pair_mark_r;
  logic  [  NBRS-1:0][ ZONES-1:0]                                   rule_echo_r;
  logic  [  NBRS-1:0][ ZONES-1:0]                                   rule_nbr_r;
  echo_t [NUM_CH-1:0][ ZONES-1:0]                                   row_echo;
  logic                                                             track_paired;
  logic                                                             track_marked;

  assign row_echo = arr_bank_r ? echo_r[1] : echo_r[0];

  // The rule on two held echoes, whose source flag the unit computed
  function automatic logic held_marks(bl_echo_t victim, bl_echo_t source, cfg_t cfg);
    logic signed [  DIFF_W-1:0] reach;
    logic        [SCALED_W-1:0] scaled;
    reach  = DIFF_W'(cfg.bl_tol) <<< RANGE_FRAC;
    scaled = SCALED_W'(victim.intensity) << cfg.bl_shift;
    return victim.valid && source.source && (DIFF_W'($signed(
        victim.range
    )) - DIFF_W'($signed(
        source.range
    )) <= reach) && (DIFF_W'($signed(
        source.range
    )) - DIFF_W'($signed(
        victim.range
    )) <= reach) && (scaled < SCALED_W'(source.intensity));
  endfunction

  function automatic logic same_echo(bl_echo_t held, echo_t echo, cfg_t cfg);
    return held.valid == echo.valid && held.source == is_source(echo, cfg.bl_src_min) &&
        held.range == echo.range && held.intensity == echo.intensity;
  endfunction

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NBRS; k++) begin
      for (int z = 0; z < ZONES; z++) begin
        rule_echo_r[k][z] <= held_marks(cmp.echo, nbr[k][z], i_cfg);
        rule_nbr_r[k][z]  <= held_marks(nbr[k][z], cmp.echo, i_cfg);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_seen_r <= '0;
      pair_mark_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (new_row && bank == b[0]) begin
          pair_seen_r[b] <= '0;
          pair_mark_r[b] <= '0;
        end
        for (int c = 0; c < NUM_CH; c++) begin
          for (int z = 0; z < ZONES; z++) begin
            for (int k = 0; k < NBRS; k++) begin
              for (int oz = 0; oz < ZONES; oz++) begin
                int other;
                other = c + nbr_offset(k);
                if (cmp_valid && arr_bank_r == b[0] && cmp.chan == CH_W'(c) &&
                    cmp.zone == ZONE_W'(z) && nbr[k][oz].valid && other >= 0 &&
                    other < int'(NUM_CH)) begin
                  pair_seen_r[b][c][z][other][oz] <= 1'b1;
                  pair_seen_r[b][other][oz][c][z] <= 1'b1;
                  pair_mark_r[b][c][z][other][oz] <= held_marks(cmp.echo, nbr[k][oz], i_cfg);
                  pair_mark_r[b][other][oz][c][z] <= held_marks(nbr[k][oz], cmp.echo, i_cfg);
                end
              end
            end
          end
        end
      end
    end
  end

  always_comb begin
    track_paired = 1'b1;
    track_marked = 1'b0;
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int z = 0; z < ZONES; z++) begin
          for (int other = 0; other < NUM_CH; other++) begin
            for (int oz = 0; oz < ZONES; oz++) begin
              if (hand_bank_r == b[0] && i_track_chan == CH_W'(c) && i_track_zone == ZONE_W'(z) &&
                  other != c && in_window(
                      c, other, i_cfg.bl_radius
                  )) begin
                if (echo_r[b][c][z].valid && echo_r[b][other][oz].valid &&
                    !pair_seen_r[b][c][z][other][oz]) begin
                  track_paired = 1'b0;
                end
                if (pair_mark_r[b][c][z][other][oz]) begin
                  track_marked = 1'b1;
                end
              end
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (checking) begin
      if (cmp_valid) begin
        assert (32'(cmp.chan) < NUM_CH && 32'(cmp.zone) < ZONES);
        assert (row_seen_now(cmp.chan, cmp.zone));
        for (int c = 0; c < NUM_CH; c++) begin
          for (int z = 0; z < ZONES; z++) begin
            if (cmp.chan == CH_W'(c) && cmp.zone == ZONE_W'(z)) begin
              assert (same_echo(cmp.echo, row_echo[c][z], i_cfg));
            end
          end
        end
        for (int c = 0; c < NUM_CH; c++) begin
          for (int k = 0; k < NBRS; k++) begin
            for (int z = 0; z < ZONES; z++) begin
              int other;
              other = c + nbr_offset(k);
              if (cmp.chan == CH_W'(c)) begin
                if (!in_window(c, other, i_cfg.bl_radius)) begin
                  assert (!nbr[k][z].valid && !nbr[k][z].source);
                end else if (nbr[k][z].valid) begin
                  assert (row_seen_now(CH_W'(other), ZONE_W'(z)));
                  assert (same_echo(nbr[k][z], row_echo[other][z], i_cfg));
                end else begin
                  assert (!nbr[k][z].source);
                end
              end
            end
          end
        end
      end
      if (mark_valid) begin
        assert (mark_echo == rule_echo_r);
        assert (mark_nbr == rule_nbr_r);
      end
      if (final_valid && final_pix.chan == i_track_chan) begin
        assert (track_paired);
        assert (final_pix.mark[i_track_zone] == track_marked);
      end
    end
  end
`endif


`ifdef MARK_LEMMAS
  // Lemmas
  // Each lemma is asserted and proved with the checks. Slots are the harness's
  // copy of the row in the arrival bank, which is the unit's row while the
  // unit has one, because a row starts only once the last one is handed over.
  logic [NUM_CH-1:0][ZONES-1:0] row_seen;
  logic [NUM_CH-1:0][ZONES-1:0] in_queue;
  logic [NUM_CH-1:0][ZONES-1:0] in_cmp;
  logic [NUM_CH-1:0][ZONES-1:0] in_mark;
  logic [NUM_CH-1:0][ZONES-1:0] mark_pending;
  logic [NUM_CH-1:0][ZONES-1:0] pair_marked;
  bl_echo_t [NUM_CH-1:0][ZONES-1:0] tab_echo;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int z = 0; z < ZONES; z++) begin
        row_seen[c][z] = arr_bank_r ? seen_r[1][c][z] : seen_r[0][c][z];
        tab_echo[c][z].valid = tab_valid[c][z];
        tab_echo[c][z].source = tab_source[c][z];
        tab_echo[c][z].range = tab_range[c][z];
        tab_echo[c][z].intensity = tab_intensity[c][z];
        in_queue[c][z] = 1'b0;
        for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
          if (32'(queue_cnt) > entry && queue[entry].chan == CH_W'(c) &&
              queue[entry].zone == ZONE_W'(z)) begin
            in_queue[c][z] = 1'b1;
          end
        end
        in_cmp[c][z] = cmp_valid && cmp.chan == CH_W'(c) && cmp.zone == ZONE_W'(z);
        in_mark[c][z] = mark_valid && mark_chan == CH_W'(c) && mark_zone == ZONE_W'(z);
        mark_pending[c][z] = in_mark[c][z] && (mark_echo != '0);
        for (int k = 0; k < NBRS; k++) begin
          if (mark_valid && int'(mark_chan) + nbr_offset(k) == c && mark_nbr[k][z]) begin
            mark_pending[c][z] = 1'b1;
          end
        end
        pair_marked[c][z] = 1'b0;
        for (int other = 0; other < NUM_CH; other++) begin
          for (int oz = 0; oz < ZONES; oz++) begin
            if (arr_bank_r ? pair_mark_r[1][c][z][other][oz] : pair_mark_r[0][c][z][other][oz])
            begin
              pair_marked[c][z] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (checking) begin
      // Lanes
      for (int lane = 0; lane < LANES; lane++) begin
        assert (32'(lane_cnt_r[lane]) <= lane_slots(lane));
        assert (arr_started_r || lane_cnt_r[lane] == '0);
        assert (lane_chan_r[lane] == CH_W'(lane + 2 * (32'(lane_cnt_r[lane]) / ZONES)));
        assert (32'(lane_echo_r[lane]) == 32'(lane_cnt_r[lane]) % ZONES);
        assert (lane_gap_r[lane] != '0 && 32'(lane_gap_r[lane]) <= GAP);
      end
      for (int c = 0; c < NUM_CH; c++) begin
        for (int z = 0; z < ZONES; z++) begin
          assert (row_seen[c][z] == (arr_started_r && (c / 2) * ZONES + z < 32'(lane_cnt_r[c%2])));
        end
      end

      // Row of the unit
      if (arr_started_r && !arr_complete && i_cfg.bl_mode != '0) begin
        assert (row_active);
      end
      if (row_active) begin
        assert (arr_started_r);
        assert (cfg_held_r);
        assert (i_cfg.bl_mode != '0);
        assert (row_parity == arr_parity_r && row == arr_row_r);
      end else begin
        assert (queue_cnt == '0);
        assert (!cmp_valid && !mark_valid);
        assert (tab_valid == '0 && tab_source == '0);
        assert (mark == '0 && done == '0);
        assert (unit_next == '0);
      end

      // Hand-over pointer
      if (queued_r) begin
        assert (row_active && unit_next == '0);
        assert (queued_bank_r == arr_bank_r);
        assert (queued_parity_r == arr_parity_r && queued_row_r == arr_row_r);
        assert (hand_open_r == final_valid);
        if (final_valid) begin
          assert (next_pix_r == CH_W'(NUM_CH - 1));
        end
      end else if (row_active) begin
        assert (hand_open_r && hand_bank_r == arr_bank_r);
        assert (hand_parity_r == arr_parity_r && hand_row_r == arr_row_r);
        assert (unit_next == (final_valid ? next_pix_r + 1'b1 : next_pix_r));
        assert (!final_valid || next_pix_r != CH_W'(NUM_CH - 1));
      end else if (final_valid) begin
        assert (hand_open_r && next_pix_r == CH_W'(NUM_CH - 1));
      end else begin
        assert (!hand_open_r && next_pix_r == '0);
      end
      if (row_active) begin
        for (int c = 0; c < NUM_CH; c++) begin
          if (unit_next != '0 && c <= int'(unit_next) - 1 + int'(i_cfg.bl_radius)) begin
            assert (done[c] == '1);
          end
        end
      end

      // Queue, table and compare
      assert (32'(queue_cnt) <= QUEUE_DEPTH);
      if (32'(queue_cnt) == QUEUE_DEPTH) begin
        assert (32'(lane_gap_r[0]) < GAP || 32'(lane_gap_r[LANES-1]) < GAP);
        assert (queue[0].chan != queue[1].chan || queue[0].zone != queue[1].zone);
      end
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (32'(queue_cnt) > entry) begin
          assert (32'(queue[entry].chan) < NUM_CH && 32'(queue[entry].zone) < ZONES);
          assert (queue[entry].echo.valid);
        end
      end
      for (int c = 0; c < NUM_CH; c++) begin
        for (int z = 0; z < ZONES; z++) begin
          if (tab_source[c][z]) begin
            assert (tab_valid[c][z]);
          end
          if (in_queue[c][z]) begin
            assert (row_seen[c][z] && !tab_valid[c][z] && !done[c][z]);
            for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
              if (32'(queue_cnt) > entry && queue[entry].chan == CH_W'(c) &&
                  queue[entry].zone == ZONE_W'(z)) begin
                assert (same_echo(queue[entry].echo, row_echo[c][z], i_cfg));
              end
            end
          end
          if (tab_valid[c][z]) begin
            assert (row_seen[c][z]);
            assert (same_echo(tab_echo[c][z], row_echo[c][z], i_cfg));
          end
          if (done[c][z]) begin
            assert (row_seen[c][z]);
            assert (tab_valid[c][z] == row_echo[c][z].valid);
          end
          if (row_active && row_seen[c][z]) begin
            assert (row_echo[c][z].valid ? (tab_valid[c][z] || in_queue[c][z]) : done[c][z]);
          end
          if (in_cmp[c][z] || in_mark[c][z]) begin
            assert (tab_valid[c][z] && !done[c][z]);
          end
          if (tab_valid[c][z] && !done[c][z]) begin
            assert (in_cmp[c][z] != in_mark[c][z]);
          end
        end
      end

      // Pairs compared and their results
      if (row_active) begin
        for (int c = 0; c < NUM_CH; c++) begin
          for (int z = 0; z < ZONES; z++) begin
            for (int other = 0; other < NUM_CH; other++) begin
              for (int oz = 0; oz < ZONES; oz++) begin
                if (arr_bank_r ? pair_seen_r[1][c][z][other][oz] : pair_seen_r[0][c][z][other][oz])
                begin
                  assert (other != c && in_window(c, other, i_cfg.bl_radius));
                  assert (tab_valid[c][z] && tab_valid[other][oz]);
                  assert (!in_cmp[c][z] && !in_cmp[other][oz]);
                end else begin
                  assert (other == c || !in_window(
                      c, other, i_cfg.bl_radius
                  ) || !tab_valid[c][z] || !tab_valid[other][oz] || in_cmp[c][z] ||
                      in_cmp[other][oz]);
                  assert (arr_bank_r ? !pair_mark_r[1][c][z][other][oz] :
                              !pair_mark_r[0][c][z][other][oz]);
                end
              end
            end
            assert ((mark[c][z] || mark_pending[c][z]) == pair_marked[c][z]);
          end
        end
      end
      if (mark_valid) begin
        for (int k = 0; k < NBRS; k++) begin
          for (int oz = 0; oz < ZONES; oz++) begin
            int other;
            other = int'(mark_chan) + nbr_offset(k);
            if (other >= 0 && other < int'(NUM_CH)) begin
              for (int c = 0; c < NUM_CH; c++) begin
                for (int z = 0; z < ZONES; z++) begin
                  if (mark_chan == CH_W'(c) && mark_zone == ZONE_W'(z)) begin
                    assert (mark_echo[k][oz] == (arr_bank_r ? pair_mark_r[1][c][z][other][oz] :
                        pair_mark_r[0][c][z][other][oz]));
                    assert (mark_nbr[k][oz] == (arr_bank_r ? pair_mark_r[1][other][oz][c][z] :
                        pair_mark_r[0][other][oz][c][z]));
                  end
                end
              end
            end else begin
              assert (!mark_echo[k][oz] && !mark_nbr[k][oz]);
            end
          end
        end
      end
    end
  end
`endif

`ifdef REACH_COVERS
  // Rows taken since reset, for the covers that show how far the bounded
  // marks checks reach
  logic [1:0] rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_r <= '0;
    end else if (new_row && take_now && rows_r != 2'd3) begin
      rows_r <= rows_r + 1'b1;
    end
  end

  always_comb begin
    if (checking) begin
      cover (final_valid && rows_r == 2'd1 && final_pix.chan == CH_W'(NUM_CH - 1));
      cover (final_valid && final_pix.chan == i_track_chan && final_pix.mark[i_track_zone]);
      cover (cmp_valid && rows_r == 2'd2);
      cover (final_valid && rows_r == 2'd2 && final_pix.chan == i_track_chan &&
             final_pix.mark[i_track_zone]);
    end
  end
`endif

endmodule
