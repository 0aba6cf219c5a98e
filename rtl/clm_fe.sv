module clm_fe
  import clm_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  shot_t                       i_shot,
    input  cfg_t                        i_cfg,
    input  ch_cfg_t                     i_ch_cfg,
    input  logic [SPADS-1:0][SUB-1:0]   i_hit,
    output gate_t                       o_gate
);
endmodule
