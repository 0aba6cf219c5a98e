module clm_seq
  import clm_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_port_rst_n,
    input  cfg_t                  i_cfg,
    input  logic                  i_enable,
    input  logic                  i_upd_pending,
    output logic                  o_apply,
    output logic                  o_enable_clr,
    input  logic                  i_credit,
    input  logic                  i_line_written,
    output shot_t                 o_shot,
    output logic                  o_laser_fire,
    output logic [SUB_W-1:0]      o_laser_phase,
    output logic                  o_busy,
    output logic                  o_done
);
endmodule
