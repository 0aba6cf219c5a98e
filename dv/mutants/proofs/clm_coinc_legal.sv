// Coincidence detector with N held at 1 or more, as the register block clamps it
module clm_coinc_legal
  import clm_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  cfg_t                   i_cfg,
    input  gate_t                  i_gate,
    input  logic   [      SUB-1:0] i_confirm,
    input  logic                   i_cnt_clr,
    output event_t                 o_event,
    output logic   [         31:0] o_singles,
    output logic   [         31:0] o_accepts,
    output logic   [SINGLES_W-1:0] o_singles_inc
);

  cfg_t legal_cfg;

  always_comb begin
    legal_cfg = i_cfg;
    if (i_cfg.coinc_n == '0) begin
      legal_cfg.coinc_n = 5'd1;
    end
  end

  clm_coinc u_coinc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (legal_cfg),
      .i_gate       (i_gate),
      .i_confirm    (i_confirm),
      .i_cnt_clr    (i_cnt_clr),
      .o_event      (o_event),
      .o_singles    (o_singles),
      .o_accepts    (o_accepts),
      .o_singles_inc(o_singles_inc)
  );

endmodule
