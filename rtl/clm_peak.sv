module clm_peak
  import clm_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  cfg_t                  i_cfg,
    input  logic                  i_tap_valid,
    input  logic [CH_ADDR_W-1:0]  i_tap_addr,
    input  logic [WORD_W-1:0]     i_tap_data,
    input  logic                  i_bank_done,
    output logic                  o_scan_req,
    output logic [CH_ADDR_W-1:0]  o_scan_addr,
    output logic                  o_scan_done,
    input  logic                  i_scan_valid,
    input  logic [WORD_W-1:0]     i_scan_data,
    output logic                  o_zone_load,
    output zone_set_t             o_zones,
    output logic [AMB_W-1:0]      o_ambient
);
endmodule
