// Accepted bursts of an AXI4 write master, in AW order, and the address of
// the current W beat
module clm_dma_track
  import clm_pkg::*;
#(
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned PTR_W   = 4,
    parameter int unsigned COUNT_W = 32
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_awvalid,
    input  logic                  i_awready,
    input  logic [AXI_ADDR_W-1:0] i_awaddr,
    input  logic [           7:0] i_awlen,
    input  logic                  i_wvalid,
    input  logic                  i_wready,
    input  logic                  i_wlast,
    input  logic                  i_bvalid,
    input  logic                  i_bready,
    output logic                  o_aw_hs,
    output logic                  o_w_hs,
    output logic                  o_b_hs,
    output logic [AXI_ADDR_W-1:0] o_w_addr,
    output logic [           7:0] o_w_beat,
    output logic [           7:0] o_w_len,
    output logic [   COUNT_W-1:0] o_aw_count,
    output logic [   COUNT_W-1:0] o_wlast_count,
    output logic [   COUNT_W-1:0] o_b_count
);

  logic [  DEPTH-1:0][AXI_ADDR_W-1:0] aw_addr_r;
  logic [  DEPTH-1:0][           7:0] aw_len_r;
  logic [  PTR_W-1:0]                 aw_tail_r;
  logic [  PTR_W-1:0]                 w_head_r;
  logic [        7:0]                 w_beat_r;
  logic [COUNT_W-1:0]                 aw_count_r;
  logic [COUNT_W-1:0]                 wlast_count_r;
  logic [COUNT_W-1:0]                 b_count_r;

  assign o_aw_hs = i_awvalid && i_awready;
  assign o_w_hs  = i_wvalid && i_wready;
  assign o_b_hs  = i_bvalid && i_bready;

  always_ff @(posedge i_clk) begin
    if (o_aw_hs) begin
      aw_addr_r[aw_tail_r] <= i_awaddr;
      aw_len_r[aw_tail_r]  <= i_awlen;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_tail_r     <= '0;
      w_head_r      <= '0;
      w_beat_r      <= '0;
      aw_count_r    <= '0;
      wlast_count_r <= '0;
      b_count_r     <= '0;
    end else begin
      if (o_aw_hs) begin
        aw_tail_r  <= aw_tail_r + 1'b1;
        aw_count_r <= aw_count_r + 1'b1;
      end
      if (o_w_hs) begin
        w_beat_r <= i_wlast ? '0 : w_beat_r + 1'b1;
        if (i_wlast) begin
          w_head_r      <= w_head_r + 1'b1;
          wlast_count_r <= wlast_count_r + 1'b1;
        end
      end
      if (o_b_hs) b_count_r <= b_count_r + 1'b1;
    end
  end

  assign o_w_addr      = aw_addr_r[w_head_r] + (AXI_ADDR_W'(w_beat_r) << DMA_ALIGN_W);
  assign o_w_beat      = w_beat_r;
  assign o_w_len       = aw_len_r[w_head_r];
  assign o_aw_count    = aw_count_r;
  assign o_wlast_count = wlast_count_r;
  assign o_b_count     = b_count_r;

endmodule
