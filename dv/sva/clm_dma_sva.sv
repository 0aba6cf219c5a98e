// Every word of every masked pixel of the captured mode written once, at its
// address, with the word read from its bank
module clm_dma_sva
  import clm_pkg::*;
(
    input logic                                          i_clk,
    input logic                                          i_port_rst_n,
    input dma_cfg_t                                      i_cfg,
    input logic                                          i_arm,
    input dma_status_t                                   i_status,
    input logic                                          i_irq_event,
    input shot_t                                         i_shot,
    input logic        [    NUM_CH-1:0][BANK_ADDR_W-1:0] i_rd_addr,
    input logic        [    NUM_CH-1:0]                  i_rd_gnt,
    input logic        [    NUM_CH-1:0]                  i_rd_valid,
    input logic        [    NUM_CH-1:0][     WORD_W-1:0] i_rd_data,
    input logic                                          i_awvalid,
    input logic                                          i_awready,
    input logic        [AXI_ADDR_W-1:0]                  i_awaddr,
    input logic        [           7:0]                  i_awlen,
    input logic                                          i_wvalid,
    input logic                                          i_wready,
    input logic        [AXI_DATA_W-1:0]                  i_wdata,
    input logic                                          i_wlast,
    input logic                                          i_bvalid,
    input logic                                          i_bready
);

  localparam int unsigned REGION_BYTES = DMA_CH_BYTES;
  localparam int unsigned REGION_BEATS = DMA_CH_BYTES / (AXI_DATA_W / 8);

  // Capture settings
  logic     arm_taken;
  dma_cfg_t cfg_r;

  assign arm_taken = i_arm && !i_status.busy;

  always_ff @(posedge i_clk) begin
    if (arm_taken) cfg_r <= i_cfg;
  end

  // Rows of the captured line, from its last coarse shot, 0 until it fires
  logic [2:0] rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n || arm_taken) begin
      rows_r <= '0;
    end else if (i_status.busy && rows_r == '0 && i_shot.fire && i_shot.phase.coarse &&
                 i_shot.phase.last && (!i_shot.phase.flash || 32'(i_shot.phase.row) == ROWS - 1))
    begin
      rows_r <= (i_shot.phase.flash && ROWS > 1) ? 3'(ROWS) : 3'd1;
    end
  end

  // Bank words as read, two cycles after their grant, by row and word
  logic [NUM_CH-1:0][BANK_ADDR_W-1:0] addr_p1_r;
  logic [NUM_CH-1:0][BANK_ADDR_W-1:0] addr_p2_r;
  logic [WORD_W-1:0]                  read_word_r[ROWS][NUM_CH][CH_WORDS];

  always_ff @(posedge i_clk) begin
    addr_p1_r <= i_rd_addr;
    addr_p2_r <= addr_p1_r;
    for (int c = 0; c < NUM_CH; c++) begin
      int row;
      int word;
      row  = 32'(addr_p2_r[c]) >> CH_ADDR_W;
      word = 32'(addr_p2_r[c]) % (1 << CH_ADDR_W);
      if (i_rd_valid[c] && word < CH_WORDS && row < ROWS) read_word_r[row][c][word] <= i_rd_data[c];
    end
  end

  // Bursts in AW order, and the address of each W beat
  logic                  w_hs;
  logic [AXI_ADDR_W-1:0] w_addr;
  logic [           7:0] burst_beat;
  logic [           7:0] head_awlen;
  logic [          31:0] aw_count;
  logic [          31:0] wlast_count;
  logic [          31:0] b_count;

  clm_dma_track u_track (
      .i_clk        (i_clk),
      .i_rst_n      (i_port_rst_n),
      .i_awvalid    (i_awvalid),
      .i_awready    (i_awready),
      .i_awaddr     (i_awaddr),
      .i_awlen      (i_awlen),
      .i_wvalid     (i_wvalid),
      .i_wready     (i_wready),
      .i_wlast      (i_wlast),
      .i_bvalid     (i_bvalid),
      .i_bready     (i_bready),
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

  // Pixel, region and beat of each W beat
  logic [AXI_ADDR_W-1:0] w_offset;
  logic [      CH_W-1:0] w_chan;
  int                    w_row;
  logic [AXI_ADDR_W-1:0] w_beat;
  logic                  w_inside;
  logic [    WORD_W-1:0] w_low;
  logic [    WORD_W-1:0] w_high;

  assign w_offset = w_addr - cfg_r.base;

  always_comb begin
    w_chan   = '0;
    w_row    = 0;
    w_beat   = '0;
    w_inside = 1'b0;
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        int p;
        p = r * NUM_CH + c;
        if (r < 32'(rows_r) && w_offset >= AXI_ADDR_W'(p * REGION_BYTES) &&
            w_offset < AXI_ADDR_W'((p + 1) * REGION_BYTES)) begin
          w_chan   = CH_W'(c);
          w_row    = r;
          w_beat   = (w_offset - AXI_ADDR_W'(p * REGION_BYTES)) >> DMA_ALIGN_W;
          w_inside = 1'b1;
        end
      end
    end
    w_low  = read_word_r[w_row][w_chan][2*w_beat];
    w_high = read_word_r[w_row][w_chan][2*w_beat+1];
  end

  // Beats written in this capture
  logic [ROWS-1:0][NUM_CH-1:0][REGION_BEATS-1:0] written_r;
  logic                                          all_written;

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n || arm_taken) begin
      written_r <= '0;
    end else if (w_hs && w_inside) begin
      written_r[w_row][w_chan][w_beat] <= 1'b1;
    end
  end

  always_comb begin
    all_written = 1'b1;
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (r < 32'(rows_r) && cfg_r.mask[c] && written_r[r][c] != '1) all_written = 1'b0;
      end
    end
    if (rows_r == '0 && cfg_r.mask != '0) all_written = 1'b0;
  end

  // Checks
  a_w_inside :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) w_hs |-> w_inside && cfg_r.mask[w_chan])
  else $error("clm_dma_sva: W beat at 0x%08h outside the masked regions", w_addr);

  a_w_once :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      w_hs && w_inside |-> !written_r[w_row][w_chan][w_beat])
  else $error("clm_dma_sva: W beat at 0x%08h written twice", w_addr);

  a_w_data :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      w_hs && w_inside |-> i_wdata == {w_high, w_low})
  else $error("clm_dma_sva: W beat at 0x%08h does not hold its bank words", w_addr);

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) w_hs |-> aw_count != wlast_count)
  else $error("clm_dma_sva: W beat without an accepted burst");

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) w_hs |-> i_wlast == (burst_beat == head_awlen))
  else $error("clm_dma_sva: WLAST not on the last beat of its burst");

  a_end_drained :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) i_irq_event |-> wlast_count == aw_count)
  else $error("clm_dma_sva: capture ended with %0d bursts short of data", aw_count - wlast_count);

  a_end_responded :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) i_irq_event |-> b_count == aw_count)
  else $error("clm_dma_sva: capture ended with %0d bursts unanswered", aw_count - b_count);

  a_end_complete :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_irq_event && i_status.err == DMA_OK |-> all_written)
  else $error("clm_dma_sva: capture ended OK with masked words unwritten");

endmodule

bind clm_dma clm_dma_sva u_dma_sva (
    .i_clk       (i_clk),
    .i_port_rst_n(i_port_rst_n),
    .i_cfg       (i_cfg),
    .i_arm       (i_arm),
    .i_status    (o_status),
    .i_irq_event (o_irq_event),
    .i_shot      (i_shot),
    .i_rd_addr   (o_rd_addr),
    .i_rd_gnt    (i_rd_gnt),
    .i_rd_valid  (i_rd_valid),
    .i_rd_data   (i_rd_data),
    .i_awvalid   (o_awvalid),
    .i_awready   (i_awready),
    .i_awaddr    (o_awaddr),
    .i_awlen     (o_awlen),
    .i_wvalid    (o_wvalid),
    .i_wready    (i_wready),
    .i_wdata     (o_wdata),
    .i_wlast     (o_wlast),
    .i_bvalid    (i_bvalid),
    .i_bready    (o_bready)
);
