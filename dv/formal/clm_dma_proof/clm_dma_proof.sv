// Histogram readout of one channel against abstract bank ports and an
// abstract AXI slave, proved by induction over whole captures
//
// Reset is held in the first cycle only. Banks grant at will and return
// data two cycles after the grant, a fixed function of channel and word, and
// a bank is lost exactly when its readable flag falls. The slave takes AW and
// W at will and answers a burst any time after its last beat, OKAY or error.
// The beat buffer keeps only the slot of one tracked beat. One word, free but
// constant, is tracked through the readout and has its writes counted.
module clm_dma_proof
  import clm_pkg::*;
  import clm_dma_peek_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input dma_cfg_t                   i_cfg,
    input logic                       i_arm,
    input shot_t                      i_shot,
    input logic     [NUM_CH-1:0]      i_gnt,
    input logic     [NUM_CH-1:0][1:0] i_readable,
    input logic                       i_awready,
    input logic                       i_wready,
    input logic                       i_bvalid,
    input logic     [       1:0]      i_bresp
);

  localparam int unsigned REGION_BYTES = 768;
  localparam int unsigned PAGE_BEATS = 4096 / (AXI_DATA_W / 8);
  localparam int unsigned BURST_SHIFT = $clog2(DMA_BURST_MAX);
  localparam int unsigned RING_WORDS = 2 * RING_BEATS;
  localparam logic [1:0] S_IDLE = 2'd0;
  localparam logic [1:0] S_COPY = 2'd2;

  if (NUM_CH != 1 || ROWS != 1) begin : g_one_channel
    $error("clm_dma_proof: the invariants are written for one channel of one row");
  end

  // Bank word of a channel, distinct for every channel and word
  function automatic logic [WORD_W-1:0] word_of(logic [CH_W-1:0] ch, logic [CH_ADDR_W-1:0] word);
    return {8'hA5, 8'(ch), 8'(word), 8'h3C, 8'(ch) ^ 8'h5A, 8'(word) ^ 8'hC3, 16'hF00D};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_of(logic [7:0] beat);
    return {word_of('0, CH_ADDR_W'({beat, 1'b1})), word_of('0, CH_ADDR_W'({beat, 1'b0}))};
  endfunction

  // Burst layout of the region
  // Bursts of 16 beats run up to the split, the first 4 KB boundary or the
  // region end, and again from there. Beats and bursts are counted from the
  // start of the region, and a start past the last burst reads as the end.
  function automatic logic [7:0] split_of(logic [AXI_ADDR_W-1:0] base);
    logic [8:0] to_page;
    to_page = 9'(PAGE_BEATS) - 9'(base[11:DMA_ALIGN_W]);
    return (to_page < 9'(CH_BEATS)) ? 8'(to_page) : 8'(CH_BEATS);
  endfunction

  function automatic logic [7:0] head_bursts(logic [7:0] split);
    return (split + 8'(DMA_BURST_MAX - 1)) >> BURST_SHIFT;
  endfunction

  function automatic logic [7:0] burst_start(logic [7:0] burst, logic [7:0] split);
    logic [15:0] start;
    if (burst < head_bursts(split)) begin
      start = 16'(burst) << BURST_SHIFT;
    end else begin
      start = 16'(split) + (16'(burst - head_bursts(split)) << BURST_SHIFT);
    end
    return (start < 16'(CH_BEATS)) ? 8'(start) : 8'(CH_BEATS);
  endfunction

  // Burst that holds a beat, which is also the count of bursts before it
  function automatic logic [7:0] burst_of(logic [7:0] beat, logic [7:0] split);
    if (beat >= 8'(CH_BEATS)) begin
      return head_bursts(split) + ((8'(CH_BEATS) - split + 8'(DMA_BURST_MAX - 1)) >> BURST_SHIFT);
    end else if (beat < split) begin
      return beat >> BURST_SHIFT;
    end else begin
      return head_bursts(split) + ((beat - split) >> BURST_SHIFT);
    end
  endfunction

  function automatic logic [7:0] burst_len(logic [7:0] burst, logic [7:0] split);
    return burst_start(burst + 1'b1, split) - burst_start(burst, split);
  endfunction

  function automatic logic beat_ends_burst(logic [7:0] beat, logic [7:0] split);
    return beat + 1'b1 == burst_start(burst_of(beat, split) + 1'b1, split);
  endfunction

  // Reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    assume (i_rst_n == !init_r);
  end

  // Readout
  dma_status_t                                     status;
  logic                                            irq_event;
  logic        [      NUM_CH-1:0]                  rd_req;
  logic                                            rd_bank;
  logic        [      NUM_CH-1:0][BANK_ADDR_W-1:0] rd_addr;
  logic        [      NUM_CH-1:0]                  rd_gnt;
  logic        [      NUM_CH-1:0]                  rd_valid;
  logic        [      NUM_CH-1:0][     WORD_W-1:0] rd_data;
  logic        [      NUM_CH-1:0][            1:0] bank_lost;
  logic                                            awvalid;
  logic        [  AXI_ADDR_W-1:0]                  awaddr;
  logic        [             7:0]                  awlen;
  logic        [             2:0]                  awsize;
  logic        [             1:0]                  awburst;
  logic        [             3:0]                  awcache;
  logic        [             2:0]                  awprot;
  logic                                            wvalid;
  logic        [  AXI_DATA_W-1:0]                  wdata;
  logic        [AXI_DATA_W/8-1:0]                  wstrb;
  logic                                            wlast;
  logic                                            bready;
  dma_peek_t                                       dut;

  clm_dma_probe u_probe (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_port_rst_n   (i_rst_n),
      .i_cfg          (i_cfg),
      .i_arm          (i_arm),
      .o_status       (status),
      .o_irq_event    (irq_event),
      .i_shot         (i_shot),
      .o_rd_req       (rd_req),
      .o_rd_bank      (rd_bank),
      .o_rd_addr      (rd_addr),
      .i_rd_gnt       (rd_gnt),
      .i_rd_valid     (rd_valid),
      .i_rd_data      (rd_data),
      .i_bank_readable(i_readable),
      .i_bank_lost    (bank_lost),
      .o_awvalid      (awvalid),
      .i_awready      (i_awready),
      .o_awaddr       (awaddr),
      .o_awlen        (awlen),
      .o_awsize       (awsize),
      .o_awburst      (awburst),
      .o_awcache      (awcache),
      .o_awprot       (awprot),
      .o_wvalid       (wvalid),
      .i_wready       (i_wready),
      .o_wdata        (wdata),
      .o_wstrb        (wstrb),
      .o_wlast        (wlast),
      .i_bvalid       (i_bvalid),
      .o_bready       (bready),
      .i_bresp        (i_bresp),
      .o_peek         (dut)
  );

  // Bank ports
  logic [NUM_CH-1:0][          1:0] readable_r;
  logic [NUM_CH-1:0]                pipe_valid_r;
  logic [NUM_CH-1:0][CH_ADDR_W-1:0] pipe_word_r;
  logic [NUM_CH-1:0]                valid_r;
  logic [NUM_CH-1:0][CH_ADDR_W-1:0] word_r;

  assign rd_gnt = rd_req & i_gnt;

  always_ff @(posedge i_clk) begin
    readable_r <= i_readable;
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
      valid_r      <= '0;
    end else begin
      pipe_valid_r <= rd_gnt;
      valid_r      <= pipe_valid_r;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      pipe_word_r[c] <= rd_addr[c][CH_ADDR_W-1:0];
    end
    word_r <= pipe_word_r;
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int p = 0; p < 2; p++) begin
        bank_lost[c][p] = i_rst_n && readable_r[c][p] && !i_readable[c][p];
      end
      rd_valid[c] = valid_r[c];
      rd_data[c]  = word_of(CH_W'(c), word_r[c]);
    end
  end

  always_comb begin
    if (!i_rst_n) assume (i_readable == '0);
  end

  // Capture in progress, with the settings of its arm
  logic     arm_taken;
  logic     capture_end;
  logic     armed_r;
  dma_cfg_t cfg;

  assign arm_taken   = i_rst_n && i_arm && (dut.state == S_IDLE);
  assign capture_end = !init_r && irq_event;
  assign cfg         = dut.cfg;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
    end else if (arm_taken) begin
      armed_r <= 1'b1;
    end
  end

  always_comb begin
    assume (i_cfg.base[DMA_ALIGN_W-1:0] == '0);
  end

  // Slave, bursts in AW order
  logic                  w_hs;
  logic [AXI_ADDR_W-1:0] w_addr;
  logic [           7:0] burst_beat;
  logic [           7:0] head_awlen;
  logic [          15:0] aw_count;
  logic [          15:0] wlast_count;
  logic [          15:0] b_count;

  clm_dma_track #(
      .COUNT_W(16)
  ) u_track (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_awvalid    (awvalid),
      .i_awready    (i_awready),
      .i_awaddr     (awaddr),
      .i_awlen      (awlen),
      .i_wvalid     (wvalid),
      .i_wready     (i_wready),
      .i_wlast      (wlast),
      .i_bvalid     (i_bvalid),
      .i_bready     (bready),
      .o_aw_hs      (),
      .o_w_hs       (w_hs),
      .o_b_hs       (),
      .o_w_addr     (w_addr),
      .o_w_beat     (burst_beat),
      .o_w_len      (head_awlen),
      .o_aw_count   (aw_count),
      .o_wlast_count(wlast_count),
      .o_b_count    (b_count)
  );

  // A response only for a burst whose last beat has gone
  always_comb begin
    if (i_bvalid) assume (wlast_count != b_count);
  end

  // Progress of the capture
  // Beats and bursts are counted from the arm at each stage. A burst is cut
  // when its last beat enters the buffer, loaded into AW, accepted, popped
  // by the W reader, sent with WLAST and answered on B.
  logic [7:0] beats_written_r;
  logic [7:0] beats_read_r;
  logic [7:0] beats_sent_r;
  logic [7:0] bursts_cut_r;
  logic [7:0] bursts_loaded_r;
  logic [7:0] bursts_accepted_r;
  logic [7:0] bursts_popped_r;
  logic [7:0] bursts_sent_r;
  logic [7:0] bursts_answered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || arm_taken) begin
      beats_written_r   <= '0;
      beats_read_r      <= '0;
      beats_sent_r      <= '0;
      bursts_cut_r      <= '0;
      bursts_loaded_r   <= '0;
      bursts_accepted_r <= '0;
      bursts_popped_r   <= '0;
      bursts_sent_r     <= '0;
      bursts_answered_r <= '0;
    end else begin
      beats_written_r   <= beats_written_r + 8'(dut.write[0]);
      beats_read_r      <= beats_read_r + 8'(dut.buf_re);
      beats_sent_r      <= beats_sent_r + 8'(w_hs);
      bursts_cut_r      <= bursts_cut_r + 8'(dut.desc_push[0]);
      bursts_loaded_r   <= bursts_loaded_r + 8'(dut.aw_load);
      bursts_accepted_r <= bursts_accepted_r + 8'(awvalid && i_awready);
      bursts_popped_r   <= bursts_popped_r + 8'(dut.w_pop);
      bursts_sent_r     <= bursts_sent_r + 8'(w_hs && wlast);
      bursts_answered_r <= bursts_answered_r + 8'(i_bvalid && bready);
    end
  end

  // Tracked word
  // The tracked channel and word have no reset and hold themselves, so they
  // are free in the initial state and constant after it. The buffer keeps
  // the slot that the tracked beat goes to.
  logic [      CH_W-1:0] track_chan_r;
  logic [ CH_ADDR_W-1:0] track_word_r;
  logic [           7:0] track_beat;
  logic [AXI_DATA_W-1:0] track_beat_data;
  logic [AXI_ADDR_W-1:0] track_addr;
  logic [           1:0] track_writes_r;
  logic                  track_hit;

  always_ff @(posedge i_clk) begin
    track_chan_r <= track_chan_r;
    track_word_r <= track_word_r;
  end

  always_comb begin
    assume (32'(track_word_r) < CH_WORDS);
    assume (32'(track_chan_r) < NUM_CH);
    assume (dut.ram_track_addr == {1'b0, track_beat[RING_W-1:0]});
  end

  assign track_beat = 8'(track_word_r >> 1);
  assign track_beat_data = beat_of(track_beat);
  assign track_addr = cfg.base + AXI_ADDR_W'(track_chan_r) * REGION_BYTES
      + (AXI_ADDR_W'(track_word_r) << 3);
  assign track_hit = w_hs && (w_addr == {track_addr[AXI_ADDR_W-1:DMA_ALIGN_W], 4'h0});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || arm_taken) begin
      track_writes_r <= '0;
    end else if (track_hit && track_writes_r != 2'd3) begin
      track_writes_r <= track_writes_r + 1'b1;
    end
  end

  // Region of every W beat
  logic [AXI_ADDR_W-1:0] w_offset;
  logic [      CH_W-1:0] w_chan;
  logic                  w_inside;

  assign w_offset = w_addr - cfg.base;

  always_comb begin
    w_chan   = '0;
    w_inside = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (w_offset >= AXI_ADDR_W'(c * REGION_BYTES) && w_offset < AXI_ADDR_W'((c + 1) * REGION_BYTES))
      begin
        w_chan   = CH_W'(c);
        w_inside = 1'b1;
      end
    end
  end

  // Positions in the region
  logic [7:0] split;
  logic       mask;
  logic [7:0] words_granted;
  logic [7:0] words_assembled;
  logic [7:0] beats_assembled;
  logic [7:0] cut_burst;
  logic [7:0] aw_burst;
  logic [7:0] cur_burst;
  logic [7:0] in_flight_beat;

  assign split = split_of(cfg.base);
  assign mask = cfg.mask[0];
  assign words_granted = 8'(dut.word[0]);
  assign words_assembled = words_granted - 8'(dut.p1[0]) - 8'(dut.p2[0]);
  assign beats_assembled = words_assembled >> 1;
  assign cut_burst = burst_of(beats_assembled, split);
  assign aw_burst = bursts_loaded_r - 1'b1;
  assign cur_burst = bursts_popped_r - 1'b1;
  assign in_flight_beat = beats_read_r - 1'b1;

  // Properties
  always_comb begin
    if (!init_r) begin
      // every beat lands in a masked region, and the tracked beat holds its
      // two words
      if (w_hs) assert (w_inside && cfg.mask[w_chan]);
      if (w_hs) assert (wstrb == '1);
      if (track_hit) assert (wdata == track_beat_data);

      // the tracked word is written at most once a capture
      assert (track_writes_r <= 2'd1);

      // WLAST closes each burst at its length, never before its AW
      if (w_hs) assert (aw_count != wlast_count);
      if (w_hs) assert (wlast == (burst_beat == head_awlen));

      // at the end every issued burst has sent all its beats and has its
      // response, and an OK capture has written the tracked word of a masked
      // channel
      if (capture_end) assert (wlast_count == aw_count);
      if (capture_end) assert (b_count == aw_count);
      if (capture_end && status.err == DMA_OK && cfg.mask[track_chan_r])
        assert (track_writes_r == 2'd1);
    end
  end

  // Invariants
  // The induction starts from any state that meets these, so they pin down
  // every register that a property depends on, stage by stage from the bank
  // reads to the B responses. The cover of a capture's end leaves them out,
  // because they only slow its search down.
`ifndef CLM_DMA_END_COVER
  always_comb begin
    if (!init_r) begin
      // capture control and allocation
      assert (dut.state != 2'd3);
      assert (dut.status.busy == (dut.state != S_IDLE));
      if (!armed_r) assert (dut.state == S_IDLE);
      if (armed_r) assert (cfg.base[DMA_ALIGN_W-1:0] == '0);
      assert (dut.next_ch == '0);
      assert (!dut.flash && dut.next_row == '0);
      if (dut.active[0]) assert (dut.row[0] == '0);
      assert (dut.settle <= 3'd4);
      if (dut.settle != '0) assert (dut.next_valid == (dut.pending != '0));
      if (dut.settle >= 3'd1) assert (dut.next_offset == '0);
      if (dut.settle >= 3'd2) assert (dut.next_region == cfg.base);
      if (dut.settle >= 3'd3) assert (8'(dut.next_split) == split);

      // only stream 0 ever works
      assert (dut.active[1] == 1'b0);
      assert (dut.req[1] == 1'b0);
      assert (dut.p1[1] == 1'b0);
      assert (dut.p2[1] == 1'b0);
      assert (dut.beat_valid[1] == 1'b0);
      assert (dut.beat_wait == '0);
      assert (dut.desc_cnt[1] == '0);

      // channel taken once, and its words granted in order
      if (dut.req[0]) assert (dut.active[0]);
      if (dut.active[0]) assert (dut.ch[0] == '0);
      if (dut.pending[0])
        assert (mask && armed_r && words_granted == '0 && !dut.active[0] && !dut.read[0]);
      if (dut.active[0])
        assert (mask && !dut.pending[0] && words_granted < 8'(CH_WORDS) && !dut.read[0]);
      if (armed_r && !dut.pending[0] && !dut.active[0])
        assert (mask ? (words_granted == 8'(CH_WORDS) && dut.read[0])
                     : (words_granted == '0 && !dut.read[0]));
      if (!armed_r) assert (!dut.pending[0] && !dut.active[0] && words_granted == '0);
      if (armed_r && mask && !dut.pending[0]) begin
        assert (dut.region[0] == cfg.base);
        assert (8'(dut.split[0]) == split);
      end
      assert (words_granted <= 8'(CH_WORDS));
      assert (9'(dut.credit[0]) + 9'(words_granted) == 9'(RING_WORDS) + 9'({beats_read_r, 1'b0}));
      assert (9'(words_granted) <= 9'(RING_WORDS) + 9'({beats_read_r, 1'b0}));

      // bank pipeline, two cycles from grant to data
      if (dut.p1[0]) assert (pipe_word_r[0] == dut.word_p1[0]);
      if (dut.p2[0]) assert (word_r[0] == dut.word_p2[0]);
      assert (words_granted >= 8'(dut.p1[0]) + 8'(dut.p2[0]));
      if (dut.p1[0]) begin
        assert (8'(dut.word_p1[0]) == words_granted - 1'b1);
      end
      if (dut.p2[0]) begin
        assert (8'(dut.word_p2[0]) == words_granted - 1'b1 - 8'(dut.p1[0]));
      end

      // beat assembly
      if (words_assembled[0])
        assert (dut.low[0] == word_of('0, CH_ADDR_W'(words_assembled - 1'b1)));
      assert (beats_written_r + 8'(dut.beat_valid[0]) == beats_assembled);
      if (dut.beat_valid[0]) begin
        assert (dut.beat_data[0] == beat_of(beats_written_r));
        assert (dut.beat_last[0] == beat_ends_burst(beats_written_r, split));
        assert (dut.beat_region[0] == cfg.base);
        assert (8'(dut.beat_start[0]) == burst_start(burst_of(beats_written_r, split), split));
        assert (8'(dut.beat_len[0]) == burst_len(burst_of(beats_written_r, split), split));
      end
      if (words_assembled != '0) begin
        assert (dut.cut_region[0] == cfg.base);
        assert (8'(dut.cut_split[0]) == split);
        assert (8'(dut.cut_start[0]) == burst_start(cut_burst, split));
        assert (8'(dut.cut_end[0]) == burst_start(cut_burst + 1'b1, split));
      end

      // beat buffer and complete bursts
      assert (dut.wr_ptr[0] == beats_written_r[RING_W-1:0]);
      assert (dut.ring_start[0] == RING_W'(burst_start(bursts_cut_r, split)));
      assert (bursts_cut_r == burst_of(beats_written_r, split));
      assert (beats_written_r <= beats_read_r + 8'(RING_BEATS));
      assert (dut.desc_cnt[0] <= 3'(DESC_DEPTH));
      assert (bursts_loaded_r + 8'(dut.desc_cnt[0]) == bursts_cut_r);
      assert (dut.desc_tail[0] - dut.desc_head[0] == dut.desc_cnt[0][DESC_PTR_W-1:0]);
      for (int j = 0; j < DESC_DEPTH; j++) begin
        if (j < 32'(dut.desc_cnt[0])) begin
          assert (dut.desc_region[0][DESC_PTR_W'(dut.desc_head[0]+j)] == cfg.base);
          assert (8'(dut.desc_start[0][DESC_PTR_W'(dut.desc_head[0]+j)]) == burst_start(
              bursts_loaded_r + 8'(j), split
          ));
          assert (8'(dut.desc_len[0][DESC_PTR_W'(dut.desc_head[0]+j)]) == burst_len(
              bursts_loaded_r + 8'(j), split
          ));
          assert (dut.desc_ring[0][DESC_PTR_W'(dut.desc_head[0]+j)] == RING_W'(burst_start(
              bursts_loaded_r + 8'(j), split
          )));
        end
      end
      if (dut.all_cut)
        assert (!dut.pending[0] && !dut.active[0] && !dut.p1[0] && !dut.p2[0]
            && !dut.beat_valid[0] && dut.desc_cnt[0] == '0);

      // address channel and accepted bursts
      assert (dut.issued <= 4'(DMA_OUTSTANDING));
      assert (bursts_answered_r + 8'(dut.issued) == bursts_loaded_r);
      assert (bursts_accepted_r + 8'(awvalid) == bursts_loaded_r);
      if (awvalid) begin
        assert (awaddr == cfg.base + (AXI_ADDR_W'(burst_start(aw_burst, split)) << DMA_ALIGN_W));
        assert (awlen == burst_len(aw_burst, split) - 1'b1);
        assert (8'(dut.aw_len) == burst_len(aw_burst, split));
        assert (dut.aw_ring == RING_W'(burst_start(aw_burst, split)));
        assert (dut.aw_stream == 1'b0);
      end
      assert (dut.acc_w_cnt <= 4'(DMA_OUTSTANDING));
      assert (bursts_popped_r + 8'(dut.acc_w_cnt) == bursts_accepted_r);
      assert (dut.acc_tail - dut.acc_w_head == dut.acc_w_cnt[ISSUE_PTR_W-1:0]);
      for (int j = 0; j < DMA_OUTSTANDING; j++) begin
        if (j < 32'(dut.acc_w_cnt)) begin
          assert (dut.acc_addr[ISSUE_PTR_W'(dut.acc_w_head + j)] == cfg.base
              + (AXI_ADDR_W'(burst_start(
              bursts_popped_r + 8'(j), split
          )) << DMA_ALIGN_W));
          assert (8'(dut.acc_len[ISSUE_PTR_W'(dut.acc_w_head+j)]) == burst_len(
              bursts_popped_r + 8'(j), split
          ));
          assert (dut.acc_ring[ISSUE_PTR_W'(dut.acc_w_head+j)] == RING_W'(burst_start(
              bursts_popped_r + 8'(j), split
          )));
          assert (dut.acc_stream[ISSUE_PTR_W'(dut.acc_w_head+j)] == 1'b0);
        end
      end

      // W reader and output queue
      if (dut.wcur_valid) begin
        assert (bursts_popped_r != '0);
        assert (beats_read_r >= burst_start(cur_burst, split));
        assert (beats_read_r < burst_start(cur_burst + 1'b1, split));
        assert (dut.wcur_ptr == beats_read_r[RING_W-1:0]);
        assert (8'(dut.wcur_left) == burst_start(cur_burst + 1'b1, split) - beats_read_r);
        assert (dut.wcur_stream == 1'b0);
      end else begin
        assert (beats_read_r == burst_start(bursts_popped_r, split));
      end
      assert (32'(dut.wq_cnt) + 32'(dut.inflight) <= 3);
      assert (beats_read_r == beats_sent_r + 8'(dut.wq_cnt) + 8'(dut.inflight));
      assert (dut.wq_tail - dut.wq_head == dut.wq_cnt);
      assert (wvalid == (dut.wq_cnt != '0));
      if (dut.inflight) begin
        assert (dut.inflight_last == beat_ends_burst(in_flight_beat, split));
        if (in_flight_beat == track_beat) assert (dut.buf_rdata == track_beat_data);
      end
      for (int j = 0; j < WQ_SLOTS; j++) begin
        if (j < 32'(dut.wq_cnt)) begin
          assert (dut.wq_last[WQ_PTR_W'(dut.wq_head+j)] == beat_ends_burst(
              beats_sent_r + 8'(j), split
          ));
          if (beats_sent_r + 8'(j) == track_beat)
            assert (dut.wq_data[WQ_PTR_W'(dut.wq_head+j)] == track_beat_data);
        end
      end
      if (beats_written_r > track_beat && beats_read_r <= track_beat)
        assert (dut.ram_track_data == track_beat_data);

      // bursts as the slave sees them
      assert (bursts_sent_r <= bursts_popped_r);
      assert (bursts_answered_r <= bursts_sent_r);
      assert (aw_count - wlast_count == 16'(bursts_accepted_r - bursts_sent_r));
      assert (wlast_count - b_count == 16'(bursts_sent_r - bursts_answered_r));
      assert (u_track.aw_tail_r - u_track.w_head_r == 4'(bursts_accepted_r - bursts_sent_r));
      assert (beats_sent_r == burst_start(bursts_sent_r, split) + burst_beat);
      if (bursts_sent_r == bursts_accepted_r)
        assert (burst_beat == '0);
        else assert (burst_beat < burst_len(bursts_sent_r, split));
      for (int j = 0; j < 8; j++) begin
        if (8'(j) < bursts_accepted_r - bursts_sent_r) begin
          assert (u_track.aw_addr_r[4'(u_track.w_head_r+j)] == cfg.base + (AXI_ADDR_W'(burst_start(
              bursts_sent_r + 8'(j), split
          )) << DMA_ALIGN_W));
          assert (u_track.aw_len_r[4'(u_track.w_head_r+j)] == burst_len(
              bursts_sent_r + 8'(j), split
          ) - 1'b1);
        end
      end
      assert (track_writes_r == ((beats_sent_r > track_beat) ? 2'd1 : 2'd0));

      // faults, and a readout at rest between captures
      if (dut.stop) assert (dut.fault);
      if (dut.ovr_pend) assert (dut.fault);
      if (dut.fault) assert (dut.fault_err != DMA_OK);
      if (dut.state != S_COPY) begin
        assert (!awvalid && dut.issued == '0 && dut.acc_w_cnt == '0);
        assert (!dut.wcur_valid && !dut.inflight && dut.wq_cnt == '0);
        assert (bursts_answered_r == bursts_loaded_r);
        assert (bursts_sent_r == bursts_loaded_r);
        assert (beats_read_r == beats_sent_r);
      end
      if (capture_end && status.err == DMA_OK && mask) assert (beats_sent_r == 8'(CH_BEATS));
    end
  end

`endif

  // Reachability
`ifndef CLM_DMA_END_COVER
  always_comb begin
    if (!init_r) begin
      cover (track_hit);
      cover (w_hs && wlast && burst_beat != '0);
    end
  end
`else
  // One capture with nothing stalled
  // The arm, the captured line's last coarse shot and the bank's readable
  // flag come at fixed cycles, and banks, memory and responses never wait or
  // fail, so that the cover search has little to choose over 120 cycles. The
  // base puts a 4 KB boundary 8 beats into the region.
  logic [7:0] cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else if (cycle_r != '1) begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  always_comb begin
    if (!init_r) begin
      assume (i_arm == (cycle_r == 8'd1));
      assume (i_cfg.mask == '1);
      assume (i_cfg.base == 32'h0000_0F80);
      assume (i_shot.fire == (cycle_r == 8'd3));
      assume (i_shot.phase.coarse && i_shot.phase.last && !i_shot.phase.parity);
      assume (i_readable == ((cycle_r >= 8'd5) ? '1 : '0));
      assume (i_gnt == '1);
      assume (i_awready && i_wready);
      assume (i_bvalid == (wlast_count != b_count));
      assume (i_bresp == 2'b00);
      cover (capture_end && status.err == DMA_OK && mask && track_writes_r == 2'd1);
    end
  end
`endif

endmodule
