// Histogram readout, in three stages. clm_dma_read captures the chosen line
// and reads two pixels at a time into beats, clm_dma_burst buffers the beats
// and issues them as AXI4 bursts, and clm_dma_resp takes the responses and
// keeps the status.
module clm_dma
  import clm_pkg::*;
  import clm_dma_pkg::*;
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

  // Stage links
  logic                                  arm;
  logic                                  copy;
  logic                                  empty;
  logic [AXI_ADDR_W-1:0]                 base;
  logic [    NUM_CH-1:0]                 lost;
  logic                                  idle;
  logic [   STREAMS-1:0]                 beat_valid;
  logic [   STREAMS-1:0]                 beat_wait;
  logic [   STREAMS-1:0][AXI_DATA_W-1:0] beat_data;
  logic [   STREAMS-1:0]                 beat_last;
  logic [   STREAMS-1:0][AXI_ADDR_W-1:0] beat_region;
  logic [   STREAMS-1:0][     OFF_W-1:0] beat_start;
  logic [   STREAMS-1:0][     LEN_W-1:0] beat_len;
  logic [   STREAMS-1:0]                 write;
  logic [   STREAMS-1:0]                 freed;
  logic                                  b_hs;
  logic                                  all_cut;
  logic                                  drained;
  logic [AXI_ADDR_W-1:0]                 b_addr;
  logic                                  stop;
  logic                                  stopped;
  logic                                  capture_end;

  clm_dma_read u_read (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_port_rst_n   (i_port_rst_n),
      .i_cfg          (i_cfg),
      .i_arm          (i_arm),
      .i_shot         (i_shot),
      .i_capture_end  (capture_end),
      .i_stop         (stop),
      .i_stopped      (stopped),
      .o_arm          (arm),
      .o_copy         (copy),
      .o_empty        (empty),
      .o_base         (base),
      .o_lost         (lost),
      .o_idle         (idle),
      .o_rd_req       (o_rd_req),
      .o_rd_bank      (o_rd_bank),
      .o_rd_addr      (o_rd_addr),
      .i_rd_gnt       (i_rd_gnt),
      .i_rd_valid     (i_rd_valid),
      .i_rd_data      (i_rd_data),
      .i_bank_readable(i_bank_readable),
      .i_bank_lost    (i_bank_lost),
      .o_beat_valid   (beat_valid),
      .o_beat_wait    (beat_wait),
      .o_beat_data    (beat_data),
      .o_beat_last    (beat_last),
      .o_beat_region  (beat_region),
      .o_beat_start   (beat_start),
      .o_beat_len     (beat_len),
      .i_write        (write),
      .i_freed        (freed)
  );

  clm_dma_burst u_burst (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_port_rst_n (i_port_rst_n),
      .i_arm        (arm),
      .i_copy       (copy),
      .i_stop       (stop),
      .i_idle       (idle),
      .i_beat_valid (beat_valid),
      .i_beat_wait  (beat_wait),
      .i_beat_data  (beat_data),
      .i_beat_last  (beat_last),
      .i_beat_region(beat_region),
      .i_beat_start (beat_start),
      .i_beat_len   (beat_len),
      .o_write      (write),
      .o_freed      (freed),
      .i_b_hs       (b_hs),
      .o_all_cut    (all_cut),
      .o_drained    (drained),
      .o_b_addr     (b_addr),
      .o_awvalid    (o_awvalid),
      .i_awready    (i_awready),
      .o_awaddr     (o_awaddr),
      .o_awlen      (o_awlen),
      .o_awsize     (o_awsize),
      .o_awburst    (o_awburst),
      .o_awcache    (o_awcache),
      .o_awprot     (o_awprot),
      .o_wvalid     (o_wvalid),
      .i_wready     (i_wready),
      .o_wdata      (o_wdata),
      .o_wstrb      (o_wstrb),
      .o_wlast      (o_wlast)
  );

  clm_dma_resp u_resp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_port_rst_n (i_port_rst_n),
      .i_arm        (arm),
      .i_copy       (copy),
      .i_empty      (empty),
      .i_base       (base),
      .i_lost       (lost),
      .i_all_cut    (all_cut),
      .i_drained    (drained),
      .i_b_addr     (b_addr),
      .o_b_hs       (b_hs),
      .o_stop       (stop),
      .o_stopped    (stopped),
      .o_capture_end(capture_end),
      .o_status     (o_status),
      .o_irq_event  (o_irq_event),
      .i_bvalid     (i_bvalid),
      .o_bready     (o_bready),
      .i_bresp      (i_bresp)
  );

endmodule
