module clm_chist
  import clm_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  event_t                i_event,
    // final-shot word tap
    output logic                  o_tap_valid,
    output logic [CH_ADDR_W-1:0]  o_tap_addr,
    output logic [WORD_W-1:0]     o_tap_data,
    output logic                  o_bank_done,
    // zone scan port
    input  logic                  i_scan_req,
    input  logic [CH_ADDR_W-1:0]  i_scan_addr,
    input  logic                  i_scan_done,
    output logic                  o_scan_valid,
    output logic [WORD_W-1:0]     o_scan_data,
    // histogram readout port
    input  logic                  i_dma_req,
    input  logic                  i_dma_bank,
    input  logic [CH_ADDR_W-1:0]  i_dma_addr,
    output logic                  o_dma_gnt,
    output logic                  o_dma_valid,
    output logic [WORD_W-1:0]     o_dma_data,
    output logic [1:0]            o_bank_readable,
    output logic [1:0]            o_bank_lost
);
endmodule
