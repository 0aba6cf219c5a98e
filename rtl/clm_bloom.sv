// Blooming suppression of the row being ranged
//
// Valid lane results pass a two-entry queue into a three-step compare, one
// echo a cycle. The entering echo is written into a table of the row and
// compared with the held echoes of its neighbour channels in both
// directions, and the registered pair results set sticky marks in the table.
// Invalid echoes can neither mark nor be marked, so they skip the compare and
// only count as delivered. A pointer hands the pixels over in channel order
// once every pixel within the radius has all its echoes done, and the last
// pixel of the row clears the table for the next row.
module clm_bloom
  import clm_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_port_rst_n,
    input  cfg_t                  i_cfg,
    input  logic      [LANES-1:0] i_res_valid,
    input  lane_res_t [LANES-1:0] i_res,
    output logic                  o_final_valid,
    output bl_final_t             o_final,
    output logic                  o_idle
);

  // Neighbour positions c - 2, c - 1, c + 1 and c + 2
  localparam int unsigned NBRS = 2 * BL_RADIUS_MAX;
  localparam int unsigned WINDOW = 2 * BL_RADIUS_MAX + 1;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_CNT_W = 2;
  localparam int unsigned DIFF_W = RANGE_W + 2;
  localparam int unsigned SCALED_W = INTENSITY_W + BL_SHIFT_MAX;

  function automatic int nbr_offset(int unsigned k);
    return (k < BL_RADIUS_MAX) ? int'(k) - int'(BL_RADIUS_MAX) : int'(k) - int'(BL_RADIUS_MAX) + 1;
  endfunction

  function automatic int unsigned nbr_reach(int unsigned k);
    return (k < BL_RADIUS_MAX) ? BL_RADIUS_MAX - k : k + 1 - BL_RADIUS_MAX;
  endfunction

  // Pixels c - 2 to c + 2 of the hand-over window
  function automatic int window_offset(int unsigned w);
    return int'(w) - int'(BL_RADIUS_MAX);
  endfunction

  function automatic int unsigned window_reach(int unsigned w);
    return (w < BL_RADIUS_MAX) ? BL_RADIUS_MAX - w : w - BL_RADIUS_MAX;
  endfunction

  // Lane results
  logic     [LANES-1:0] take;
  logic     [LANES-1:0] push;
  logic     [LANES-1:0] skip;
  logic     [LANES-1:0] lane_source;
  bl_slot_t [LANES-1:0] lane_echo;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_source[lane] = i_res[lane].valid &&
          (i_res[lane].saturated || i_res[lane].intensity >= i_cfg.bl_src_min);
      take[lane] = i_res_valid[lane] && (i_cfg.bl_mode != '0);
      push[lane] = take[lane] && i_res[lane].valid;
      skip[lane] = take[lane] && !i_res[lane].valid;
      lane_echo[lane].chan = i_res[lane].chan;
      lane_echo[lane].zone = ZONE_W'(i_res[lane].echo);
      lane_echo[lane].echo.valid = i_res[lane].valid;
      lane_echo[lane].echo.source = lane_source[lane];
      lane_echo[lane].echo.range = i_res[lane].range;
      lane_echo[lane].echo.intensity = i_res[lane].intensity;
    end
  end

  // Row in progress
  logic             row_active_r;
  logic             row_parity_r;
  logic [ROW_W-1:0] row_r;
  logic             row_end;
  logic             row_start;
  logic             start_lane;

  assign row_start  = (take != '0) && (!row_active_r || row_end);
  assign start_lane = !take[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_active_r <= 1'b0;
    end else if (row_start) begin
      row_active_r <= 1'b1;
    end else if (row_end) begin
      row_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_start) begin
      row_parity_r <= i_res[start_lane].parity;
      row_r        <= i_res[start_lane].row;
    end
  end

  // Input queue
  // A lane delivers a valid echo at most every 16 cycles, so two entries
  // hold the echoes of both lanes from one cycle.
  bl_slot_t [QUEUE_DEPTH-1:0] queue_r;
  bl_slot_t [QUEUE_DEPTH-1:0] queue_nxt;
  logic     [QUEUE_CNT_W-1:0] queue_cnt_r;
  logic     [QUEUE_CNT_W-1:0] queue_cnt_nxt;
  logic     [QUEUE_CNT_W-1:0] queue_kept;
  logic                       enter;
  bl_slot_t                   head;

  assign enter      = (queue_cnt_r != '0);
  assign head       = queue_r[0];
  assign queue_kept = queue_cnt_r - QUEUE_CNT_W'(enter);

  always_comb begin
    queue_nxt     = queue_r;
    queue_cnt_nxt = queue_kept;
    if (enter) begin
      queue_nxt[0] = queue_r[1];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (push[lane]) begin
        queue_nxt[queue_cnt_nxt[0]] = lane_echo[lane];
        queue_cnt_nxt               = queue_cnt_nxt + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_cnt_r <= '0;
    end else begin
      queue_cnt_r <= queue_cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  // Held echoes of the row
  // Only the flags are cleared for a new row. Range and intensity are read
  // only behind a set valid or source flag.
  logic [NUM_CH-1:0][ZONES-1:0]                  tab_valid_r;
  logic [NUM_CH-1:0][ZONES-1:0]                  tab_source_r;
  logic [NUM_CH-1:0][ZONES-1:0][    RANGE_W-1:0] tab_range_r;
  logic [NUM_CH-1:0][ZONES-1:0][INTENSITY_W-1:0] tab_intensity_r;
  logic [NUM_CH-1:0][ZONES-1:0]                  tab_write;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int z = 0; z < ZONES; z++) begin
        tab_write[c][z] = enter && (head.chan == CH_W'(c)) && (head.zone == ZONE_W'(z));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tab_valid_r  <= '0;
      tab_source_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int z = 0; z < ZONES; z++) begin
          if (tab_write[c][z]) begin
            tab_valid_r[c][z]  <= head.echo.valid;
            tab_source_r[c][z] <= head.echo.source;
          end else if (row_end) begin
            tab_valid_r[c][z]  <= 1'b0;
            tab_source_r[c][z] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int z = 0; z < ZONES; z++) begin
        if (tab_write[c][z]) begin
          tab_range_r[c][z]     <= head.echo.range;
          tab_intensity_r[c][z] <= head.echo.intensity;
        end
      end
    end
  end

  // C0: neighbour read
  // The table already holds every echo that entered before this one, and
  // this one is written at the end of the cycle, so each pair is compared
  // once, by the later echo.
  logic     [NBRS-1:0]            nbr_in_reach;
  bl_echo_t [NBRS-1:0][ZONES-1:0] nbr_nxt;
  bl_echo_t [NBRS-1:0][ZONES-1:0] nbr_r;
  bl_slot_t                       cmp_r;
  logic                           cmp_valid_r;

  always_comb begin
    for (int k = 0; k < NBRS; k++) begin
      nbr_in_reach[k] = (nbr_reach(k) <= 32'(i_cfg.bl_radius));
      for (int z = 0; z < ZONES; z++) begin
        nbr_nxt[k][z] = '0;
        for (int c = 0; c < NUM_CH; c++) begin
          if (nbr_in_reach[k] && (int'(head.chan) + nbr_offset(k) == c)) begin
            nbr_nxt[k][z].valid     = tab_valid_r[c][z];
            nbr_nxt[k][z].source    = tab_source_r[c][z];
            nbr_nxt[k][z].range     = tab_range_r[c][z];
            nbr_nxt[k][z].intensity = tab_intensity_r[c][z];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
    end else begin
      cmp_valid_r <= enter;
    end
  end

  always_ff @(posedge i_clk) begin
    cmp_r <= head;
    nbr_r <= nbr_nxt;
  end

  // C1: pair compares
  logic signed [  DIFF_W-1:0]                          tolerance;
  logic signed [  DIFF_W-1:0]                          echo_range;
  logic        [SCALED_W-1:0]                          echo_scaled;
  logic        [    NBRS-1:0][ZONES-1:0][  DIFF_W-1:0] nbr_range;
  logic        [    NBRS-1:0][ZONES-1:0][SCALED_W-1:0] nbr_scaled;
  logic        [    NBRS-1:0][ZONES-1:0]               near;
  logic        [    NBRS-1:0][ZONES-1:0]               mark_echo_nxt;
  logic        [    NBRS-1:0][ZONES-1:0]               mark_nbr_nxt;
  logic        [    NBRS-1:0][ZONES-1:0]               mark_echo_r;
  logic        [    NBRS-1:0][ZONES-1:0]               mark_nbr_r;
  logic        [    CH_W-1:0]                          mark_chan_r;
  logic        [  ZONE_W-1:0]                          mark_zone_r;
  logic                                                mark_valid_r;

  assign tolerance   = DIFF_W'({i_cfg.bl_tol, RANGE_FRAC'(0)});
  assign echo_range  = DIFF_W'($signed(cmp_r.echo.range));
  assign echo_scaled = SCALED_W'(cmp_r.echo.intensity) << i_cfg.bl_shift;

  always_comb begin
    for (int k = 0; k < NBRS; k++) begin
      for (int z = 0; z < ZONES; z++) begin
        nbr_range[k][z] = DIFF_W'($signed(nbr_r[k][z].range));
        nbr_scaled[k][z] = SCALED_W'(nbr_r[k][z].intensity) << i_cfg.bl_shift;
        near[k][z] = (echo_range - $signed(nbr_range[k][z]) <= tolerance) &&
            ($signed(nbr_range[k][z]) - echo_range <= tolerance);
        mark_echo_nxt[k][z] = cmp_r.echo.valid && nbr_r[k][z].source && near[k][z] &&
            (echo_scaled < SCALED_W'(nbr_r[k][z].intensity));
        mark_nbr_nxt[k][z] = nbr_r[k][z].valid && cmp_r.echo.source && near[k][z] &&
            (nbr_scaled[k][z] < SCALED_W'(cmp_r.echo.intensity));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= 1'b0;
    end else begin
      mark_valid_r <= cmp_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mark_chan_r <= cmp_r.chan;
    mark_zone_r <= cmp_r.zone;
    mark_echo_r <= mark_echo_nxt;
    mark_nbr_r  <= mark_nbr_nxt;
  end

  // C2: marks and delivered slots
  // Pair results of a neighbour outside the row or the radius are zero, so
  // no write needs its own reach check.
  logic [NUM_CH-1:0][ZONES-1:0] mark_r;
  logic [NUM_CH-1:0][ZONES-1:0] mark_nxt;
  logic [NUM_CH-1:0][ZONES-1:0] done_r;
  logic [NUM_CH-1:0][ZONES-1:0] done_nxt;
  logic                         mark_own;

  assign mark_own = (mark_echo_r != '0);

  always_comb begin
    mark_nxt = row_end ? '0 : mark_r;
    done_nxt = row_end ? '0 : done_r;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int z = 0; z < ZONES; z++) begin
        if (mark_valid_r && (mark_chan_r == CH_W'(c)) && (mark_zone_r == ZONE_W'(z))) begin
          mark_nxt[c][z] = mark_nxt[c][z] || mark_own;
          done_nxt[c][z] = 1'b1;
        end
        for (int k = 0; k < NBRS; k++) begin
          if (mark_valid_r && (int'(mark_chan_r) + nbr_offset(k) == c)) begin
            mark_nxt[c][z] = mark_nxt[c][z] || mark_nbr_r[k][z];
          end
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (skip[lane] && (lane_echo[lane].chan == CH_W'(c)) &&
              (lane_echo[lane].zone == ZONE_W'(z))) begin
            done_nxt[c][z] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r <= '0;
      done_r <= '0;
    end else begin
      mark_r <= mark_nxt;
      done_r <= done_nxt;
    end
  end

  // Final pixels in channel order
  logic      [NUM_CH-1:0] pixel_done;
  logic      [WINDOW-1:0] window_in_reach;
  logic      [WINDOW-1:0] window_done;
  logic      [  CH_W-1:0] next_r;
  logic                   hand;
  logic                   hand_last;
  logic                   final_valid_r;
  bl_final_t              final_r;
  logic      [ ZONES-1:0] next_mark;
  logic                   idle_r;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      pixel_done[c] = (done_r[c] == '1);
    end
    for (int w = 0; w < WINDOW; w++) begin
      window_in_reach[w] = (window_reach(w) <= 32'(i_cfg.bl_radius));
      window_done[w] = 1'b1;
      for (int c = 0; c < NUM_CH; c++) begin
        if (window_in_reach[w] && (int'(next_r) + window_offset(w) == c)) begin
          window_done[w] = pixel_done[c];
        end
      end
    end
    next_mark = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (next_r == CH_W'(c)) begin
        next_mark = mark_r[c];
      end
    end
  end

  assign hand      = row_active_r && (window_done == '1);
  assign hand_last = hand && (next_r == CH_W'(NUM_CH - 1));
  assign row_end   = hand_last;

  // Idle flag from next-state values
  // A lane result with no row in progress starts one, and a row in progress
  // either keeps going or ends with a hand-over, so the flag is high exactly
  // when no row is in progress and no pixel leaves. The sequencer's apply
  // reads it, and this keeps the lane results off that path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r        <= '0;
      final_valid_r <= 1'b0;
      idle_r        <= 1'b1;
    end else begin
      final_valid_r <= hand;
      idle_r        <= !row_active_r && (take == '0);
      if (hand_last) begin
        next_r <= '0;
      end else if (hand) begin
        next_r <= next_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hand) begin
      final_r.parity <= row_parity_r;
      final_r.row    <= row_r;
      final_r.chan   <= next_r;
      final_r.mark   <= next_mark;
      final_r.clear  <= (i_cfg.bl_mode >= BL_MODE_W'(2));
    end
  end

  assign o_final_valid = final_valid_r;
  assign o_final       = final_r;
  assign o_idle        = idle_r;

  // Lane result fields that blooming suppression does not read
  logic unused_ok;

  always_comb begin
    unused_ok = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      unused_ok = unused_ok ^ (^{i_res[lane].flash, i_res[lane].width, i_res[lane].conf});
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_CH-1:0][ZONES-1:0] arrived_r;
  logic [NUM_CH-1:0]            handed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrived_r <= '0;
    end else begin
      if (row_end) begin
        arrived_r <= '0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (take[lane]) begin
          arrived_r[lane_echo[lane].chan][lane_echo[lane].zone] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handed_r <= '0;
    end else if (o_final_valid && o_final.chan == CH_W'(NUM_CH - 1)) begin
      handed_r <= '0;
    end else if (o_final_valid) begin
      handed_r[o_final.chan] <= 1'b1;
    end
  end

  // Window of the next pixel as seen from the arrivals and the echoes still
  // in the queue or the compare
  localparam int unsigned HAND_BOUND = NUM_CH + 5;

  logic window_arrived;
  logic window_quiet;
  logic row_arrived;

  function automatic logic in_window(logic [CH_W-1:0] chan, logic [CH_W-1:0] pixel);
    int distance;
    distance = int'(chan) - int'(pixel);
    return (distance <= int'(i_cfg.bl_radius)) && (-distance <= int'(i_cfg.bl_radius));
  endfunction

  always_comb begin
    window_arrived = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      if (in_window(CH_W'(c), next_r) && arrived_r[c] != '1) begin
        window_arrived = 1'b0;
      end
    end
    window_quiet = 1'b1;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (32'(queue_cnt_r) > entry && in_window(queue_r[entry].chan, next_r)) begin
        window_quiet = 1'b0;
      end
    end
    if (cmp_valid_r && in_window(cmp_r.chan, next_r)) begin
      window_quiet = 1'b0;
    end
    if (mark_valid_r && in_window(mark_chan_r, next_r)) begin
      window_quiet = 1'b0;
    end
    row_arrived = (arrived_r == '1);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_sva
    a_res_slot :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        take[lane] |-> (32'(i_res[lane].chan) < NUM_CH) && (32'(i_res[lane].echo) < ZONES) &&
        (NUM_CH == 1 || i_res[lane].chan[0] == lane[0]))
    else
      $error(
          "clm_bloom: lane %0d result for slot %0d.%0d", lane, i_res[lane].chan, i_res[lane].echo
      );

    a_slot_once :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        take[lane] && row_active_r && !row_end |->
        !arrived_r[lane_echo[lane].chan][lane_echo[lane].zone])
    else
      $error(
          "clm_bloom: slot %0d.%0d delivered twice in one row", i_res[lane].chan, i_res[lane].echo
      );

    a_res_row :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        take[lane] && row_active_r && !row_end |->
        i_res[lane].parity == row_parity_r && i_res[lane].row == row_r)
    else $error("clm_bloom: lane %0d result of another row while the row is in progress", lane);
  end

  a_lanes_one_row :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      take[0] && take[LANES-1] |->
      i_res[0].parity == i_res[LANES-1].parity && i_res[0].row == i_res[LANES-1].row)
  else $error("clm_bloom: both lanes deliver, for different rows");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      32'(queue_kept) + 32'(push[0]) + 32'(push[LANES-1]) <= QUEUE_DEPTH)
  else $error("clm_bloom: input queue overflow");

  a_row_start :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      row_start |-> (handed_r == '0) || hand_last)
  else $error("clm_bloom: a row starts before the last one was handed over");

  a_row_end_quiet :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      row_end |-> queue_cnt_r == '0 && !cmp_valid_r && !mark_valid_r && done_r == '1)
  else $error("clm_bloom: row cleared with echoes still in the compare");

  a_hand_order :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_final_valid |-> !handed_r[o_final.chan] && (handed_r == NUM_CH'((1 << o_final.chan) - 1)))
  else $error("clm_bloom: pixel %0d handed over out of order", o_final.chan);

  a_hand_final :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      hand |-> window_arrived && window_quiet)
  else $error("clm_bloom: pixel %0d handed over before it is final", next_r);

  a_row_handed :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) $rose(
      row_arrived
  ) |-> ##[0:HAND_BOUND] o_final_valid && o_final.chan == CH_W'(NUM_CH - 1))
  else $error("clm_bloom: row not handed over within %0d cycles of its last echo", HAND_BOUND);

  a_idle :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_idle == (!row_active_r && !final_valid_r))
  else $error("clm_bloom: idle flag apart from the row and the hand-over");

  a_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) !o_idle || take != '0 |=> $stable(
      i_cfg.bl_mode
  ) && $stable(
      i_cfg.bl_radius
  ) && $stable(
      i_cfg.bl_shift
  ) && $stable(
      i_cfg.bl_tol
  ) && $stable(
      i_cfg.bl_src_min
  ))
  else $error("clm_bloom: blooming settings changed while a row is in progress");

  a_cfg_legal :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_cfg.bl_mode != '0 |-> i_cfg.bl_mode <= BL_MODE_W'(2) && i_cfg.bl_radius != '0 &&
      32'(i_cfg.bl_radius) <= BL_RADIUS_MAX && i_cfg.bl_shift != '0 &&
      32'(i_cfg.bl_shift) <= BL_SHIFT_MAX)
  else $error("clm_bloom: blooming settings out of range");

  a_off_quiet :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_cfg.bl_mode == '0 |-> o_idle && !o_final_valid)
  else $error("clm_bloom: activity with blooming suppression off");
`endif

endmodule
