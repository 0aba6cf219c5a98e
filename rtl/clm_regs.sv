module clm_regs
  import clm_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_port_rst_n,
    input  logic                               i_psel,
    input  logic                               i_penable,
    input  logic                               i_pwrite,
    input  logic [APB_ADDR_W-1:0]              i_paddr,
    input  logic [APB_DATA_W-1:0]              i_pwdata,
    input  logic [APB_DATA_W/8-1:0]            i_pstrb,
    output logic [APB_DATA_W-1:0]              o_prdata,
    output logic                               o_pready,
    output logic                               o_pslverr,
    input  logic                               i_apply,
    output logic                               o_upd_pending,
    output logic                               o_enable,
    input  logic                               i_enable_clr,
    input  logic                               i_busy,
    input  logic [IRQ_W-1:0]                   i_irq_event,
    output logic                               o_irq,
    output cfg_t                               o_cfg,
    output walk_t                              o_walk,
    output ch_cfg_t [NUM_CH-1:0]               o_ch_cfg,
    output logic                               o_cnt_clr,
    input  logic    [NUM_CH-1:0][31:0]         i_singles,
    input  logic    [NUM_CH-1:0][31:0]         i_accepts
);
endmodule
