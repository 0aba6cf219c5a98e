// Record packer stream against its input contract and a stream-order model
//
// Reset comes from a pin through the same two-stage synchronizer as in the
// top level, so the port reset leads the internal one by a cycle. Lines start
// against the record credits as in the sequencer, each lane sends its own
// channels of the oldest open line in echo order, and the sink stalls at
// will. One slot, free but constant, has its payload followed end to end.
// Every line is a line-mode line, so results carry row 0 and the settings
// are free apart from the mode. BL_MODE changes only at a reset or where the
// sequencer could apply settings. Above 0, final pixels are handed over in
// pixel order, each no earlier than the cycle in which its last result is
// written, with free marks and clear bit.
module clm_out_stream_proof
  import clm_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_pin_rst_n,
    input cfg_t                  i_cfg,
    input logic                  i_line_start,
    input logic      [LANES-1:0] i_res_valid,
    input lane_res_t [LANES-1:0] i_res,
    input logic                  i_final_valid,
    input bl_final_t             i_final,
    input logic                  i_tready,
    input logic      [ CH_W-1:0] i_track_chan,
    input logic      [      1:0] i_track_echo
);

  localparam int unsigned CREDITS = 2 * NUM_CH;

  function automatic int unsigned lane_chans(int unsigned lane);
    return (NUM_CH + 1 - lane) / 2;
  endfunction

  function automatic beat_t beat_of(lane_res_t res);
    beat_t beat;
    beat.row       = res.row;
    beat.chan      = 5'(res.chan);
    beat.echo      = res.echo;
    beat.valid     = res.valid;
    beat.saturated = res.saturated;
    beat.range     = res.range;
    beat.intensity = res.intensity;
    beat.width     = res.width;
    beat.conf      = res.conf;
    return beat;
  endfunction

  // Reset synchronizer as in the top level
  logic                  init_r = 1'b1;
  logic [RST_STAGES-1:0] stage_r = '0;
  logic                  rst_n;
  logic                  port_rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_pin_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[RST_STAGES-2:0], 1'b1};
    end
  end

  assign rst_n      = stage_r[RST_STAGES-1];
  assign port_rst_n = i_pin_rst_n & rst_n;

  // Packer
  localparam int unsigned SLOT_W = (FIFO_BEATS > 1) ? $clog2(FIFO_BEATS) : 1;
  localparam int unsigned BANKS = (NUM_CH > 1) ? LANES : 1;
  localparam int unsigned RAM_ADDR_W = $clog2(2 * ROWS * ((NUM_CH + 1) / 2) * ZONES);
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_PTR_W = 2;

  logic                                               credit;
  logic                                               line_written;
  logic                                               line_sent;
  logic                                               tvalid;
  logic  [     BEAT_W-1:0]                            tdata;
  logic                                               tlast;
  logic                                               tuser;
  beat_t                                              head;
  logic  [      LANES-1:0]                            wr_en;
  logic  [      LANES-1:0]                            wr_parity;
  logic  [      LANES-1:0][    SLOT_W-1:0]            wr_slot;
  logic  [      LANES-1:0][RAM_ADDR_W-1:0]            wr_addr;
  beat_t [      LANES-1:0]                            wr_beat;
  logic                                               final_valid;
  logic  [     SLOT_W-1:0]                            final_slot;
  logic  [      ZONES-1:0]                            final_mark;
  logic                                               final_clear;
  logic  [ FIFO_BEATS-1:0]                            written;
  logic  [ FIFO_BEATS-1:0]                            slot_final;
  logic  [ FIFO_BEATS-1:0]                            slot_mark;
  logic  [ FIFO_BEATS-1:0]                            slot_clear;
  logic  [     SLOT_W-1:0]                            rd_slot;
  logic                                               rd_parity;
  logic  [      ROW_W-1:0]                            rd_row;
  logic  [       CH_W-1:0]                            rd_chan;
  logic  [            1:0]                            rd_echo;
  logic                                               inflight;
  logic                                               inflight_last;
  logic                                               inflight_bank;
  logic                                               inflight_mark;
  logic                                               inflight_clear;
  beat_t [      BANKS-1:0]                            bank_data;
  beat_t [QUEUE_DEPTH-1:0]                            queue_data;
  logic  [QUEUE_DEPTH-1:0]                            queue_last;
  logic  [QUEUE_DEPTH-1:0]                            queue_user;
  logic  [QUEUE_PTR_W-1:0]                            queue_head;
  logic  [QUEUE_PTR_W-1:0]                            queue_tail;
  logic  [QUEUE_PTR_W-1:0]                            queue_cnt;
  logic                                               credit_pending;
  beat_t [            1:0][    NUM_CH-1:0][ZONES-1:0] line_word;

  clm_out_probe u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_port_rst_n    (port_rst_n),
      .i_cfg           (i_cfg),
      .i_res_valid     (i_res_valid),
      .i_res           (i_res),
      .i_final_valid   (i_final_valid),
      .i_final         (i_final),
      .o_credit        (credit),
      .o_line_written  (line_written),
      .o_line_sent     (line_sent),
      .o_tvalid        (tvalid),
      .i_tready        (i_tready),
      .o_tdata         (tdata),
      .o_tlast         (tlast),
      .o_tuser         (tuser),
      .o_wr_en         (wr_en),
      .o_wr_parity     (wr_parity),
      .o_wr_slot       (wr_slot),
      .o_wr_addr       (wr_addr),
      .o_wr_beat       (wr_beat),
      .o_final_valid   (final_valid),
      .o_final_slot    (final_slot),
      .o_final_mark    (final_mark),
      .o_final_clear   (final_clear),
      .o_written       (written),
      .o_final         (slot_final),
      .o_mark          (slot_mark),
      .o_clear         (slot_clear),
      .o_rd_slot       (rd_slot),
      .o_rd_parity     (rd_parity),
      .o_rd_row        (rd_row),
      .o_rd_chan       (rd_chan),
      .o_rd_echo       (rd_echo),
      .o_inflight      (inflight),
      .o_inflight_last (inflight_last),
      .o_inflight_bank (inflight_bank),
      .o_inflight_mark (inflight_mark),
      .o_inflight_clear(inflight_clear),
      .o_bank_data     (bank_data),
      .o_queue_data    (queue_data),
      .o_queue_last    (queue_last),
      .o_queue_user    (queue_user),
      .o_queue_head    (queue_head),
      .o_queue_tail    (queue_tail),
      .o_queue_cnt     (queue_cnt),
      .o_credit_pending(credit_pending),
      .o_line_word     (line_word)
  );

  assign head = beat_t'(tdata);

  // Tracked slot, constant after the first step
  logic [CH_W-1:0] track_chan_r;
  logic [     1:0] track_echo_r;

  always_ff @(posedge i_clk) begin
    track_chan_r <= i_track_chan;
    track_echo_r <= i_track_echo;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_pin_rst_n);
    end else begin
      assume (i_track_chan == track_chan_r);
      assume (i_track_echo == track_echo_r);
    end
    assume (32'(i_track_chan) < NUM_CH);
    assume (32'(i_track_echo) < ZONES);
    assume (!i_cfg.flash);
  end

  // Record credits as the sequencer counts them
  logic [CREDIT_W-1:0] credit_r;
  logic                line_start;

  assign line_start = i_line_start && rst_n && (credit_r >= CREDIT_W'(NUM_CH));

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      credit_r <= CREDIT_W'(CREDITS);
    end else begin
      credit_r <= credit_r + CREDIT_W'(credit) - (line_start ? CREDIT_W'(NUM_CH) : '0);
    end
  end

  // Lane order, channels of the lane then echoes, oldest open line first
  logic [LANES-1:0][     1:0] open_r;
  logic [LANES-1:0]           parity_r;
  logic [LANES-1:0][CH_W-1:0] chan_r;
  logic [LANES-1:0][     1:0] echo_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic chan_last;
    logic echo_last;

    assign chan_last = (32'(chan_r[lane]) + 2 >= NUM_CH);
    assign echo_last = (echo_r[lane] == 2'(ZONES - 1));

    always_comb begin
      if (i_res_valid[lane]) begin
        assume (rst_n);
        assume (lane_chans(lane) > 0);
        assume (open_r[lane] != '0);
        assume (i_res[lane].chan == chan_r[lane]);
        assume (i_res[lane].echo == echo_r[lane]);
        assume (i_res[lane].parity == parity_r[lane]);
        assume (!i_res[lane].flash && (i_res[lane].row == '0));
      end
    end

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        open_r[lane]   <= '0;
        parity_r[lane] <= 1'b0;
        chan_r[lane]   <= CH_W'(lane);
        echo_r[lane]   <= '0;
      end else begin
        open_r[lane] <= open_r[lane] + 2'(line_start)
            - 2'(i_res_valid[lane] && chan_last && echo_last);
        if (i_res_valid[lane]) begin
          echo_r[lane] <= echo_last ? '0 : echo_r[lane] + 1'b1;
          if (echo_last) begin
            chan_r[lane] <= chan_last ? CH_W'(lane) : chan_r[lane] + CH_W'(2);
            if (chan_last) begin
              parity_r[lane] <= ~parity_r[lane];
            end
          end
        end
      end
    end
  end

  // Final pixels in pixel order. A pixel is ready once its last result is
  // written, which may be in the cycle of its hand-over.
  logic [     1:0][NUM_CH-1:0] ready_r;
  logic [     1:0][NUM_CH-1:0] ready_now;
  logic                        final_parity_r;
  logic [CH_W-1:0]             final_chan_r;
  logic                        final_chan_last;

  assign final_chan_last = (32'(final_chan_r) + 1 >= NUM_CH);

  always_comb begin
    ready_now = ready_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_res_valid[lane] && i_res[lane].echo == 2'(ZONES - 1)
          && 32'(i_res[lane].chan) < NUM_CH && i_cfg.bl_mode != '0) begin
        ready_now[i_res[lane].parity][i_res[lane].chan] = 1'b1;
      end
    end
  end

  always_comb begin
    if (i_final_valid) begin
      assume (rst_n);
      assume (i_cfg.bl_mode != '0);
      assume (i_final.parity == final_parity_r);
      assume (i_final.chan == final_chan_r);
      assume (i_final.row == '0);
      assume (ready_now[final_parity_r][final_chan_r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ready_r        <= '0;
      final_parity_r <= 1'b0;
      final_chan_r   <= '0;
    end else if (i_cfg.bl_mode == '0) begin
      // Nothing is handed over with BL_MODE 0, so the pointer waits at the
      // start of the lanes' next line
      ready_r        <= ready_now;
      final_parity_r <= parity_r[0];
      final_chan_r   <= '0;
    end else begin
      ready_r <= ready_now;
      if (i_final_valid) begin
        ready_r[final_parity_r][final_chan_r] <= 1'b0;
        final_chan_r <= final_chan_last ? '0 : final_chan_r + 1'b1;
        if (final_chan_last) begin
          final_parity_r <= ~final_parity_r;
        end
      end
    end
  end

  // Blooming mode
  // An apply happens "when every record of the started lines has been written
  // to the output FIFO and, with BL_MODE above 0, every pixel of those lines
  // is final" (interface specification, Staged settings), and the sequencer
  // asserts a_apply_bloom_idle. We allow a change after any cycle in which no
  // lane has a line open, none starts and no pixel waits for its hand-over.
  logic [BL_MODE_W-1:0] bl_mode_r;
  logic                 apply_ok;
  logic                 apply_ok_r;

  assign apply_ok = (open_r == '0) && !line_start && (ready_r == '0);

  always_ff @(posedge i_clk) begin
    bl_mode_r  <= i_cfg.bl_mode;
    apply_ok_r <= !rst_n || apply_ok;
  end

  always_comb begin
    if (!init_r && !apply_ok_r) begin
      assume (i_cfg.bl_mode == bl_mode_r);
    end
  end

  // Payload, mark and clear of the tracked slot in each line parity. Its
  // pixel is final at the write with BL_MODE 0 and at its hand-over else.
  beat_t [1:0] track_beat_r;
  logic  [1:0] track_final_r;
  logic  [1:0] track_mark_r;
  logic  [1:0] track_clear_r;
  beat_t       track_sent;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_res_valid[lane] && i_res[lane].chan == track_chan_r
          && i_res[lane].echo == track_echo_r) begin
        track_beat_r[i_res[lane].parity]  <= beat_of(i_res[lane]);
        track_final_r[i_res[lane].parity] <= (i_cfg.bl_mode == '0);
        track_mark_r[i_res[lane].parity]  <= 1'b0;
        track_clear_r[i_res[lane].parity] <= 1'b0;
      end
    end
    if (i_final_valid && i_final.chan == track_chan_r) begin
      track_final_r[i_final.parity] <= 1'b1;
      track_mark_r[i_final.parity]  <= i_final.mark[track_echo_r];
      track_clear_r[i_final.parity] <= i_final.clear;
    end
  end

  // Stream order model
  logic             out_parity;
  logic [ROW_W-1:0] out_row;
  logic [ CH_W-1:0] out_chan;
  logic [      1:0] out_echo;
  logic             out_last;

  clm_out_order_model u_order (
      .i_clk       (i_clk),
      .i_port_rst_n(port_rst_n),
      .i_flash     (i_cfg.flash),
      .i_beat      (tvalid && i_tready),
      .o_parity    (out_parity),
      .o_row       (out_row),
      .o_chan      (out_chan),
      .o_echo      (out_echo),
      .o_last      (out_last),
      .o_inside    ()
  );

  // Tracked beat as it should leave, VALID cleared for a mark with clear
  always_comb begin
    track_sent = track_beat_r[out_parity];
    track_sent.valid = track_sent.valid && !(track_mark_r[out_parity] && track_clear_r[out_parity]);
  end

  // Stream state of the previous cycle
  logic              stall_r = 1'b0;
  logic              port_rst_q = 1'b1;
  logic [BEAT_W-1:0] tdata_r;
  logic              tlast_r;
  logic              tuser_r;

  always_ff @(posedge i_clk) begin
    stall_r    <= port_rst_n && tvalid && !i_tready;
    port_rst_q <= port_rst_n;
    tdata_r    <= tdata;
    tlast_r    <= tlast;
    tuser_r    <= tuser;
  end

  // Checks
  always_comb begin
    if (stall_r) begin
      assert (tvalid);
      assert (tdata == tdata_r);
      assert (tlast == tlast_r);
      assert (tuser == tuser_r);
    end
    if (!port_rst_q) begin
      assert (!tvalid);
    end
  end

  // Order and payload
`ifdef ORDER_CHECKS
  always_comb begin
    if (!init_r && tvalid) begin
      assert (head.row == out_row);
      assert (head.chan == 5'(out_chan));
      assert (head.echo == out_echo);
      assert (tlast == out_last);
      if (out_chan == track_chan_r && out_echo == track_echo_r) begin
        assert (track_final_r[out_parity]);
        assert (head == track_sent);
        assert (tuser == track_mark_r[out_parity]);
      end
    end
  end
`endif

`ifdef ORDER_LEMMAS
  localparam int unsigned RING = 2 * LINE_BEATS;
  localparam int unsigned INDEX_W = $clog2(RING + QUEUE_DEPTH + 1);

  typedef logic [INDEX_W-1:0] index_t;

  function automatic logic [SLOT_W-1:0] line_slot(logic parity, int unsigned chan,
                                                  int unsigned echo);
    return SLOT_W'((parity ? FLASH_BEATS : 0) + chan * ZONES + echo);
  endfunction

  function automatic logic [RAM_ADDR_W-1:0] line_addr(logic parity, int unsigned chan,
                                                      int unsigned echo);
    int unsigned per_row;
    per_row = ((NUM_CH + 1 - (chan % 2)) / 2) * ZONES;
    return RAM_ADDR_W'((parity ? ROWS * per_row : 0) + (chan / 2) * ZONES + echo);
  endfunction

  // Queue entry a given number of places after the head
  function automatic logic [QUEUE_PTR_W-1:0] queue_at(logic [QUEUE_PTR_W-1:0] offset);
    logic [QUEUE_PTR_W:0] place;
    place = (QUEUE_PTR_W + 1)'(queue_head) + (QUEUE_PTR_W + 1)'(offset);
    return QUEUE_PTR_W'((place >= (QUEUE_PTR_W + 1)'(QUEUE_DEPTH)) ? place - QUEUE_DEPTH : place);
  endfunction

  function automatic logic is_line_slot(int unsigned slot);
    int unsigned base;
    base = (slot >= FLASH_BEATS) ? slot - FLASH_BEATS : slot;
    return base < LINE_BEATS;
  endfunction

  // Lines started whose last beat has not left
  logic [1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + 2'(line_start) - 2'(tvalid && i_tready && tlast);
    end
  end

  // Beats are counted from the first beat of the line at the stream head,
  // so index a lies in line a / LINE_BEATS after it. A lane has delivered
  // every beat of its channels below its front.
  index_t             out_index;
  index_t             rd_index;
  index_t [LANES-1:0] front;
  logic               live;
  logic   [LANES-1:0] lane_busy;

  assign live = port_rst_n && !init_r;

  always_comb begin
    out_index = INDEX_W'(out_chan) * INDEX_W'(ZONES) + INDEX_W'(out_echo);
    rd_index = ((rd_parity != out_parity) ? INDEX_W'(LINE_BEATS) : '0) +
        INDEX_W'(rd_chan) * INDEX_W'(ZONES) + INDEX_W'(rd_echo);
    for (int lane = 0; lane < LANES; lane++) begin
      lane_busy[lane] = (lane_chans(lane) > 0);
      front[lane] = (INDEX_W'(held_r) - INDEX_W'(open_r[lane])) * INDEX_W'(LINE_BEATS);
      if (open_r[lane] != '0) begin
        front[lane] += INDEX_W'(chan_r[lane]) * INDEX_W'(ZONES) + INDEX_W'(echo_r[lane]);
      end
    end
  end

  // Reset, stream head, read position and queue
  always_comb begin
    if (!init_r) begin
      assert (!stage_r[RST_STAGES-1] || stage_r[0]);
    end
    if (live) begin
      assert (out_row == '0);
      assert (32'(out_chan) < NUM_CH);
      assert (32'(out_echo) < ZONES);
      assert (32'(held_r) <= 2);
      assert (held_r != '0 || out_index == '0);
      assert (32'(credit_r) + 32'(credit_pending) == CREDITS - 32'(held_r) * NUM_CH + 32'(out_chan));

      assert (rd_row == '0);
      assert (32'(rd_chan) < NUM_CH);
      assert (32'(rd_echo) < ZONES);
      assert (rd_slot == line_slot(rd_parity, 32'(rd_chan), 32'(rd_echo)));
      assert (rd_index == out_index + INDEX_W'(queue_cnt) + INDEX_W'(inflight));

      assert (32'(queue_cnt) + 32'(inflight) <= QUEUE_DEPTH);
      assert (32'(queue_head) < QUEUE_DEPTH);
      assert (queue_tail == queue_at(queue_cnt));
      assert (tvalid == (queue_cnt != '0));
    end
  end

  // Lanes against the lines held
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_lemma
    always_comb begin
      if (live && lane_busy[lane]) begin
        assert (open_r[lane] <= held_r);
        assert (32'(chan_r[lane]) % LANES == lane);
        assert (32'(chan_r[lane]) < NUM_CH);
        assert (32'(echo_r[lane]) < ZONES);
        assert (open_r[lane] != '0 || (32'(chan_r[lane]) == lane && echo_r[lane] == '0));
        assert (parity_r[lane] == (out_parity ^ 1'(held_r - open_r[lane])));
      end
    end

    // Result in the write stage
    always_comb begin
      if (live && wr_en[lane]) begin
        assert (lane_busy[lane]);
        assert (wr_beat[lane].row == '0);
        assert (32'(wr_beat[lane].chan) % LANES == lane);
        assert (32'(wr_beat[lane].chan) < NUM_CH);
        assert (32'(wr_beat[lane].echo) < ZONES);
        assert (wr_slot[lane] == line_slot(
            wr_parity[lane], 32'(wr_beat[lane].chan), 32'(wr_beat[lane].echo)
        ));
        assert (wr_addr[lane] == line_addr(
            wr_parity[lane], 32'(wr_beat[lane].chan), 32'(wr_beat[lane].echo)
        ));
        assert (!apply_ok_r);
        if (32'(wr_beat[lane].chan) == 32'(track_chan_r)
            && wr_beat[lane].echo == track_echo_r) begin
          assert (wr_beat[lane] == track_beat_r[wr_parity[lane]]);
        end
      end
    end
  end

  // Hand-over in the final stage, and pixels waiting for it
  logic [1:0][NUM_CH-1:0] final_hit;

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      for (int chan = 0; chan < NUM_CH; chan++) begin
        final_hit[parity][chan] = final_valid && (final_slot == line_slot(parity[0], chan, 0));
      end
    end
    if (live) begin
      if (final_valid) begin
        assert (final_hit != '0);
        assert (!apply_ok_r);
        assert (bl_mode_r != '0);
      end
      if (ready_r != '0) begin
        assert (!apply_ok_r);
        assert (bl_mode_r != '0);
      end
    end
  end

  // With BL_MODE above 0, nothing from the hand-over pointer on is final
  // or read, and the pointer passes no lane and no waiting pixel. Once
  // every pixel of two held lines is handed over, the pointer waits at the
  // start of the head line's parity again, which counts as the end of both.
  logic   lanes_idle;
  logic   pointer_wrapped;
  index_t pointer_index;
  logic   bloom_on;

  assign bloom_on = (bl_mode_r != '0) && (i_cfg.bl_mode != '0);

  always_comb begin
    lanes_idle = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_busy[lane] && open_r[lane] != '0) begin
        lanes_idle = 1'b0;
      end
    end
    pointer_wrapped = (final_chan_r == '0) && (final_parity_r == out_parity) && (held_r == 2'd2) &&
        lanes_idle && (ready_r == '0);
    pointer_index = pointer_wrapped ? INDEX_W'(RING) :
        ((final_parity_r != out_parity) ? INDEX_W'(LINE_BEATS) : '0) +
        INDEX_W'(final_chan_r) * INDEX_W'(ZONES);
    if (live) begin
      if (apply_ok_r) begin
        assert (lanes_idle);
        assert (ready_r == '0);
      end
      if (bloom_on) begin
        assert (rd_index <= pointer_index);
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane_busy[lane]) begin
            assert (pointer_index <= front[lane] - front[lane] % INDEX_W'(ZONES));
          end
        end
      end
    end
  end

  // Every slot of both line parities. A slot is written or in the write
  // stage exactly when its lane has delivered it and the read has not
  // passed it.
  for (genvar parity = 0; parity < 2; parity++) begin : g_parity_lemma
    for (genvar chan = 0; chan < NUM_CH; chan++) begin : g_chan_lemma
      localparam int unsigned LANE = chan % LANES;

      for (genvar echo = 0; echo < ZONES; echo++) begin : g_echo_lemma
        localparam logic [SLOT_W-1:0] SLOT = line_slot(parity[0], chan, echo);

        index_t index;
        logic   pending;
        logic   delivered;
        logic   held;
        logic   tracked;

        assign index = ((parity[0] != out_parity) ? INDEX_W'(LINE_BEATS) : '0) +
            INDEX_W'(chan * ZONES + echo);
        assign pending = wr_en[LANE] && (wr_slot[LANE] == SLOT);
        assign delivered = (index < front[LANE]);
        assign held = written[SLOT] || pending;
        assign tracked = (chan == 32'(track_chan_r)) && (echo == 32'(track_echo_r));

        always_comb begin
          if (live) begin
            assert (held == (delivered && index >= rd_index));
            assert (index >= rd_index || delivered);
            assert (!(written[SLOT] && pending));
            assert (!slot_final[SLOT] || written[SLOT]);
            if (written[SLOT]) begin
              assert (line_word[parity][chan][echo].row == '0);
              assert (line_word[parity][chan][echo].chan == 5'(chan));
              assert (line_word[parity][chan][echo].echo == 2'(echo));
            end
            if (final_hit[parity][chan] || ready_r[parity][chan]) begin
              assert (held && !slot_final[SLOT]);
            end
            if (ready_r[parity][chan]) begin
              assert (!final_hit[parity][chan]);
              assert (!bloom_on || index >= pointer_index);
            end
            if (bloom_on && index >= pointer_index) begin
              assert (!slot_final[SLOT] && !final_hit[parity][chan]);
            end
            if (tracked && written[SLOT]) begin
              assert (line_word[parity][chan][echo] == track_beat_r[parity]);
            end
            if (tracked && held) begin
              assert (track_final_r[parity] ==
                  (slot_final[SLOT] || final_hit[parity][chan] || (pending && bl_mode_r == '0)));
            end
            if (tracked && slot_final[SLOT]) begin
              assert (slot_mark[SLOT] == track_mark_r[parity]);
              assert (slot_clear[SLOT] == track_clear_r[parity]);
            end
            if (tracked && final_hit[parity][chan]) begin
              assert (final_mark[echo] == track_mark_r[parity]);
              assert (final_clear == track_clear_r[parity]);
            end
            if (tracked && pending && bl_mode_r == '0) begin
              assert (!track_mark_r[parity] && !track_clear_r[parity]);
            end
          end
        end
      end
    end
  end

  // Slots of rows above 0 stay empty
  always_comb begin
    if (live) begin
      for (int slot = 0; slot < FIFO_BEATS; slot++) begin
        if (!is_line_slot(slot)) begin
          assert (!written[slot] && !slot_final[slot]);
        end
      end
    end
  end

  // Queue entries and the read in flight carry the beats that follow the
  // stream head in order
  function automatic beat_t sent_of(logic parity);
    beat_t beat;
    beat       = track_beat_r[parity];
    beat.valid = beat.valid && !(track_mark_r[parity] && track_clear_r[parity]);
    return beat;
  endfunction

  for (genvar entry = 0; entry <= QUEUE_DEPTH; entry++) begin : g_entry_lemma
    index_t                   index;
    index_t                   in_line;
    logic                     parity;
    logic   [       CH_W-1:0] chan;
    logic   [            1:0] echo;
    logic   [QUEUE_PTR_W-1:0] place;
    logic                     tracked;
    beat_t                    beat;
    beat_t                    read;

    assign index   = out_index + INDEX_W'(entry);
    assign in_line = (index >= INDEX_W'(LINE_BEATS)) ? index - INDEX_W'(LINE_BEATS) : index;
    assign parity  = out_parity ^ (index >= INDEX_W'(LINE_BEATS));
    assign chan    = CH_W'(in_line / INDEX_W'(ZONES));
    assign echo    = 2'(in_line % INDEX_W'(ZONES));
    assign place   = queue_at(QUEUE_PTR_W'(entry));
    assign tracked = (chan == track_chan_r) && (echo == track_echo_r);
    assign beat    = queue_data[place];
    assign read    = bank_data[(BANKS>1)?inflight_bank : 1'b0];

    always_comb begin
      if (live && entry < QUEUE_DEPTH && QUEUE_PTR_W'(entry) < queue_cnt) begin
        assert (beat.row == '0);
        assert (beat.chan == 5'(chan));
        assert (beat.echo == echo);
        assert (queue_last[place] == (in_line == INDEX_W'(LINE_BEATS - 1)));
        if (tracked) begin
          assert (track_final_r[parity]);
          assert (beat == sent_of(parity));
          assert (queue_user[place] == track_mark_r[parity]);
        end
      end
      if (live && inflight && QUEUE_PTR_W'(entry) == queue_cnt) begin
        assert (BANKS == 1 || inflight_bank == chan[0]);
        assert (read.row == '0);
        assert (read.chan == 5'(chan));
        assert (read.echo == echo);
        assert (inflight_last == (in_line == INDEX_W'(LINE_BEATS - 1)));
        if (tracked) begin
          assert (track_final_r[parity]);
          assert (read == track_beat_r[parity]);
          assert (inflight_mark == track_mark_r[parity]);
          assert (inflight_clear == track_clear_r[parity]);
        end
      end
    end
  end
`endif

endmodule
