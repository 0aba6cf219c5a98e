module clm_out
  import clm_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_port_rst_n,
    input  logic      [LANES-1:0]        i_res_valid,
    input  lane_res_t [LANES-1:0]        i_res,
    output logic                         o_credit,
    output logic                         o_line_written,
    output logic                         o_line_sent,
    output logic                         o_tvalid,
    input  logic                         i_tready,
    output logic [BEAT_W-1:0]            o_tdata,
    output logic                         o_tlast
);
endmodule
