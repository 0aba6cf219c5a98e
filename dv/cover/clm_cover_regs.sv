// Cover points of the register block
module clm_cover_regs
  import clm_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_write,
    input logic        [  APB_ADDR_W-1:0] i_paddr,
    input logic        [  APB_DATA_W-1:0] i_pwdata,
    input logic        [APB_DATA_W/8-1:0] i_pstrb,
    input logic                           i_pslverr,
    input logic                           i_apply,
    input cfg_t                           i_cfg,
    input logic        [       IRQ_W-1:0] i_irq_event,
    input dma_status_t                    i_dma_status
);

  logic w1c_write;
  logic arm_write;

  assign w1c_write = i_write && (i_paddr == REG_IRQ_STATUS) && i_pstrb[0];
  assign arm_write = i_write && (i_paddr == REG_DMA_CTRL) && i_pstrb[0] && i_pwdata[0];

  covergroup cg_regs @(posedge i_clk);
    cp_w1c_collide: coverpoint i_irq_event iff (i_rst_n && w1c_write) {
      bins line = {4'b0001}; bins done = {4'b0010}; bins dma = {4'b0100}; bins stat = {4'b1000};
    }
  endgroup

  cg_regs cg_regs_inst = new();

  // Blooming settings taken by an apply, sampled in the cycle after it
  logic   applied_r;

  always_ff @(posedge i_clk) begin
    applied_r <= i_rst_n && i_apply;
  end

  covergroup cg_bloom @(posedge i_clk);
    cp_bl_mode: coverpoint i_cfg.bl_mode iff (applied_r) {
      bins off = {2'd0}; bins mark = {2'd1}; bins clear = {2'd2};
    }
    cp_bl_radius: coverpoint i_cfg.bl_radius iff (applied_r) {bins one = {2'd1}; bins two = {2'd2};}
  endgroup

  cg_bloom cg_bloom_inst = new();

  c_pslverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pslverr);

  c_write_in_apply :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_write && i_apply);

  c_w1c_clear_collide :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    w1c_write && ((i_pwdata[IRQ_W-1:0] & i_irq_event) != '0));

  c_arm_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) arm_write && i_dma_status.busy);

endmodule
