// Burst buffer and AXI4 address and data channels of the histogram readout.
// Each stream's beats go into its own half of a 64-beat buffer, and a burst
// joins its stream's queue once its last beat is written, so AW offers only
// bursts whose data is all held. W sends the accepted bursts in AW order, and
// at most 8 bursts wait for their response.
module clm_dma_burst
  import clm_pkg::*;
  import clm_dma_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_port_rst_n,
    input  logic                                    i_arm,
    input  logic                                    i_copy,
    input  logic                                    i_stop,
    input  logic                                    i_idle,
    // beats of each stream
    input  logic [     STREAMS-1:0]                 i_beat_valid,
    input  logic [     STREAMS-1:0]                 i_beat_wait,
    input  logic [     STREAMS-1:0][AXI_DATA_W-1:0] i_beat_data,
    input  logic [     STREAMS-1:0]                 i_beat_last,
    input  logic [     STREAMS-1:0][AXI_ADDR_W-1:0] i_beat_region,
    input  logic [     STREAMS-1:0][     OFF_W-1:0] i_beat_start,
    input  logic [     STREAMS-1:0][     LEN_W-1:0] i_beat_len,
    output logic [     STREAMS-1:0]                 o_write,
    output logic [     STREAMS-1:0]                 o_freed,
    // bursts for the response stage
    input  logic                                    i_b_hs,
    output logic                                    o_all_cut,
    output logic                                    o_drained,
    output logic [  AXI_ADDR_W-1:0]                 o_b_addr,
    // AXI4 write address and data
    output logic                                    o_awvalid,
    input  logic                                    i_awready,
    output logic [  AXI_ADDR_W-1:0]                 o_awaddr,
    output logic [             7:0]                 o_awlen,
    output logic [             2:0]                 o_awsize,
    output logic [             1:0]                 o_awburst,
    output logic [             3:0]                 o_awcache,
    output logic [             2:0]                 o_awprot,
    output logic                                    o_wvalid,
    input  logic                                    i_wready,
    output logic [  AXI_DATA_W-1:0]                 o_wdata,
    output logic [AXI_DATA_W/8-1:0]                 o_wstrb,
    output logic                                    o_wlast
);

  localparam int unsigned RING_W = $clog2(RING_BEATS);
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
  localparam logic [2:0] AXSIZE = 3'($clog2(BEAT_BYTES));

  // Buffer writes, one beat a cycle
  // A stream makes a beat at most every other cycle, so a beat that loses
  // the port goes in the next cycle, before its stream has another.
  logic                              write_sel;
  logic                              buf_we;
  logic [BUF_ADDR_W-1:0]             buf_waddr;
  logic [   STREAMS-1:0][RING_W-1:0] wr_ptr_r;
  logic [   STREAMS-1:0][RING_W-1:0] ring_start_r;
  logic [   STREAMS-1:0]             write;

  assign write_sel = i_beat_valid[1] && (!i_beat_valid[0] || (i_beat_wait[1] && !i_beat_wait[0]));
  assign buf_we    = |i_beat_valid;
  assign buf_waddr = {write_sel, wr_ptr_r[write_sel]};

  always_comb begin
    write = '0;
    write[write_sel] = buf_we;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_arm) begin
      wr_ptr_r     <= '0;
      ring_start_r <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (write[s]) begin
          wr_ptr_r[s] <= wr_ptr_r[s] + 1'b1;
          if (i_beat_last[s]) ring_start_r[s] <= wr_ptr_r[s] + 1'b1;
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
      desc_push[s] = write[s] && i_beat_last[s];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (desc_push[s]) begin
        desc_region_r[s][desc_tail_r[s]] <= i_beat_region[s];
        desc_start_r[s][desc_tail_r[s]]  <= i_beat_start[s];
        desc_len_r[s][desc_tail_r[s]]    <= i_beat_len[s];
        desc_ring_r[s][desc_tail_r[s]]   <= ring_start_r[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_arm) begin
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
    if (!i_rst_n || i_arm) begin
      all_cut_r <= 1'b0;
    end else begin
      all_cut_r <= i_idle && (desc_cnt_r == '0);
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

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      desc_ready[s] = (desc_cnt_r[s] != '0);
    end
  end

  assign pick = desc_ready[1] && (!desc_ready[0] || !aw_last_pick_r);
  assign aw_load = i_copy && !i_stop && (|desc_ready) && (!awvalid_r || i_awready)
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
      issued_r <= issued_r + ISSUE_W'(aw_load) - ISSUE_W'(i_b_hs);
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
      if (i_b_hs) acc_b_head_r <= acc_b_head_r + 1'b1;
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
    o_freed = '0;
    o_freed[wcur_stream_r] = buf_re;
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
      .i_wdata(i_beat_data[write_sel]),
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

  assign o_wvalid  = wvalid_r;
  assign o_wdata   = wq_data_r[wq_head_r];
  assign o_wlast   = wq_last_r[wq_head_r];
  assign o_wstrb   = '1;

  // Stage outputs
  assign o_write   = write;
  assign o_all_cut = all_cut_r;
  assign o_drained = (issued_r == ISSUE_W'(i_b_hs)) && !aw_load;
  assign o_b_addr  = acc_addr_r[acc_b_head_r];

  // Checks
  logic [    STREAMS-1:0][15:0] beats_written_r;
  logic [    STREAMS-1:0][15:0] beats_offered_r;
  logic [        LEN_W:0]       w_beat_r;
  logic [ISSUE_PTR_W-1:0]       w_burst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_arm) begin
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
  else $error("clm_dma_burst: AW changed before it was accepted");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wlast
  ))
  else $error("clm_dma_burst: W changed before it was accepted");

  a_page :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_awvalid |-> 32'(o_awaddr[11:DMA_ALIGN_W]) + 32'(o_awlen) < PAGE_BEATS)
  else $error("clm_dma_burst: burst at 0x%08h crosses 4 KB", o_awaddr);

  a_burst_len :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) o_awvalid |-> 32'(o_awlen) < DMA_BURST_MAX)
  else $error("clm_dma_burst: burst longer than %0d beats", DMA_BURST_MAX);

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      w_hs |-> (o_wlast == (32'(w_beat_r) + 1 == 32'(acc_len_r[w_burst_r]))))
  else $error("clm_dma_burst: WLAST not on the last beat of its burst");

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) 32'(issued_r) <= DMA_OUTSTANDING)
  else $error("clm_dma_burst: %0d bursts outstanding", issued_r);

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) i_b_hs |-> (issued_r != '0) && !(awvalid_r && issued_r == 1))
  else $error("clm_dma_burst: write response without an accepted burst");

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) buf_re |-> wcur_valid_r)
  else $error("clm_dma_burst: W read without an accepted burst");

  a_aw_data :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      aw_load |-> beats_offered_r[pick] + 16'(desc_len_r[pick][desc_head_r[pick]]) <= beats_written_r[pick])
  else $error("clm_dma_burst: burst offered before its data is buffered");

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_sva
    a_desc_room :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        desc_push[s] |-> (32'(desc_cnt_r[s]) < DESC_DEPTH) || desc_pop[s])
    else $error("clm_dma_burst: burst queue of stream %0d overflows", s);
  end

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      inflight_r && !w_hs |-> 32'(wq_cnt_r) < WQ_DEPTH)
  else $error("clm_dma_burst: W queue over its depth");

endmodule
