// Lane contract, hand-over order, bound and rate, the marks of blooming
// suppression and the invariants of its queue, table and compare
module clm_bloom_sva
  import clm_pkg::*;
#(
    // Cycles from the last echo of a pixel's window, or from the hand-over
    // of the pixel before it if that is later, to its hand-over
    parameter int unsigned BOUND = 9,
    localparam int unsigned QUEUE_DEPTH = 2
) (
    input logic                                   i_clk,
    input logic                                   i_port_rst_n,
    input cfg_t                                   i_cfg,
    input logic      [      LANES-1:0]            i_res_valid,
    input lane_res_t [      LANES-1:0]            i_res,
    input logic                                   i_final_valid,
    input bl_final_t                              i_final,
    input logic                                   i_idle,
    input logic                                   i_hand_last,
    input logic                                   i_row_active,
    input logic      [            1:0]            i_queue_cnt,
    input bl_slot_t  [QUEUE_DEPTH-1:0]            i_queue,
    input logic      [     NUM_CH-1:0][ZONES-1:0] i_tab_valid,
    input logic      [     NUM_CH-1:0][ZONES-1:0] i_tab_source,
    input logic                                   i_cmp_valid,
    input bl_slot_t                               i_cmp,
    input logic                                   i_mark_valid,
    input logic      [       CH_W-1:0]            i_mark_chan,
    input logic      [     ZONE_W-1:0]            i_mark_zone,
    input logic      [     NUM_CH-1:0][ZONES-1:0] i_mark,
    input logic      [     NUM_CH-1:0][ZONES-1:0] i_done,
    input logic      [       CH_W-1:0]            i_next
);

  localparam int unsigned LANE_GAP = 16;
  localparam int unsigned DIFF_W = RANGE_W + 2;
  localparam int unsigned SCALED_W = INTENSITY_W + BL_SHIFT_MAX;

  typedef struct packed {
    logic                   valid;
    logic                   saturated;
    logic [RANGE_W-1:0]     range;
    logic [INTENSITY_W-1:0] intensity;
  } echo_t;

  function automatic int unsigned lane_slots(int unsigned lane);
    return ((NUM_CH + 1 - lane) / 2) * ZONES;
  endfunction

  function automatic logic in_window(int c, int other, logic [BL_RADIUS_W-1:0] radius);
    return (other >= 0) && (other < int'(NUM_CH)) && (other - c <= int'(radius)) &&
        (c - other <= int'(radius));
  endfunction

  // Echo v marked by source s
  function automatic logic marks(echo_t victim, echo_t source, cfg_t cfg);
    logic signed [  DIFF_W-1:0] diff;
    logic signed [  DIFF_W-1:0] reach;
    logic        [SCALED_W-1:0] scaled;
    diff   = DIFF_W'($signed(victim.range)) - DIFF_W'($signed(source.range));
    reach  = DIFF_W'(cfg.bl_tol) <<< RANGE_FRAC;
    scaled = SCALED_W'(victim.intensity) << cfg.bl_shift;
    return victim.valid && source.valid &&
        (source.saturated || source.intensity >= cfg.bl_src_min) && (diff <= reach) &&
        (DIFF_W'($signed(
        source.range
    )) - DIFF_W'($signed(
        victim.range
    )) <= reach) && (scaled < SCALED_W'(source.intensity));
  endfunction

  // Rows as the lanes deliver them
  logic [LANES-1:0][31:0] lane_cnt_r;
  logic [LANES-1:0][31:0] lane_gap_r;
  logic                   arr_started_r;
  logic                   arr_complete;
  logic                   new_row;
  logic                   bank_r;
  logic                   bank;

  always_comb begin
    arr_complete = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_cnt_r[lane] != lane_slots(lane)) begin
        arr_complete = 1'b0;
      end
    end
    arr_complete = arr_complete || !arr_started_r;
  end

  assign new_row = (i_res_valid != '0) && arr_complete;
  assign bank    = new_row ? !bank_r : bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      lane_cnt_r    <= '0;
      lane_gap_r    <= '1;
      arr_started_r <= 1'b0;
      bank_r        <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_gap_r[lane] <= (i_res_valid[lane] && i_res[lane].valid) ? 32'd1 :
            (lane_gap_r[lane] < LANE_GAP) ? lane_gap_r[lane] + 1 : lane_gap_r[lane];
        if (new_row) begin
          lane_cnt_r[lane] <= 32'(i_res_valid[lane]);
        end else if (i_res_valid[lane]) begin
          lane_cnt_r[lane] <= lane_cnt_r[lane] + 1;
        end
      end
      if (new_row) begin
        arr_started_r <= 1'b1;
        bank_r        <= !bank_r;
      end
    end
  end

  // Echoes of the last two rows
  logic  [1:0][NUM_CH-1:0][ZONES-1:0] seen_r;
  logic  [1:0][NUM_CH-1:0][ZONES-1:0] seen_q;
  echo_t [1:0][NUM_CH-1:0][ZONES-1:0] echo_r;

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      seen_r <= '0;
      seen_q <= '0;
    end else begin
      seen_q <= seen_r;
      if (new_row) begin
        seen_r[bank] <= '0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_res_valid[lane] && 32'(i_res[lane].chan) < NUM_CH && 32'(i_res[lane].echo) < ZONES)
        begin
          seen_r[bank][i_res[lane].chan][i_res[lane].echo] <= 1'b1;
          echo_r[bank][i_res[lane].chan][i_res[lane].echo] <= '{
              valid: i_res[lane].valid,
              saturated: i_res[lane].saturated,
              range: i_res[lane].range,
              intensity: i_res[lane].intensity
          };
        end
      end
    end
  end

  // Hand-over side, which takes a row once the last one is handed over
  logic            hand_open_r;
  logic            hand_bank_r;
  logic            queued_r;
  logic            queued_bank_r;
  logic [CH_W-1:0] next_pix_r;
  logic            hand_done;
  logic            hand_switch;

  assign hand_done   = i_final_valid && (next_pix_r == CH_W'(NUM_CH - 1));
  assign hand_switch = queued_r && (!hand_open_r || hand_done);

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      hand_open_r <= 1'b0;
      queued_r    <= 1'b0;
      next_pix_r  <= '0;
    end else begin
      if (i_final_valid) begin
        next_pix_r <= hand_done ? '0 : next_pix_r + 1'b1;
        if (hand_done) begin
          hand_open_r <= 1'b0;
        end
      end
      if (hand_switch) begin
        hand_open_r <= 1'b1;
        hand_bank_r <= queued_bank_r;
        queued_r    <= 1'b0;
      end
      if (new_row && i_cfg.bl_mode != '0) begin
        queued_r      <= 1'b1;
        queued_bank_r <= bank;
      end
    end
  end

  // Windows in for a cycle, how long, and the rule of the next pixel
  logic [NUM_CH-1:0]       window_seen;
  logic [NUM_CH-1:0][31:0] age_r;
  logic [NUM_CH-1:0][31:0] turn_age_r;
  logic [NUM_CH-1:0]       pending;
  logic [ ZONES-1:0]       mark_rule;

  always_comb begin
    mark_rule = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      window_seen[c] = 1'b1;
      for (int other = 0; other < NUM_CH; other++) begin
        if (in_window(c, other, i_cfg.bl_radius)) begin
          if (seen_q[hand_bank_r][other] != '1) begin
            window_seen[c] = 1'b0;
          end
          if (next_pix_r == CH_W'(c) && other != c) begin
            for (int z = 0; z < ZONES; z++) begin
              for (int oz = 0; oz < ZONES; oz++) begin
                if (marks(echo_r[hand_bank_r][c][z], echo_r[hand_bank_r][other][oz], i_cfg)) begin
                  mark_rule[z] = 1'b1;
                end
              end
            end
          end
        end
      end
      pending[c] = hand_open_r && ((c > int'(next_pix_r)) || (c == int'(next_pix_r) && !i_final_valid));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n || hand_switch) begin
      age_r      <= '0;
      turn_age_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (window_seen[c] && age_r[c] < BOUND) begin
          age_r[c] <= age_r[c] + 1;
        end
        if (window_seen[c] && hand_open_r && next_pix_r == CH_W'(c) && turn_age_r[c] < BOUND) begin
          turn_age_r[c] <= turn_age_r[c] + 1;
        end
      end
    end
  end

  // Lane contract
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_lane_gap :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        i_res_valid[lane] && i_res[lane].valid |-> lane_gap_r[lane] >= LANE_GAP)
    else $error("clm_bloom: lane %0d valid echoes closer than %0d cycles", lane, LANE_GAP);

    a_lane_order :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        i_res_valid[lane] && !new_row |->
        32'(i_res[lane].chan) == lane + 2 * (lane_cnt_r[lane] / ZONES) &&
        32'(i_res[lane].echo) == lane_cnt_r[lane] % ZONES)
    else
      $error(
          "clm_bloom: lane %0d result for slot %0d.%0d out of order",
          lane,
          i_res[lane].chan,
          i_res[lane].echo
      );

    a_lane_first :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        i_res_valid[lane] && new_row |-> 32'(i_res[lane].chan) == lane && i_res[lane].echo == '0)
    else
      $error(
          "clm_bloom: lane %0d starts a row with slot %0d.%0d",
          lane,
          i_res[lane].chan,
          i_res[lane].echo
      );
  end

  a_row_after_hand :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      new_row |-> !(hand_open_r || queued_r) || i_hand_last || (hand_done && !queued_r))
  else $error("clm_bloom: a row starts before the last pixel of the row before it is handed over");

  a_cfg_row :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      arr_started_r && !arr_complete |-> $stable(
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
  else $error("clm_bloom: blooming settings changed while a row is delivered");

  // Hand-over and marks
  a_final_order :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_final_valid |-> hand_open_r && i_final.chan == next_pix_r)
  else $error("clm_bloom: pixel %0d handed over, %0d expected", i_final.chan, next_pix_r);

  a_final_window :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_final_valid |-> window_seen[next_pix_r])
  else $error("clm_bloom: pixel %0d handed over before its window arrived", i_final.chan);

  a_final_clear :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_final_valid |-> i_final.clear == (i_cfg.bl_mode == BL_MODE_W'(2)))
  else $error("clm_bloom: clear bit of pixel %0d apart from BL_MODE", i_final.chan);

  a_final_mark :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_final_valid |-> i_final.mark == mark_rule)
  else
    $error(
        "clm_bloom: marks %b of pixel %0d, the rule gives %b", i_final.mark, i_final.chan, mark_rule
    );

  // Queue, table and compare
  // A slot is in at most one place: the queue, the compare, or done. The
  // marks proof proves these with the harness's lemmas, which read the same
  // state.
  logic [NUM_CH-1:0][ZONES-1:0] in_queue;
  logic [NUM_CH-1:0][ZONES-1:0] in_compare;
  logic                         queue_ok;
  logic                         compare_ok;
  logic                         handed_ok;

  always_comb begin
    queue_ok   = 1'b1;
    compare_ok = 1'b1;
    handed_ok  = 1'b1;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (32'(i_queue_cnt) > entry &&
          (!i_queue[entry].echo.valid || 32'(i_queue[entry].chan) >= NUM_CH ||
           32'(i_queue[entry].zone) >= ZONES)) begin
        queue_ok = 1'b0;
      end
    end
    if (32'(i_queue_cnt) == QUEUE_DEPTH && i_queue[0].chan == i_queue[1].chan &&
        i_queue[0].zone == i_queue[1].zone) begin
      queue_ok = 1'b0;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      for (int z = 0; z < ZONES; z++) begin
        in_queue[c][z] = 1'b0;
        for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
          if (32'(i_queue_cnt) > entry && i_queue[entry].chan == CH_W'(c) &&
              i_queue[entry].zone == ZONE_W'(z)) begin
            in_queue[c][z] = 1'b1;
          end
        end
        in_compare[c][z] = (i_cmp_valid && i_cmp.chan == CH_W'(c) && i_cmp.zone == ZONE_W'(z)) ||
            (i_mark_valid && i_mark_chan == CH_W'(c) && i_mark_zone == ZONE_W'(z));
        if (in_queue[c][z] && (i_tab_valid[c][z] || i_done[c][z])) begin
          queue_ok = 1'b0;
        end
        if (i_tab_source[c][z] && !i_tab_valid[c][z]) begin
          compare_ok = 1'b0;
        end
        if (in_compare[c][z] != (i_tab_valid[c][z] && !i_done[c][z])) begin
          compare_ok = 1'b0;
        end
        if (i_next != '0 && c <= int'(i_next) - 1 + int'(i_cfg.bl_radius) && !i_done[c][z]) begin
          handed_ok = 1'b0;
        end
      end
    end
    if (i_cmp_valid && i_mark_valid && i_cmp.chan == i_mark_chan && i_cmp.zone == i_mark_zone) begin
      compare_ok = 1'b0;
    end
  end

  a_rest_empty :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      !i_row_active |-> i_queue_cnt == '0 && !i_cmp_valid && !i_mark_valid && i_tab_valid == '0 &&
      i_tab_source == '0 && i_mark == '0 && i_done == '0 && i_next == '0)
  else $error("clm_bloom: echoes, marks or pointer left over with no row in progress");

  a_queue_slots :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) queue_ok)
  else $error("clm_bloom: queue entry invalid, repeated, or already in the table");

  a_compare_slots :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) compare_ok)
  else $error("clm_bloom: held echo neither in the compare nor done, or a source flag alone");

  a_handed_done :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) i_row_active |-> handed_ok)
  else $error("clm_bloom: pixel within the radius of a handed pixel not done");

  a_off_quiet :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_cfg.bl_mode == '0 |-> !i_final_valid && i_idle)
  else $error("clm_bloom: hand-over with BL_MODE 0");

  // Hand-over rate
  // A pixel whose turn has come and whose window is final, every echo in and
  // none left in the queue or the compare, is handed over in the next cycle.
  // The turn comes with the hand-over of the pixel before, and for pixel 0
  // once the row before is gone.
  logic              rate_open;
  logic              rate_bank;
  logic [  CH_W-1:0] rate_pix;
  logic [NUM_CH-1:0] window_final;

  assign rate_open = hand_open_r && !hand_done;
  assign rate_bank = rate_open ? hand_bank_r : queued_bank_r;
  assign rate_pix  = !rate_open ? '0 : i_final_valid ? next_pix_r + 1'b1 : next_pix_r;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      window_final[c] = 1'b1;
      for (int other = 0; other < NUM_CH; other++) begin
        if (in_window(c, other, i_cfg.bl_radius) && seen_r[rate_bank][other] != '1) begin
          window_final[c] = 1'b0;
        end
      end
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (32'(i_queue_cnt) > entry && in_window(
                c, int'(i_queue[entry].chan), i_cfg.bl_radius
            )) begin
          window_final[c] = 1'b0;
        end
      end
      if (i_cmp_valid && in_window(c, int'(i_cmp.chan), i_cfg.bl_radius)) begin
        window_final[c] = 1'b0;
      end
      if (i_mark_valid && in_window(c, int'(i_mark_chan), i_cfg.bl_radius)) begin
        window_final[c] = 1'b0;
      end
    end
  end

  // Pixels leave one a cycle. With one zone the two lanes can deliver two
  // pixels a cycle, so pixels whose windows are in can wait behind the
  // pixels before them, and the bound counts from the later of the last
  // echo of the window and the hand-over of the pixel before. With two
  // zones or more the lanes deliver at most one pixel a cycle, and the
  // bound also holds from the window's last echo alone.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_pixel
    a_final_rate :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        (rate_open || queued_r) && rate_pix == CH_W'(c) && window_final[c] |=>
        i_final_valid && i_final.chan == CH_W'(c))
    else $error("clm_bloom: pixel %0d final with its turn come, but not handed over next", c);

    a_final_turn :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        pending[c] && window_seen[c] && next_pix_r == CH_W'(c) |-> turn_age_r[c] + 2 < BOUND)
    else $error("clm_bloom: pixel %0d not handed over within %0d cycles of its turn", c, BOUND);

    if (ZONES > 1) begin : g_zones
      a_final_bound :
      assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
          pending[c] && window_seen[c] |-> age_r[c] + 2 < BOUND)
      else $error("clm_bloom: pixel %0d not handed over within %0d cycles", c, BOUND);
    end
  end

endmodule

bind clm_bloom clm_bloom_sva u_bloom_sva (
    .i_clk        (i_clk),
    .i_port_rst_n (i_port_rst_n),
    .i_cfg        (i_cfg),
    .i_res_valid  (i_res_valid),
    .i_res        (i_res),
    .i_final_valid(o_final_valid),
    .i_final      (o_final),
    .i_idle       (o_idle),
    .i_hand_last  (hand_last),
    .i_row_active (row_active_r),
    .i_queue_cnt  (queue_cnt_r),
    .i_queue      (queue_r),
    .i_tab_valid  (tab_valid_r),
    .i_tab_source (tab_source_r),
    .i_cmp_valid  (cmp_valid_r),
    .i_cmp        (cmp_r),
    .i_mark_valid (mark_valid_r),
    .i_mark_chan  (mark_chan_r),
    .i_mark_zone  (mark_zone_r),
    .i_mark       (mark_r),
    .i_done       (done_r),
    .i_next       (next_r)
);
