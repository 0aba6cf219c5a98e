module clm_coinc
  import clm_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  cfg_t         i_cfg,
    input  gate_t        i_gate,
    input  logic         i_cnt_clr,
    output event_t       o_event,
    output logic [31:0]  o_singles,
    output logic [31:0]  o_accepts
);
endmodule
