// Histogram readout. After an arm, the next line whose last coarse shot fires
// is captured, in the mode and bank parity of that shot. Two streams each copy
// one masked pixel at a time, a channel in line mode and a row of a channel in
// flash mode, from its idle coarse bank, pair the words into 128-bit beats
// and cut them into bursts in their own half of a 64-beat buffer. A burst
// goes out on AW only once all its beats are buffered, and its W beats follow
// in AW order.
module clm_dma
  import clm_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_port_rst_n,
    input  dma_cfg_t                                        i_cfg,
    input  logic                                            i_arm,
    output dma_status_t                                     o_status,
    output logic                                            o_irq_event,
    input  shot_t                                           i_shot,
    // coarse bank read ports
    output logic        [      NUM_CH-1:0]                  o_rd_req,
    output logic                                            o_rd_bank,
    output logic        [      NUM_CH-1:0][BANK_ADDR_W-1:0] o_rd_addr,
    input  logic        [      NUM_CH-1:0]                  i_rd_gnt,
    input  logic        [      NUM_CH-1:0]                  i_rd_valid,
    input  logic        [      NUM_CH-1:0][     WORD_W-1:0] i_rd_data,
    input  logic        [      NUM_CH-1:0][            1:0] i_bank_readable,
    input  logic        [      NUM_CH-1:0][            1:0] i_bank_lost,
    // AXI4 write master
    output logic                                            o_awvalid,
    input  logic                                            i_awready,
    output logic        [  AXI_ADDR_W-1:0]                  o_awaddr,
    output logic        [             7:0]                  o_awlen,
    output logic        [             2:0]                  o_awsize,
    output logic        [             1:0]                  o_awburst,
    output logic        [             3:0]                  o_awcache,
    output logic        [             2:0]                  o_awprot,
    output logic                                            o_wvalid,
    input  logic                                            i_wready,
    output logic        [  AXI_DATA_W-1:0]                  o_wdata,
    output logic        [AXI_DATA_W/8-1:0]                  o_wstrb,
    output logic                                            o_wlast,
    input  logic                                            i_bvalid,
    output logic                                            o_bready,
    input  logic        [             1:0]                  i_bresp
);

  localparam int unsigned STREAMS = 2;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned CH_BEATS = DMA_CH_BYTES / BEAT_BYTES;
  localparam int unsigned OFF_W = $clog2(CH_BEATS + 1);
  localparam int unsigned LEN_W = $clog2(DMA_BURST_MAX + 1);
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);
  localparam int unsigned RING_BEATS = 2 * DMA_BURST_MAX;
  localparam int unsigned RING_W = $clog2(RING_BEATS);
  localparam int unsigned RING_WORDS = 2 * RING_BEATS;
  localparam int unsigned ROOM_W = $clog2(RING_WORDS + 1);
  localparam int unsigned BUF_ADDR_W = RING_W + 1;
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned DESC_PTR_W = 2;
  localparam int unsigned ISSUE_W = $clog2(DMA_OUTSTANDING + 1);
  localparam int unsigned ISSUE_PTR_W = $clog2(DMA_OUTSTANDING);
  localparam int unsigned WQ_DEPTH = 3;
  localparam int unsigned WQ_PTR_W = 2;
  // The queue holds three beats, and its storage spans the whole pointer
  // range so that the pointers wrap by themselves
  localparam int unsigned WQ_SLOTS = 1 << WQ_PTR_W;
  localparam int unsigned SETTLE = 4;
  localparam logic [CH_ADDR_W-1:0] LAST_WORD = CH_ADDR_W'(CH_WORDS - 1);
  localparam logic [2:0] AXSIZE = 3'($clog2(BEAT_BYTES));

  function automatic logic [CH_W-1:0] lowest(logic [NUM_CH-1:0] bits);
    lowest = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (bits[c]) lowest = CH_W'(c);
    end
  endfunction

  // Lowest row that holds a set bit, rows in pixel order
  function automatic logic [ROW_W-1:0] lowest_row(logic [ROWS-1:0][NUM_CH-1:0] bits);
    lowest_row = '0;
    for (int r = ROWS - 1; r >= 0; r--) begin
      if (bits[r] != '0) lowest_row = ROW_W'(r);
    end
  endfunction

  // Channel of a pointer
  // The pointers only ever hold channels below NUM_CH, but a read past the
  // end of a channel array is undefined in a netlist, so a larger value
  // reads the last channel. The bound folds away when NUM_CH is a power of
  // two, and the one-channel build reads channel 0.
  function automatic logic [CH_W-1:0] chan(logic [CH_W-1:0] ch);
    return (NUM_CH > 1 && 32'(ch) < NUM_CH) ? ch : CH_W'(NUM_CH - 1);
  endfunction

  // Byte offset of a pixel region, 768 * (row * NUM_CH + c)
  function automatic logic [AXI_ADDR_W-1:0] region_offset(logic [ROW_W-1:0] row,
                                                          logic [CH_W-1:0] ch);
    logic [AXI_ADDR_W-1:0] pixel;
    pixel = AXI_ADDR_W'(row) * AXI_ADDR_W'(NUM_CH) + AXI_ADDR_W'(chan(ch));
    return (pixel << 9) + (pixel << 8);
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
  logic     capture_end;
  logic     stop_r;
  logic     stop_now;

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
          if (capture_end) begin
            state_r <= S_IDLE;
          end else if (line_shot) begin
            state_r  <= S_COPY;
            parity_r <= i_shot.phase.parity;
            flash_r  <= i_shot.phase.flash && (ROWS > 1);
          end
        end
        default: if (capture_end) state_r <= S_IDLE;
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

  assign can_take = (state_r == S_COPY) && !stop_r && next_valid_r && (settle_r == 3'(SETTLE))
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
  logic [STREAMS-1:0]                 freed;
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
      credit_nxt[s] = credit_r[s] - ROOM_W'(gnt[s]) + (freed[s] ? ROOM_W'(2) : '0);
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
        req_r[s] <= active_nxt[s] && (credit_nxt[s] != '0) && !stop_now;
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
  logic [STREAMS-1:0]                 write;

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
        beat_valid_r[s] <= (p2_r[s] && word_p2_r[s][0]) || (beat_valid_r[s] && !write[s]);
        beat_wait_r[s]  <= beat_valid_r[s] && !write[s];
      end
    end
  end

  // Buffer writes, one beat a cycle
  // A stream makes a beat at most every other cycle, so a beat that loses
  // the port goes in the next cycle, before its stream has another.
  logic                              write_sel;
  logic                              buf_we;
  logic [BUF_ADDR_W-1:0]             buf_waddr;
  logic [   STREAMS-1:0][RING_W-1:0] wr_ptr_r;
  logic [   STREAMS-1:0][RING_W-1:0] ring_start_r;

  assign write_sel = beat_valid_r[1] && (!beat_valid_r[0] || (beat_wait_r[1] && !beat_wait_r[0]));
  assign buf_we    = |beat_valid_r;
  assign buf_waddr = {write_sel, wr_ptr_r[write_sel]};

  always_comb begin
    write = '0;
    write[write_sel] = buf_we;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || arm) begin
      wr_ptr_r     <= '0;
      ring_start_r <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (write[s]) begin
          wr_ptr_r[s] <= wr_ptr_r[s] + 1'b1;
          if (beat_last_r[s]) ring_start_r[s] <= wr_ptr_r[s] + 1'b1;
        end
      end
    end
  end

  // Complete bursts of each stream, waiting for AW
  logic [STREAMS-1:0][DESC_DEPTH-1:0][AXI_ADDR_W-1:0] desc_region_r;
  logic [STREAMS-1:0][DESC_DEPTH-1:0][     OFF_W-1:0] desc_start_r;
  logic [STREAMS-1:0][DESC_DEPTH-1:0][     LEN_W-1:0] desc_len_r;
  logic [STREAMS-1:0][DESC_DEPTH-1:0][    RING_W-1:0] desc_ring_r;
  logic [STREAMS-1:0][DESC_PTR_W-1:0]                 desc_head_r;
  logic [STREAMS-1:0][DESC_PTR_W-1:0]                 desc_tail_r;
  logic [STREAMS-1:0][  DESC_PTR_W:0]                 desc_cnt_r;
  logic [STREAMS-1:0]                                 desc_push;
  logic [STREAMS-1:0]                                 desc_pop;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      desc_push[s] = write[s] && beat_last_r[s];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (desc_push[s]) begin
        desc_region_r[s][desc_tail_r[s]] <= beat_region_r[s];
        desc_start_r[s][desc_tail_r[s]]  <= beat_start_r[s];
        desc_len_r[s][desc_tail_r[s]]    <= beat_len_r[s];
        desc_ring_r[s][desc_tail_r[s]]   <= ring_start_r[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || arm) begin
      desc_head_r <= '0;
      desc_tail_r <= '0;
      desc_cnt_r  <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (desc_push[s]) desc_tail_r[s] <= desc_tail_r[s] + 1'b1;
        if (desc_pop[s]) desc_head_r[s] <= desc_head_r[s] + 1'b1;
        desc_cnt_r[s] <= desc_cnt_r[s] + (DESC_PTR_W + 1)'(desc_push[s]) - (DESC_PTR_W + 1)'(desc_pop[s]);
      end
    end
  end

  // Everything taken has been cut into bursts and handed to AW
  logic all_cut_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || arm) begin
      all_cut_r <= 1'b0;
    end else begin
      all_cut_r <= (pending_r == '0) && (active_r == '0) && (p1_r == '0) && (p2_r == '0)
          && (beat_valid_r == '0) && (desc_cnt_r == '0);
    end
  end

  // Address channel
  logic                  awvalid_r;
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic [           7:0] awlen_r;
  logic                  aw_stream_r;
  logic [    RING_W-1:0] aw_ring_r;
  logic [     LEN_W-1:0] aw_len_r;
  logic                  aw_last_pick_r;
  logic [   ISSUE_W-1:0] issued_r;
  logic [   STREAMS-1:0] desc_ready;
  logic                  pick;
  logic                  aw_load;
  logic                  aw_hs;
  logic                  b_hs;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      desc_ready[s] = (desc_cnt_r[s] != '0);
    end
  end

  assign pick = desc_ready[1] && (!desc_ready[0] || !aw_last_pick_r);
  assign aw_load = (state_r == S_COPY) && !stop_now && (|desc_ready) && (!awvalid_r || i_awready)
      && (issued_r < ISSUE_W'(DMA_OUTSTANDING));
  assign aw_hs = awvalid_r && i_awready;

  always_comb begin
    desc_pop = '0;
    desc_pop[pick] = aw_load;
  end

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      awvalid_r <= 1'b0;
    end else if (aw_load) begin
      awvalid_r <= 1'b1;
    end else if (aw_hs) begin
      awvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      awaddr_r <= desc_region_r[pick][desc_head_r[pick]]
          + (AXI_ADDR_W'(desc_start_r[pick][desc_head_r[pick]]) << DMA_ALIGN_W);
      awlen_r <= 8'(desc_len_r[pick][desc_head_r[pick]] - 1'b1);
      aw_stream_r <= pick;
      aw_ring_r <= desc_ring_r[pick][desc_head_r[pick]];
      aw_len_r <= desc_len_r[pick][desc_head_r[pick]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_last_pick_r <= 1'b0;
      issued_r       <= '0;
    end else begin
      if (aw_load) aw_last_pick_r <= pick;
      issued_r <= issued_r + ISSUE_W'(aw_load) - ISSUE_W'(b_hs);
    end
  end

  assign o_awvalid = awvalid_r;
  assign o_awaddr  = awaddr_r;
  assign o_awlen   = awlen_r;
  assign o_awsize  = AXSIZE;
  assign o_awburst = 2'b01;
  assign o_awcache = 4'b0000;
  assign o_awprot  = 3'b000;

  // Accepted bursts, read by W in order and retired by B in order
  logic [DMA_OUTSTANDING-1:0][AXI_ADDR_W-1:0] acc_addr_r;
  logic [DMA_OUTSTANDING-1:0]                 acc_stream_r;
  logic [DMA_OUTSTANDING-1:0][    RING_W-1:0] acc_ring_r;
  logic [DMA_OUTSTANDING-1:0][     LEN_W-1:0] acc_len_r;
  logic [    ISSUE_PTR_W-1:0]                 acc_tail_r;
  logic [    ISSUE_PTR_W-1:0]                 acc_w_head_r;
  logic [    ISSUE_PTR_W-1:0]                 acc_b_head_r;
  logic [        ISSUE_W-1:0]                 acc_w_cnt_r;
  logic                                       w_pop;

  always_ff @(posedge i_clk) begin
    if (aw_hs) begin
      acc_addr_r[acc_tail_r]   <= awaddr_r;
      acc_stream_r[acc_tail_r] <= aw_stream_r;
      acc_ring_r[acc_tail_r]   <= aw_ring_r;
      acc_len_r[acc_tail_r]    <= aw_len_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_tail_r   <= '0;
      acc_w_head_r <= '0;
      acc_b_head_r <= '0;
      acc_w_cnt_r  <= '0;
    end else begin
      if (aw_hs) acc_tail_r <= acc_tail_r + 1'b1;
      if (w_pop) acc_w_head_r <= acc_w_head_r + 1'b1;
      if (b_hs) acc_b_head_r <= acc_b_head_r + 1'b1;
      acc_w_cnt_r <= acc_w_cnt_r + ISSUE_W'(aw_hs) - ISSUE_W'(w_pop);
    end
  end

  // Data channel
  logic                  wcur_valid_r;
  logic                  wcur_stream_r;
  logic [    RING_W-1:0] wcur_ptr_r;
  logic [     LEN_W-1:0] wcur_left_r;
  logic [  WQ_PTR_W-1:0] wq_cnt_r;
  logic                  inflight_r;
  logic                  inflight_last_r;
  logic                  buf_re;
  logic                  rd_last;
  logic [BUF_ADDR_W-1:0] buf_raddr;
  logic [AXI_DATA_W-1:0] buf_rdata;

  assign buf_re    = wcur_valid_r && (32'(wq_cnt_r) + 32'(inflight_r) < WQ_DEPTH);
  assign rd_last   = (wcur_left_r == LEN_W'(1));
  assign buf_raddr = {wcur_stream_r, wcur_ptr_r};
  assign w_pop     = (acc_w_cnt_r != '0) && (!wcur_valid_r || (buf_re && rd_last));

  always_comb begin
    freed = '0;
    freed[wcur_stream_r] = buf_re;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wcur_valid_r    <= 1'b0;
      inflight_r      <= 1'b0;
      inflight_last_r <= 1'b0;
    end else begin
      inflight_r      <= buf_re;
      inflight_last_r <= buf_re && rd_last;
      if (w_pop) begin
        wcur_valid_r <= 1'b1;
      end else if (buf_re && rd_last) begin
        wcur_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_pop) begin
      wcur_stream_r <= acc_stream_r[acc_w_head_r];
      wcur_ptr_r    <= acc_ring_r[acc_w_head_r];
      wcur_left_r   <= acc_len_r[acc_w_head_r];
    end else if (buf_re) begin
      wcur_ptr_r  <= wcur_ptr_r + 1'b1;
      wcur_left_r <= wcur_left_r - 1'b1;
    end
  end

  clm_ram_1r1w #(
      .DEPTH(STREAMS * RING_BEATS),
      .WIDTH(AXI_DATA_W)
  ) u_buf (
      .i_clk  (i_clk),
      .i_we   (buf_we),
      .i_waddr(buf_waddr),
      .i_wdata(beat_data_r[write_sel]),
      .i_re   (buf_re),
      .i_raddr(buf_raddr),
      .o_rdata(buf_rdata)
  );

  // Output queue, its head drives W
  logic [WQ_SLOTS-1:0][AXI_DATA_W-1:0] wq_data_r;
  logic [WQ_SLOTS-1:0]                 wq_last_r;
  logic [WQ_PTR_W-1:0]                 wq_head_r;
  logic [WQ_PTR_W-1:0]                 wq_tail_r;
  logic [WQ_PTR_W-1:0]                 wq_cnt_nxt;
  logic                                wvalid_r;
  logic                                w_hs;

  assign w_hs       = wvalid_r && i_wready;
  assign wq_cnt_nxt = wq_cnt_r + WQ_PTR_W'(inflight_r) - WQ_PTR_W'(w_hs);

  always_ff @(posedge i_clk) begin
    if (inflight_r) begin
      wq_data_r[wq_tail_r] <= buf_rdata;
      wq_last_r[wq_tail_r] <= inflight_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      wq_head_r <= '0;
      wq_tail_r <= '0;
      wq_cnt_r  <= '0;
      wvalid_r  <= 1'b0;
    end else begin
      wq_cnt_r <= wq_cnt_nxt;
      wvalid_r <= (wq_cnt_nxt != '0);
      if (inflight_r) begin
        wq_tail_r <= wq_tail_r + 1'b1;
      end
      if (w_hs) begin
        wq_head_r <= wq_head_r + 1'b1;
      end
    end
  end

  assign o_wvalid = wvalid_r;
  assign o_wdata  = wq_data_r[wq_head_r];
  assign o_wlast  = wq_last_r[wq_head_r];
  assign o_wstrb  = '1;

  // Response channel
  logic bready_r;

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      bready_r <= 1'b0;
    end else begin
      bready_r <= 1'b1;
    end
  end

  assign o_bready = bready_r;
  assign b_hs     = i_bvalid && bready_r;

  // Faults
  // The first fault decides the status, an error response before an overrun
  // of the same cycle. The overrun address is added up in the next cycle, so
  // the capture cannot end in the cycle of the overrun itself.
  logic                      err_now;
  logic                      ovr_now;
  logic                      fault_now;
  logic                      fault_r;
  logic                      ovr_pend_r;
  dma_err_e                  fault_err_r;
  dma_err_e                  resp_err;
  logic     [AXI_ADDR_W-1:0] fault_addr_r;
  logic     [AXI_ADDR_W-1:0] ovr_offset_r;
  logic     [AXI_ADDR_W-1:0] ovr_addr;
  logic     [AXI_ADDR_W-1:0] fault_addr;

  assign err_now    = (state_r == S_COPY) && b_hs && i_bresp[1];
  assign ovr_now    = |lost_hit;
  assign fault_now  = (err_now || ovr_now) && !fault_r;
  assign stop_now   = stop_r || err_now || ovr_now;
  assign resp_err   = i_bresp[0] ? DMA_DECERR : DMA_SLVERR;
  assign ovr_addr   = cfg_r.base + ovr_offset_r;
  assign fault_addr = ovr_pend_r ? ovr_addr : fault_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || arm) begin
      stop_r     <= 1'b0;
      fault_r    <= 1'b0;
      ovr_pend_r <= 1'b0;
    end else begin
      stop_r     <= stop_now;
      ovr_pend_r <= fault_now && !err_now;
      if (fault_now) fault_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fault_now) begin
      fault_err_r  <= err_now ? resp_err : DMA_OVERRUN;
      fault_addr_r <= acc_addr_r[acc_b_head_r];
      ovr_offset_r <= region_offset('0, lowest(lost_hit));
    end else if (ovr_pend_r) begin
      fault_addr_r <= ovr_addr;
    end
  end

  // Capture end and status
  logic        drained;
  dma_status_t status_r;
  logic        irq_event_r;

  assign drained = (issued_r == ISSUE_W'(b_hs)) && !aw_load;
  assign capture_end = ((state_r == S_WAIT) && (cfg_r.mask == '0))
      || ((state_r == S_COPY) && (all_cut_r || stop_now) && !(fault_now && !err_now) && drained);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r    <= '0;
      irq_event_r <= 1'b0;
    end else begin
      irq_event_r <= capture_end;
      if (arm) begin
        status_r <= '{busy: 1'b1, done: 1'b0, err: DMA_OK, addr: '0};
      end else if (capture_end) begin
        status_r.busy <= 1'b0;
        status_r.done <= 1'b1;
        if (fault_r) begin
          status_r.err  <= fault_err_r;
          status_r.addr <= fault_addr;
        end else if (err_now) begin
          status_r.err  <= resp_err;
          status_r.addr <= acc_addr_r[acc_b_head_r];
        end
      end
    end
  end

  assign o_status    = status_r;
  assign o_irq_event = irq_event_r;

  logic unused_ok;
  assign unused_ok = ^{i_shot.sub, i_shot.phase.first};

  // Checks
  logic [    STREAMS-1:0][15:0] beats_written_r;
  logic [    STREAMS-1:0][15:0] beats_offered_r;
  logic [        LEN_W:0]       w_beat_r;
  logic [ISSUE_PTR_W-1:0]       w_burst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || arm) begin
      beats_written_r <= '0;
      beats_offered_r <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (write[s]) beats_written_r[s] <= beats_written_r[s] + 1'b1;
      end
      if (aw_load)
        beats_offered_r[pick] <= beats_offered_r[pick] + 16'(desc_len_r[pick][desc_head_r[pick]]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r  <= '0;
      w_burst_r <= '0;
    end else if (w_hs) begin
      w_beat_r <= o_wlast ? '0 : w_beat_r + 1'b1;
      if (o_wlast) w_burst_r <= w_burst_r + 1'b1;
    end
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ))
  else $error("clm_dma: AW changed before it was accepted");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wlast
  ))
  else $error("clm_dma: W changed before it was accepted");

  a_page :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_awvalid |-> 32'(o_awaddr[11:DMA_ALIGN_W]) + 32'(o_awlen) < PAGE_BEATS)
  else $error("clm_dma: burst at 0x%08h crosses 4 KB", o_awaddr);

  a_burst_len :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) o_awvalid |-> 32'(o_awlen) < DMA_BURST_MAX)
  else $error("clm_dma: burst longer than %0d beats", DMA_BURST_MAX);

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      w_hs |-> (o_wlast == (32'(w_beat_r) + 1 == 32'(acc_len_r[w_burst_r]))))
  else $error("clm_dma: WLAST not on the last beat of its burst");

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) 32'(issued_r) <= DMA_OUTSTANDING)
  else $error("clm_dma: %0d bursts outstanding", issued_r);

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) b_hs |-> (issued_r != '0) && !(awvalid_r && issued_r == 1))
  else $error("clm_dma: write response without an accepted burst");

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) buf_re |-> wcur_valid_r)
  else $error("clm_dma: W read without an accepted burst");

  a_aw_data :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      aw_load |-> beats_offered_r[pick] + 16'(desc_len_r[pick][desc_head_r[pick]]) <= beats_written_r[pick])
  else $error("clm_dma: burst offered before its data is buffered");

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_sva
    a_desc_room :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        desc_push[s] |-> (32'(desc_cnt_r[s]) < DESC_DEPTH) || desc_pop[s])
    else $error("clm_dma: burst queue of stream %0d overflows", s);

    a_beat_room :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        p2_r[s] && word_p2_r[s][0] |-> !beat_valid_r[s] || write[s])
    else $error("clm_dma: beat of stream %0d overwritten", s);

    a_credit :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n) 32'(credit_r[s]) <= RING_WORDS)
    else $error("clm_dma: buffer credit of stream %0d above its room", s);

    a_rd_valid :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n) p2_r[s] |-> i_rd_valid[ch_p2_r[s]])
    else $error("clm_dma: read data of stream %0d missing", s);
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_row_sva
    a_row_in_mode :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        req_r[s] |-> (flash_r ? 32'(row_r[s]) < ROWS : row_r[s] == '0))
    else $error("clm_dma: stream %0d reads row %0d outside the captured mode", s, row_r[s]);
  end

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      inflight_r && !w_hs |-> 32'(wq_cnt_r) < WQ_DEPTH)
  else $error("clm_dma: W queue over its depth");

  if (NUM_CH > 1) begin : g_pair_sva
    a_streams_apart :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        req_r[0] && req_r[1] |-> ch_r[0] != ch_r[1])
    else $error("clm_dma: both streams on one channel");
  end

endmodule
