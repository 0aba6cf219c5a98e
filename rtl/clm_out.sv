// Record output. Lane results are written into a two-line buffer at the slot
// {parity, channel, echo}, and a read pointer walks the slots in order, so the
// stream leaves in channel order however the lanes interleave. A small queue
// behind the buffer's registered read keeps the stream free of bubbles.
module clm_out
  import clm_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_port_rst_n,
    input  logic      [LANES-1:0]        i_res_valid,
    input  lane_res_t [LANES-1:0]        i_res,
    output logic                         o_credit,
    output logic                         o_line_written,
    output logic                         o_line_sent,
    output logic                         o_tvalid,
    input  logic                         i_tready,
    output logic [BEAT_W-1:0]            o_tdata,
    output logic                         o_tlast
);

  localparam int unsigned SLOT_W = (FIFO_BEATS > 1) ? $clog2(FIFO_BEATS) : 1;
  localparam int unsigned LINE_CNT_W = $clog2(LINE_BEATS + 1);
  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned SKID_PTR_W = 2;
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_PTR_W = 2;

  typedef struct packed {
    logic parity;
    logic [SLOT_W-1:0] slot;
    beat_t beat;
  } entry_t;

  // Packing and slot of each lane result
  entry_t [LANES-1:0] lane_entry;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_entry[lane].parity         = i_res[lane].parity;
      lane_entry[lane].slot           = SLOT_W'((i_res[lane].parity ? LINE_BEATS : 0)
                                                + i_res[lane].chan * ZONES + i_res[lane].echo);
      lane_entry[lane].beat.chan      = 5'(i_res[lane].chan);
      lane_entry[lane].beat.echo      = i_res[lane].echo;
      lane_entry[lane].beat.valid     = i_res[lane].valid;
      lane_entry[lane].beat.saturated = i_res[lane].saturated;
      lane_entry[lane].beat.reserved  = 1'b0;
      lane_entry[lane].beat.range     = i_res[lane].range;
      lane_entry[lane].beat.intensity = i_res[lane].intensity;
      lane_entry[lane].beat.width     = i_res[lane].width;
      lane_entry[lane].beat.conf      = i_res[lane].conf;
    end
  end

  // Per-lane skid buffers
  entry_t [LANES-1:0][SKID_DEPTH-1:0] skid_r;
  logic   [LANES-1:0][SKID_PTR_W-1:0] skid_wr_r;
  logic   [LANES-1:0][SKID_PTR_W-1:0] skid_rd_r;
  logic   [LANES-1:0][  SKID_PTR_W:0] skid_cnt_r;
  logic   [LANES-1:0]                 skid_pop;
  logic   [LANES-1:0]                 skid_nonempty;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_res_valid[lane]) begin
        skid_r[lane][skid_wr_r[lane]] <= lane_entry[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_wr_r  <= '0;
      skid_rd_r  <= '0;
      skid_cnt_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        skid_wr_r[lane]  <= skid_wr_r[lane] + SKID_PTR_W'(i_res_valid[lane]);
        skid_rd_r[lane]  <= skid_rd_r[lane] + SKID_PTR_W'(skid_pop[lane]);
        skid_cnt_r[lane] <= skid_cnt_r[lane] + (SKID_PTR_W + 1)'(i_res_valid[lane])
                            - (SKID_PTR_W + 1)'(skid_pop[lane]);
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_nonempty
    assign skid_nonempty[lane] = (skid_cnt_r[lane] != '0);
  end

  // Write port arbitration, round robin when both lanes wait
  logic   turn_r;
  logic   grant;
  entry_t wr_entry;
  logic   wr_en;

  assign grant = (skid_nonempty == 2'b11) ? turn_r : skid_nonempty[1];
  assign wr_en = |skid_nonempty;
  assign wr_entry = skid_r[grant][skid_rd_r[grant]];

  always_comb begin
    skid_pop        = '0;
    skid_pop[grant] = wr_en;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= 1'b0;
    end else if (skid_nonempty == 2'b11) begin
      turn_r <= ~turn_r;
    end
  end

  // Slot flags and line completion
  logic [FIFO_BEATS-1:0] written_r;
  logic [FIFO_BEATS-1:0] written_nxt;
  logic [1:0][LINE_CNT_W-1:0] line_cnt_r;
  logic line_written_r;
  logic [SLOT_W-1:0] rd_slot_r;
  logic issue;

  always_comb begin
    written_nxt = written_r;
    if (issue) begin
      written_nxt[rd_slot_r] = 1'b0;
    end
    if (wr_en) begin
      written_nxt[wr_entry.slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r      <= '0;
      line_cnt_r     <= '0;
      line_written_r <= 1'b0;
    end else begin
      written_r      <= written_nxt;
      line_written_r <= 1'b0;
      if (wr_en) begin
        if (line_cnt_r[wr_entry.parity] == LINE_CNT_W'(LINE_BEATS - 1)) begin
          line_cnt_r[wr_entry.parity] <= '0;
          line_written_r              <= 1'b1;
        end else begin
          line_cnt_r[wr_entry.parity] <= line_cnt_r[wr_entry.parity] + 1'b1;
        end
      end
    end
  end

  assign o_line_written = line_written_r;

  // Two-line buffer
  logic [BEAT_W-1:0] rd_data;

  clm_ram_1r1w #(
      .DEPTH(FIFO_BEATS),
      .WIDTH(BEAT_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (wr_en),
      .i_waddr(wr_entry.slot),
      .i_wdata(wr_entry.beat),
      .i_re   (issue),
      .i_raddr(rd_slot_r),
      .o_rdata(rd_data)
  );

  // Read in slot order
  logic [QUEUE_PTR_W-1:0] queue_cnt_r;
  logic                   inflight_r;
  logic                   inflight_last_r;
  logic                   rd_last;

  assign issue = written_r[rd_slot_r]
      && (32'(queue_cnt_r) + 32'(inflight_r) < QUEUE_DEPTH);
  assign rd_last = (rd_slot_r == SLOT_W'(LINE_BEATS - 1)) || (rd_slot_r == SLOT_W'(FIFO_BEATS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_slot_r       <= '0;
      inflight_r      <= 1'b0;
      inflight_last_r <= 1'b0;
    end else begin
      inflight_r      <= issue;
      inflight_last_r <= rd_last;
      if (issue) begin
        rd_slot_r <= (rd_slot_r == SLOT_W'(FIFO_BEATS - 1)) ? '0 : rd_slot_r + 1'b1;
      end
    end
  end

  // Output queue, its head drives the stream
  logic [QUEUE_DEPTH-1:0][BEAT_W-1:0] queue_data_r;
  logic [QUEUE_DEPTH-1:0]             queue_last_r;
  logic [QUEUE_PTR_W-1:0]             queue_head_r;
  logic [QUEUE_PTR_W-1:0]             queue_tail_r;
  logic [QUEUE_PTR_W-1:0]             queue_cnt_nxt;
  logic                               tvalid_r;
  logic                               pop;
  logic [1:0]                         head_echo;

  assign pop = tvalid_r & i_tready;
  assign queue_cnt_nxt = queue_cnt_r + QUEUE_PTR_W'(inflight_r) - QUEUE_PTR_W'(pop);

  always_ff @(posedge i_clk) begin
    if (inflight_r) begin
      queue_data_r[queue_tail_r] <= rd_data;
      queue_last_r[queue_tail_r] <= inflight_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      queue_head_r <= '0;
      queue_tail_r <= '0;
      queue_cnt_r  <= '0;
      tvalid_r     <= 1'b0;
    end else begin
      queue_cnt_r <= queue_cnt_nxt;
      tvalid_r    <= (queue_cnt_nxt != '0);
      if (inflight_r) begin
        queue_tail_r <= (queue_tail_r == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : queue_tail_r + 1'b1;
      end
      if (pop) begin
        queue_head_r <= (queue_head_r == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : queue_head_r + 1'b1;
      end
    end
  end

  assign o_tvalid  = tvalid_r;
  assign o_tdata   = queue_data_r[queue_head_r];
  assign o_tlast   = queue_last_r[queue_head_r];
  assign head_echo = o_tdata[BEAT_W-6-:2];

  // Record and line returns
  logic credit_r;
  logic line_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r    <= 1'b0;
      line_sent_r <= 1'b0;
    end else begin
      credit_r    <= pop && (head_echo == 2'(ZONES - 1));
      line_sent_r <= pop && o_tlast;
    end
  end

  assign o_credit    = credit_r;
  assign o_line_sent = line_sent_r;

  // Assertions
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_sva
    a_skid_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_res_valid[lane] |-> (32'(skid_cnt_r[lane]) < SKID_DEPTH) || skid_pop[lane]);
    a_res_chan :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_res_valid[lane] |-> (32'(i_res[lane].chan) < NUM_CH) && (32'(i_res[lane].echo) < ZONES));
    a_res_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_res_valid[lane] |-> (i_res[lane].chan[0] == lane[0]) || (NUM_CH == 1));
  end

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> !written_r[wr_entry.slot]);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      inflight_r |-> (32'(queue_cnt_r) < QUEUE_DEPTH) || pop);
  a_tvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable(o_tdata) && $stable(o_tlast));

endmodule
