// Write responses, faults and status of the histogram readout. The first
// fault, an error response or a lost bank of a masked channel that is not
// read in full, stops the capture and decides ERR and DMA_ADDR. A capture ends
// once every pixel has been sent and answered, or after a fault once every
// accepted burst is answered, and its end is the interrupt event.
module clm_dma_resp
  import clm_pkg::*;
  import clm_dma_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_port_rst_n,
    input  logic                         i_arm,
    input  logic                         i_copy,
    input  logic                         i_empty,
    input  logic        [AXI_ADDR_W-1:0] i_base,
    input  logic        [    NUM_CH-1:0] i_lost,
    input  logic                         i_all_cut,
    input  logic                         i_drained,
    input  logic        [AXI_ADDR_W-1:0] i_b_addr,
    output logic                         o_b_hs,
    output logic                         o_stop,
    output logic                         o_stopped,
    output logic                         o_capture_end,
    output dma_status_t                  o_status,
    output logic                         o_irq_event,
    // AXI4 write response
    input  logic                         i_bvalid,
    output logic                         o_bready,
    input  logic        [           1:0] i_bresp
);

  // Response channel
  logic bready_r;
  logic b_hs;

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
  logic     [    NUM_CH-1:0] lost_hit;
  logic                      stop_r;
  logic                      stop_now;

  assign lost_hit   = i_lost;
  assign err_now    = i_copy && b_hs && i_bresp[1];
  assign ovr_now    = |lost_hit;
  assign fault_now  = (err_now || ovr_now) && !fault_r;
  assign stop_now   = stop_r || err_now || ovr_now;
  assign resp_err   = i_bresp[0] ? DMA_DECERR : DMA_SLVERR;
  assign ovr_addr   = i_base + ovr_offset_r;
  assign fault_addr = ovr_pend_r ? ovr_addr : fault_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_arm) begin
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
      fault_addr_r <= i_b_addr;
      ovr_offset_r <= region_offset('0, lowest(lost_hit));
    end else if (ovr_pend_r) begin
      fault_addr_r <= ovr_addr;
    end
  end

  // Capture end and status
  dma_status_t status_r;
  logic        irq_event_r;
  logic        capture_end;

  assign capture_end = i_empty
      || (i_copy && (i_all_cut || stop_now) && !(fault_now && !err_now) && i_drained);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r    <= '0;
      irq_event_r <= 1'b0;
    end else begin
      irq_event_r <= capture_end;
      if (i_arm) begin
        status_r <= '{busy: 1'b1, done: 1'b0, err: DMA_OK, addr: '0};
      end else if (capture_end) begin
        status_r.busy <= 1'b0;
        status_r.done <= 1'b1;
        if (fault_r) begin
          status_r.err  <= fault_err_r;
          status_r.addr <= fault_addr;
        end else if (err_now) begin
          status_r.err  <= resp_err;
          status_r.addr <= i_b_addr;
        end
      end
    end
  end

  assign o_status      = status_r;
  assign o_irq_event   = irq_event_r;

  // Stage outputs
  assign o_b_hs        = b_hs;
  assign o_stop        = stop_now;
  assign o_stopped     = stop_r;
  assign o_capture_end = capture_end;

endmodule
