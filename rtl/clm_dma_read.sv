// Channel reads of the histogram readout. After an arm, the next line whose
// last coarse shot fires is captured, in the mode and bank parity of that
// shot. Two streams each copy one masked pixel at a time from its idle coarse
// bank, pair its words into 128-bit beats and mark where each burst ends.
module clm_dma_read
  import clm_pkg::*;
  import clm_dma_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_port_rst_n,
    input  dma_cfg_t                                   i_cfg,
    input  logic                                       i_arm,
    input  shot_t                                      i_shot,
    input  logic                                       i_capture_end,
    input  logic                                       i_stop,
    input  logic                                       i_stopped,
    output logic                                       o_arm,
    output logic                                       o_copy,
    output logic                                       o_empty,
    output logic     [AXI_ADDR_W-1:0]                  o_base,
    output logic     [    NUM_CH-1:0]                  o_lost,
    output logic                                       o_idle,
    // coarse bank read ports
    output logic     [    NUM_CH-1:0]                  o_rd_req,
    output logic                                       o_rd_bank,
    output logic     [    NUM_CH-1:0][BANK_ADDR_W-1:0] o_rd_addr,
    input  logic     [    NUM_CH-1:0]                  i_rd_gnt,
    input  logic     [    NUM_CH-1:0]                  i_rd_valid,
    input  logic     [    NUM_CH-1:0][     WORD_W-1:0] i_rd_data,
    input  logic     [    NUM_CH-1:0][            1:0] i_bank_readable,
    input  logic     [    NUM_CH-1:0][            1:0] i_bank_lost,
    // beats of each stream, taken by the burst buffer
    output logic     [   STREAMS-1:0]                  o_beat_valid,
    output logic     [   STREAMS-1:0]                  o_beat_wait,
    output logic     [   STREAMS-1:0][ AXI_DATA_W-1:0] o_beat_data,
    output logic     [   STREAMS-1:0]                  o_beat_last,
    output logic     [   STREAMS-1:0][ AXI_ADDR_W-1:0] o_beat_region,
    output logic     [   STREAMS-1:0][      OFF_W-1:0] o_beat_start,
    output logic     [   STREAMS-1:0][      LEN_W-1:0] o_beat_len,
    input  logic     [   STREAMS-1:0]                  i_write,
    input  logic     [   STREAMS-1:0]                  i_freed
);

  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);
  localparam int unsigned ROOM_W = $clog2(RING_WORDS + 1);
  localparam int unsigned SETTLE = 4;
  localparam logic [CH_ADDR_W-1:0] LAST_WORD = CH_ADDR_W'(CH_WORDS - 1);

  // Lowest row that holds a set bit, rows in pixel order
  function automatic logic [ROW_W-1:0] lowest_row(logic [ROWS-1:0][NUM_CH-1:0] bits);
    lowest_row = '0;
    for (int r = ROWS - 1; r >= 0; r--) begin
      if (bits[r] != '0) lowest_row = ROW_W'(r);
    end
  endfunction

  // Bank address of a word of a row region
  function automatic logic [BANK_ADDR_W-1:0] bank_addr(logic [ROW_W-1:0] row,
                                                       logic [CH_ADDR_W-1:0] word);
    return BANK_ADDR_W'({row, word});
  endfunction

  // End of the burst that starts at a given beat of a region
  function automatic logic [OFF_W-1:0] burst_end(logic [OFF_W-1:0] start, logic [OFF_W-1:0] split);
    logic [OFF_W:0] limit;
    logic [OFF_W:0] full;
    limit = (start < split) ? {1'b0, split} : (OFF_W + 1)'(CH_BEATS);
    full  = {1'b0, start} + (OFF_W + 1)'(DMA_BURST_MAX);
    return OFF_W'((full < limit) ? full : limit);
  endfunction

  // Capture control
  typedef enum logic [1:0] {
    S_IDLE,
    S_WAIT,
    S_COPY
  } state_e;

  state_e   state_r;
  dma_cfg_t cfg_r;
  logic     parity_r;
  logic     flash_r;
  logic     arm;
  logic     line_shot;

  assign arm = i_arm && (state_r == S_IDLE);
  assign line_shot = i_shot.fire && i_shot.phase.coarse && i_shot.phase.last &&
      (!i_shot.phase.flash || i_shot.phase.row == ROW_W'(ROWS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= S_IDLE;
      parity_r <= 1'b0;
      flash_r  <= 1'b0;
    end else begin
      case (state_r)
        S_IDLE:  if (arm) state_r <= S_WAIT;
        S_WAIT: begin
          if (i_capture_end) begin
            state_r <= S_IDLE;
          end else if (line_shot) begin
            state_r  <= S_COPY;
            parity_r <= i_shot.phase.parity;
            flash_r  <= i_shot.phase.flash && (ROWS > 1);
          end
        end
        default: if (i_capture_end) state_r <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (arm) begin
      cfg_r <= i_cfg;
    end
  end

  // Banks of the captured line
  // A bank that is still readable from two lines back can show when the line
  // is chosen, so a channel waits for a rising edge of its flag.
  logic [NUM_CH-1:0][1:0] readable_prev_r;
  logic [NUM_CH-1:0]      ready_r;
  logic [NUM_CH-1:0]      read_r;
  logic [NUM_CH-1:0]      rising;
  logic [NUM_CH-1:0]      lost_hit;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      rising[c] = i_bank_readable[c][parity_r] && !readable_prev_r[c][parity_r];
      lost_hit[c] = (state_r == S_COPY) && i_bank_lost[c][parity_r] && cfg_r.mask[c] && ready_r[c]
          && !read_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    readable_prev_r <= i_bank_readable;
  end

  // Pixel allocation
  // The lowest untaken pixel and its region are worked out over a few cycles
  // after every take, and a stream takes it only once they settle. Every
  // row of the mask is pending from the arm, and the rows above row 0 are
  // dropped when the captured line turns out to be a line-mode line.
  logic [      ROWS-1:0][NUM_CH-1:0] pending_r;
  logic [     ROW_W-1:0]             next_row_r;
  logic [      CH_W-1:0]             next_ch_r;
  logic [   STREAMS-1:0]             ch_busy;
  logic                              next_valid_r;
  logic [AXI_ADDR_W-1:0]             next_offset_r;
  logic [AXI_ADDR_W-1:0]             next_region_r;
  logic [     OFF_W-1:0]             next_split_r;
  logic [           2:0]             settle_r;
  logic                              can_take;
  logic [   STREAMS-1:0]             take;
  logic [      PAGE_W:0]             to_page;

  assign can_take = (state_r == S_COPY) && !i_stopped && next_valid_r && (settle_r == 3'(SETTLE))
      && ready_r[chan(
      next_ch_r
  )];

  assign to_page = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(next_region_r[11:DMA_ALIGN_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= '0;
      next_valid_r <= 1'b0;
      settle_r     <= '0;
    end else if (arm) begin
      pending_r    <= {ROWS{i_cfg.mask}};
      next_valid_r <= 1'b0;
      settle_r     <= '0;
    end else begin
      next_valid_r <= (pending_r != '0);
      if (state_r == S_WAIT && line_shot && !(i_shot.phase.flash && ROWS > 1)) begin
        for (int r = 1; r < ROWS; r++) pending_r[r] <= '0;
      end
      if (|take) begin
        pending_r[next_row_r][chan(next_ch_r)] <= 1'b0;
        settle_r <= '0;
      end else if (settle_r != 3'(SETTLE)) begin
        settle_r <= settle_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    next_row_r    <= lowest_row(pending_r);
    next_ch_r     <= lowest(pending_r[lowest_row(pending_r)]);
    next_offset_r <= region_offset(next_row_r, next_ch_r);
    next_region_r <= cfg_r.base + next_offset_r;
    next_split_r  <= (to_page < (PAGE_W + 1)'(CH_BEATS)) ? OFF_W'(to_page) : OFF_W'(CH_BEATS);
  end

  // Read streams
  logic [STREAMS-1:0]                 active_r;
  logic [STREAMS-1:0]                 req_r;
  logic [STREAMS-1:0][      CH_W-1:0] ch_r;
  logic [STREAMS-1:0][     ROW_W-1:0] row_r;
  logic [STREAMS-1:0][ CH_ADDR_W-1:0] word_r;
  logic [STREAMS-1:0][    ROOM_W-1:0] credit_r;
  logic [STREAMS-1:0][AXI_ADDR_W-1:0] region_r;
  logic [STREAMS-1:0][     OFF_W-1:0] split_r;
  logic [STREAMS-1:0]                 gnt;
  logic [STREAMS-1:0]                 last_gnt;
  logic [STREAMS-1:0]                 active_nxt;
  logic [STREAMS-1:0][    ROOM_W-1:0] credit_nxt;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      gnt[s]      = req_r[s] && i_rd_gnt[chan(ch_r[s])];
      last_gnt[s] = gnt[s] && (word_r[s] == LAST_WORD);
    end
    // In flash mode the next pixel can sit on the channel that the other
    // stream still reads, whose bank has one read port
    ch_busy[0] = active_r[1] && !last_gnt[1] && (ch_r[1] == next_ch_r);
    ch_busy[1] = active_r[0] && !last_gnt[0] && (ch_r[0] == next_ch_r);
    take[0] = can_take && (!active_r[0] || last_gnt[0]) && !ch_busy[0];
    take[1] = can_take && (!active_r[1] || last_gnt[1]) && !ch_busy[1] && !take[0];
    for (int s = 0; s < STREAMS; s++) begin
      active_nxt[s] = take[s] || (active_r[s] && !last_gnt[s]);
      credit_nxt[s] = credit_r[s] - ROOM_W'(gnt[s]) + (i_freed[s] ? ROOM_W'(2) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || arm) begin
      active_r <= '0;
      req_r    <= '0;
      word_r   <= '0;
      credit_r <= {STREAMS{ROOM_W'(RING_WORDS)}};
    end else begin
      active_r <= active_nxt;
      credit_r <= credit_nxt;
      for (int s = 0; s < STREAMS; s++) begin
        req_r[s] <= active_nxt[s] && (credit_nxt[s] != '0) && !i_stop;
        if (take[s]) begin
          word_r[s] <= '0;
        end else if (gnt[s]) begin
          word_r[s] <= word_r[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (take[s]) begin
        ch_r[s]     <= next_ch_r;
        row_r[s]    <= next_row_r;
        region_r[s] <= next_region_r;
        split_r[s]  <= next_split_r;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      o_rd_req[c] = (req_r[0] && ch_r[0] == CH_W'(c)) || (req_r[1] && ch_r[1] == CH_W'(c));
      o_rd_addr[c] = (active_r[1] && ch_r[1] == CH_W'(c)) ? bank_addr(row_r[1], word_r[1]) :
          bank_addr(row_r[0], word_r[0]);
    end
  end

  assign o_rd_bank = parity_r;

  logic [ROW_W-1:0] last_row;

  assign last_row = flash_r ? ROW_W'(ROWS - 1) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || arm) begin
      read_r  <= '0;
      ready_r <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (last_gnt[s]) begin
          if (row_r[s] == last_row) read_r[ch_r[s]] <= 1'b1;
        end
      end
      if (state_r == S_COPY) begin
        ready_r <= ready_r | rising;
      end
    end
  end

  // Read data, two cycles after the grant, then selected by channel
  logic [STREAMS-1:0]                p1_r;
  logic [STREAMS-1:0]                p2_r;
  logic [STREAMS-1:0][     CH_W-1:0] ch_p1_r;
  logic [STREAMS-1:0][     CH_W-1:0] ch_p2_r;
  logic [STREAMS-1:0][CH_ADDR_W-1:0] word_p1_r;
  logic [STREAMS-1:0][CH_ADDR_W-1:0] word_p2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || arm) begin
      p1_r <= '0;
      p2_r <= '0;
    end else begin
      p1_r <= gnt;
      p2_r <= p1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ch_p1_r   <= ch_r;
    ch_p2_r   <= ch_p1_r;
    word_p1_r <= word_r;
    word_p2_r <= word_p1_r;
  end

  // Beat assembly and burst cutting
  // Even words wait for their odd partner. Each beat leaves with the burst it
  // belongs to, and the cutter moves on when a burst's last beat passes.
  logic [STREAMS-1:0][    WORD_W-1:0] low_r;
  logic [STREAMS-1:0]                 beat_valid_r;
  logic [STREAMS-1:0]                 beat_wait_r;
  logic [STREAMS-1:0][AXI_DATA_W-1:0] beat_data_r;
  logic [STREAMS-1:0]                 beat_last_r;
  logic [STREAMS-1:0][AXI_ADDR_W-1:0] beat_region_r;
  logic [STREAMS-1:0][     OFF_W-1:0] beat_start_r;
  logic [STREAMS-1:0][     LEN_W-1:0] beat_len_r;
  logic [STREAMS-1:0][AXI_ADDR_W-1:0] cut_region_r;
  logic [STREAMS-1:0][     OFF_W-1:0] cut_start_r;
  logic [STREAMS-1:0][     OFF_W-1:0] cut_end_r;
  logic [STREAMS-1:0][     OFF_W-1:0] cut_split_r;
  logic [STREAMS-1:0][    WORD_W-1:0] rd_word;
  logic [STREAMS-1:0][     OFF_W-1:0] rd_beat;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      rd_word[s] = i_rd_data[chan(ch_p2_r[s])];
      rd_beat[s] = OFF_W'(word_p2_r[s] >> 1);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (p2_r[s] && !word_p2_r[s][0]) begin
        low_r[s] <= rd_word[s];
        if (word_p2_r[s] == '0) begin
          cut_region_r[s] <= region_r[s];
          cut_start_r[s]  <= '0;
          cut_end_r[s]    <= burst_end('0, split_r[s]);
          cut_split_r[s]  <= split_r[s];
        end
      end
      if (p2_r[s] && word_p2_r[s][0]) begin
        beat_data_r[s]   <= {rd_word[s], low_r[s]};
        beat_last_r[s]   <= (rd_beat[s] + 1'b1 == cut_end_r[s]);
        beat_region_r[s] <= cut_region_r[s];
        beat_start_r[s]  <= cut_start_r[s];
        beat_len_r[s]    <= LEN_W'(cut_end_r[s] - cut_start_r[s]);
        if (rd_beat[s] + 1'b1 == cut_end_r[s]) begin
          cut_start_r[s] <= cut_end_r[s];
          cut_end_r[s]   <= burst_end(cut_end_r[s], cut_split_r[s]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || arm) begin
      beat_valid_r <= '0;
      beat_wait_r  <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        beat_valid_r[s] <= (p2_r[s] && word_p2_r[s][0]) || (beat_valid_r[s] && !i_write[s]);
        beat_wait_r[s]  <= beat_valid_r[s] && !i_write[s];
      end
    end
  end

  // Stage outputs
  assign o_arm = arm;
  assign o_copy = (state_r == S_COPY);
  assign o_empty = (state_r == S_WAIT) && (cfg_r.mask == '0);
  assign o_base = cfg_r.base;
  assign o_lost = lost_hit;
  assign o_idle  = (pending_r == '0) && (active_r == '0) && (p1_r == '0) && (p2_r == '0)
      && (beat_valid_r == '0);

  assign o_beat_valid = beat_valid_r;
  assign o_beat_wait = beat_wait_r;
  assign o_beat_data = beat_data_r;
  assign o_beat_last = beat_last_r;
  assign o_beat_region = beat_region_r;
  assign o_beat_start = beat_start_r;
  assign o_beat_len = beat_len_r;

  logic unused_ok;
  assign unused_ok = ^{i_shot.sub, i_shot.phase.first};

  // Checks
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_sva
    a_beat_room :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        p2_r[s] && word_p2_r[s][0] |-> !beat_valid_r[s] || i_write[s])
    else $error("clm_dma_read: beat of stream %0d overwritten", s);

    a_credit :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n) 32'(credit_r[s]) <= RING_WORDS)
    else $error("clm_dma_read: buffer credit of stream %0d above its room", s);

    a_rd_valid :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n) p2_r[s] |-> i_rd_valid[ch_p2_r[s]])
    else $error("clm_dma_read: read data of stream %0d missing", s);
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_row_sva
    a_row_in_mode :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        req_r[s] |-> (flash_r ? 32'(row_r[s]) < ROWS : row_r[s] == '0))
    else $error("clm_dma_read: stream %0d reads row %0d outside the captured mode", s, row_r[s]);
  end

  if (NUM_CH > 1) begin : g_pair_sva
    a_streams_apart :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        req_r[0] && req_r[1] |-> ch_r[0] != ch_r[1])
    else $error("clm_dma_read: both streams on one channel");
  end

endmodule
