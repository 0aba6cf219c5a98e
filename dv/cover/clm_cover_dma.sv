// Cover points of the histogram readout
module clm_cover_dma
  import clm_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_irq_event,
    input dma_status_t                  i_status,
    input logic                         i_awvalid,
    input logic                         i_awready,
    input logic        [AXI_ADDR_W-1:0] i_awaddr,
    input logic        [           7:0] i_awlen,
    input logic                         i_outstanding_full,
    input logic                         i_zero_mask_end
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  logic        aw_hs;
  logic [12:0] burst_end;

  assign aw_hs     = i_awvalid && i_awready;
  assign burst_end = 13'(i_awaddr[11:0]) + 13'((32'(i_awlen) + 1) * BEAT_BYTES);

  covergroup cg_dma @(posedge i_clk);
    cp_end: coverpoint i_status.err iff (i_rst_n && i_irq_event) {
      bins done = {DMA_OK};
      bins slverr = {DMA_SLVERR};
      bins decerr = {DMA_DECERR};
      bins overrun = {DMA_OVERRUN};
    }
    cp_len: coverpoint i_awlen iff (i_rst_n && aw_hs) {
      bins single = {0}; bins short = {[1 : DMA_BURST_MAX - 2]}; bins full = {DMA_BURST_MAX - 1};
    }
  endgroup

  cg_dma cg_dma_inst = new();

  c_split_4k :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_hs && (i_awlen != 8'(DMA_BURST_MAX - 1)) && (burst_end == 13'd4096));

  c_outstanding_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_outstanding_full);

  c_aw_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid && !i_awready);

  c_zero_mask :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_zero_mask_end);

endmodule
