// Readout with its inside state brought out for the proof
module clm_dma_probe
  import clm_pkg::*;
(
    input  logic                                                            i_clk,
    input  logic                                                            i_rst_n,
    input  logic                                                            i_port_rst_n,
    input  dma_cfg_t                                                        i_cfg,
    input  logic                                                            i_arm,
    output dma_status_t                                                     o_status,
    output logic                                                            o_irq_event,
    input  shot_t                                                           i_shot,
    // coarse bank read ports
    output logic                        [      NUM_CH-1:0]                  o_rd_req,
    output logic                                                            o_rd_bank,
    output logic                        [      NUM_CH-1:0][BANK_ADDR_W-1:0] o_rd_addr,
    input  logic                        [      NUM_CH-1:0]                  i_rd_gnt,
    input  logic                        [      NUM_CH-1:0]                  i_rd_valid,
    input  logic                        [      NUM_CH-1:0][     WORD_W-1:0] i_rd_data,
    input  logic                        [      NUM_CH-1:0][            1:0] i_bank_readable,
    input  logic                        [      NUM_CH-1:0][            1:0] i_bank_lost,
    // AXI4 write master
    output logic                                                            o_awvalid,
    input  logic                                                            i_awready,
    output logic                        [  AXI_ADDR_W-1:0]                  o_awaddr,
    output logic                        [             7:0]                  o_awlen,
    output logic                        [             2:0]                  o_awsize,
    output logic                        [             1:0]                  o_awburst,
    output logic                        [             3:0]                  o_awcache,
    output logic                        [             2:0]                  o_awprot,
    output logic                                                            o_wvalid,
    input  logic                                                            i_wready,
    output logic                        [  AXI_DATA_W-1:0]                  o_wdata,
    output logic                        [AXI_DATA_W/8-1:0]                  o_wstrb,
    output logic                                                            o_wlast,
    input  logic                                                            i_bvalid,
    output logic                                                            o_bready,
    input  logic                        [             1:0]                  i_bresp,
    output clm_dma_peek_pkg::dma_peek_t                                     o_peek
);

  clm_dma u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_port_rst_n(i_port_rst_n),
      .i_cfg(i_cfg),
      .i_arm(i_arm),
      .o_status(o_status),
      .o_irq_event(o_irq_event),
      .i_shot(i_shot),
      .o_rd_req(o_rd_req),
      .o_rd_bank(o_rd_bank),
      .o_rd_addr(o_rd_addr),
      .i_rd_gnt(i_rd_gnt),
      .i_rd_valid(i_rd_valid),
      .i_rd_data(i_rd_data),
      .i_bank_readable(i_bank_readable),
      .i_bank_lost(i_bank_lost),
      .o_awvalid(o_awvalid),
      .i_awready(i_awready),
      .o_awaddr(o_awaddr),
      .o_awlen(o_awlen),
      .o_awsize(o_awsize),
      .o_awburst(o_awburst),
      .o_awcache(o_awcache),
      .o_awprot(o_awprot),
      .o_wvalid(o_wvalid),
      .i_wready(i_wready),
      .o_wdata(o_wdata),
      .o_wstrb(o_wstrb),
      .o_wlast(o_wlast),
      .i_bvalid(i_bvalid),
      .o_bready(o_bready),
      .i_bresp(i_bresp)
  );

  assign o_peek.state = u_dut.u_read.state_r;
  assign o_peek.cfg = u_dut.u_read.cfg_r;
  assign o_peek.pending = u_dut.u_read.pending_r;
  assign o_peek.next_ch = u_dut.u_read.next_ch_r;
  assign o_peek.next_row = u_dut.u_read.next_row_r;
  assign o_peek.flash = u_dut.u_read.flash_r;
  assign o_peek.next_valid = u_dut.u_read.next_valid_r;
  assign o_peek.next_offset = u_dut.u_read.next_offset_r;
  assign o_peek.next_region = u_dut.u_read.next_region_r;
  assign o_peek.next_split = u_dut.u_read.next_split_r;
  assign o_peek.settle = u_dut.u_read.settle_r;
  assign o_peek.read = u_dut.u_read.read_r;
  assign o_peek.take = u_dut.u_read.take;
  assign o_peek.active = u_dut.u_read.active_r;
  assign o_peek.req = u_dut.u_read.req_r;
  assign o_peek.ch = u_dut.u_read.ch_r;
  assign o_peek.row = u_dut.u_read.row_r;
  assign o_peek.word = u_dut.u_read.word_r;
  assign o_peek.credit = u_dut.u_read.credit_r;
  assign o_peek.region = u_dut.u_read.region_r;
  assign o_peek.split = u_dut.u_read.split_r;
  assign o_peek.p1 = u_dut.u_read.p1_r;
  assign o_peek.p2 = u_dut.u_read.p2_r;
  assign o_peek.word_p1 = u_dut.u_read.word_p1_r;
  assign o_peek.word_p2 = u_dut.u_read.word_p2_r;
  assign o_peek.low = u_dut.u_read.low_r;
  assign o_peek.beat_valid = u_dut.u_read.beat_valid_r;
  assign o_peek.beat_wait = u_dut.u_read.beat_wait_r;
  assign o_peek.beat_data = u_dut.u_read.beat_data_r;
  assign o_peek.beat_last = u_dut.u_read.beat_last_r;
  assign o_peek.beat_region = u_dut.u_read.beat_region_r;
  assign o_peek.beat_start = u_dut.u_read.beat_start_r;
  assign o_peek.beat_len = u_dut.u_read.beat_len_r;
  assign o_peek.cut_region = u_dut.u_read.cut_region_r;
  assign o_peek.cut_start = u_dut.u_read.cut_start_r;
  assign o_peek.cut_end = u_dut.u_read.cut_end_r;
  assign o_peek.cut_split = u_dut.u_read.cut_split_r;
  assign o_peek.write = u_dut.u_burst.write;
  assign o_peek.wr_ptr = u_dut.u_burst.wr_ptr_r;
  assign o_peek.ring_start = u_dut.u_burst.ring_start_r;
  assign o_peek.desc_region = u_dut.u_burst.desc_region_r;
  assign o_peek.desc_start = u_dut.u_burst.desc_start_r;
  assign o_peek.desc_len = u_dut.u_burst.desc_len_r;
  assign o_peek.desc_ring = u_dut.u_burst.desc_ring_r;
  assign o_peek.desc_head = u_dut.u_burst.desc_head_r;
  assign o_peek.desc_tail = u_dut.u_burst.desc_tail_r;
  assign o_peek.desc_cnt = u_dut.u_burst.desc_cnt_r;
  assign o_peek.desc_push = u_dut.u_burst.desc_push;
  assign o_peek.all_cut = u_dut.u_burst.all_cut_r;
  assign o_peek.awaddr = u_dut.u_burst.awaddr_r;
  assign o_peek.awlen = u_dut.u_burst.awlen_r;
  assign o_peek.aw_stream = u_dut.u_burst.aw_stream_r;
  assign o_peek.aw_ring = u_dut.u_burst.aw_ring_r;
  assign o_peek.aw_len = u_dut.u_burst.aw_len_r;
  assign o_peek.aw_last_pick = u_dut.u_burst.aw_last_pick_r;
  assign o_peek.issued = u_dut.u_burst.issued_r;
  assign o_peek.aw_load = u_dut.u_burst.aw_load;
  assign o_peek.pick = u_dut.u_burst.pick;
  assign o_peek.acc_addr = u_dut.u_burst.acc_addr_r;
  assign o_peek.acc_stream = u_dut.u_burst.acc_stream_r;
  assign o_peek.acc_ring = u_dut.u_burst.acc_ring_r;
  assign o_peek.acc_len = u_dut.u_burst.acc_len_r;
  assign o_peek.acc_tail = u_dut.u_burst.acc_tail_r;
  assign o_peek.acc_w_head = u_dut.u_burst.acc_w_head_r;
  assign o_peek.acc_b_head = u_dut.u_burst.acc_b_head_r;
  assign o_peek.acc_w_cnt = u_dut.u_burst.acc_w_cnt_r;
  assign o_peek.w_pop = u_dut.u_burst.w_pop;
  assign o_peek.wcur_valid = u_dut.u_burst.wcur_valid_r;
  assign o_peek.wcur_stream = u_dut.u_burst.wcur_stream_r;
  assign o_peek.wcur_ptr = u_dut.u_burst.wcur_ptr_r;
  assign o_peek.wcur_left = u_dut.u_burst.wcur_left_r;
  assign o_peek.wq_cnt = u_dut.u_burst.wq_cnt_r;
  assign o_peek.inflight = u_dut.u_burst.inflight_r;
  assign o_peek.inflight_last = u_dut.u_burst.inflight_last_r;
  assign o_peek.buf_re = u_dut.u_burst.buf_re;
  assign o_peek.buf_rdata = u_dut.u_burst.buf_rdata;
  assign o_peek.wq_data = u_dut.u_burst.wq_data_r;
  assign o_peek.wq_last = u_dut.u_burst.wq_last_r;
  assign o_peek.wq_head = u_dut.u_burst.wq_head_r;
  assign o_peek.wq_tail = u_dut.u_burst.wq_tail_r;
  assign o_peek.wvalid = u_dut.u_burst.wvalid_r;
  assign o_peek.stop = u_dut.u_resp.stop_r;
  assign o_peek.fault = u_dut.u_resp.fault_r;
  assign o_peek.ovr_pend = u_dut.u_resp.ovr_pend_r;
  assign o_peek.fault_err = u_dut.u_resp.fault_err_r;
  assign o_peek.status = u_dut.u_resp.status_r;
  assign o_peek.ram_track_addr = u_dut.u_burst.u_buf.track_addr_r;
  assign o_peek.ram_track_data = u_dut.u_burst.u_buf.track_data_r;

endmodule
