// Histogram readout against abstract bank ports and an abstract AXI slave
//
// Reset is held in the first cycle only. Banks grant at will and return
// data two cycles after the grant, a fixed function of channel and word, and
// a bank is lost exactly when its readable flag falls. The slave takes AW and
// W at will and answers a burst any time after its last beat, OKAY or error.
// One word, free but constant, has its writes counted.
module clm_dma_proof
  import clm_pkg::*;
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

  // Bank word of a channel, distinct for every channel and word
  function automatic logic [WORD_W-1:0] word_of(logic [CH_W-1:0] ch, logic [CH_ADDR_W-1:0] word);
    return {8'hA5, 8'(ch), 8'(word), 8'h3C, 8'(ch) ^ 8'h5A, 8'(word) ^ 8'hC3, 16'hF00D};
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
  dma_status_t                                   status;
  logic                                          irq_event;
  logic        [      NUM_CH-1:0]                rd_req;
  logic                                          rd_bank;
  logic        [      NUM_CH-1:0][CH_ADDR_W-1:0] rd_addr;
  logic        [      NUM_CH-1:0]                rd_gnt;
  logic        [      NUM_CH-1:0]                rd_valid;
  logic        [      NUM_CH-1:0][   WORD_W-1:0] rd_data;
  logic        [      NUM_CH-1:0][          1:0] bank_lost;
  logic                                          awvalid;
  logic        [  AXI_ADDR_W-1:0]                awaddr;
  logic        [             7:0]                awlen;
  logic        [             2:0]                awsize;
  logic        [             1:0]                awburst;
  logic        [             3:0]                awcache;
  logic        [             2:0]                awprot;
  logic                                          wvalid;
  logic        [  AXI_DATA_W-1:0]                wdata;
  logic        [AXI_DATA_W/8-1:0]                wstrb;
  logic                                          wlast;
  logic                                          bready;

  clm_dma u_dut (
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
      .i_bresp        (i_bresp)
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
    pipe_word_r <= rd_addr;
    word_r      <= pipe_word_r;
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
  dma_cfg_t cfg_r;

  assign arm_taken   = i_rst_n && i_arm && !status.busy;
  assign capture_end = !init_r && irq_event;

  always_ff @(posedge i_clk) begin
    if (arm_taken) cfg_r <= i_cfg;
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

  // Tracked word
  // The tracked channel and word have no reset and hold themselves, so they
  // are free in the initial state and constant after it.
  logic [      CH_W-1:0] track_chan_r;
  logic [ CH_ADDR_W-1:0] track_word_r;
  logic [AXI_ADDR_W-1:0] track_addr;
  logic [           1:0] track_writes_r;
  logic                  track_hit;
  logic [    WORD_W-1:0] track_data;

  always_ff @(posedge i_clk) begin
    track_chan_r <= track_chan_r;
    track_word_r <= track_word_r;
  end

  always_comb begin
    assume (32'(track_word_r) < CH_WORDS);
    assume (32'(track_chan_r) < NUM_CH);
  end

  assign track_addr = cfg_r.base + AXI_ADDR_W'(track_chan_r) * REGION_BYTES
      + (AXI_ADDR_W'(track_word_r) << 3);
  assign track_hit = w_hs && (w_addr == {track_addr[AXI_ADDR_W-1:DMA_ALIGN_W], 4'h0});
  assign track_data = track_word_r[0] ? wdata[AXI_DATA_W-1:WORD_W] : wdata[WORD_W-1:0];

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
  logic [AXI_ADDR_W-1:0] w_word;
  logic                  w_inside;

  assign w_offset = w_addr - cfg_r.base;

  always_comb begin
    w_chan   = '0;
    w_word   = '0;
    w_inside = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (w_offset >= AXI_ADDR_W'(c * REGION_BYTES) && w_offset < AXI_ADDR_W'((c + 1) * REGION_BYTES))
      begin
        w_chan   = CH_W'(c);
        w_word   = (w_offset - AXI_ADDR_W'(c * REGION_BYTES)) >> 3;
        w_inside = 1'b1;
      end
    end
  end

  // Properties
  always_comb begin
    if (!init_r) begin
      // every beat lands in a masked region, with that region's two words
      if (w_hs) assert (w_inside && cfg_r.mask[w_chan]);
      if (w_hs && w_inside)
        assert (wdata == {word_of(
            w_chan, CH_ADDR_W'(w_word + 1)
        ), word_of(
            w_chan, CH_ADDR_W'(w_word)
        )});
      if (w_hs) assert (wstrb == '1);

      // the tracked word is written at most once a capture, with its data
      assert (track_writes_r <= 2'd1);
      if (track_hit) assert (track_data == word_of(track_chan_r, track_word_r));

      // WLAST closes each burst at its length, never before its AW
      if (w_hs) assert (aw_count != wlast_count);
      if (w_hs) assert (wlast == (burst_beat == head_awlen));

      // at the end every issued burst has sent all its beats, and an OK
      // capture has written the tracked word of a masked channel
      if (capture_end) assert (wlast_count == aw_count);
      if (capture_end && status.err == DMA_OK && cfg_r.mask[track_chan_r])
        assert (track_writes_r == 2'd1);
    end
  end

  // Reachability
  always_comb begin
    if (!init_r) begin
      cover (track_hit);
      cover (w_hs && wlast && burst_beat != '0);
    end
  end

endmodule
