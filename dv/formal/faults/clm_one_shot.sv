// One shot right after reset and no hits, for the deep checks of the faults
//
// A gate one beat short is first seen about 775 cycles after its shot, which
// a bounded check of the whole harness does not reach in time. Here the
// reset, the shot time, T0 and the hits are driven rather than assumed, so
// the check searches only the shot's sub-bin and phase and the other
// settings. Every trace it finds is a legal trace of the harness.
module clm_one_shot
  import clm_pkg::*;
(
    input logic                      i_clk,
    input logic    [      SUB_W-1:0] i_sub,
    input phase_t                    i_phase,
    input cfg_t                      i_cfg,
    input ch_cfg_t [       ROWS-1:0] i_pix_cfg_in,
    input logic                      i_cnt_clr,
    input logic                      i_dma_req,
    input logic                      i_dma_bank,
    input logic    [BANK_ADDR_W-1:0] i_dma_addr
);

  // Reset in the first step, the shot in the second
  logic first_r = 1'b1;
  logic second_r = 1'b0;

  always_ff @(posedge i_clk) begin
    first_r  <= 1'b0;
    second_r <= first_r;
  end

  // Harness inputs
  logic                         i_rst_n;
  shot_t                        i_shot;
  ch_cfg_t [ ROWS-1:0]          i_pix_cfg;
  logic    [SPADS-1:0][SUB-1:0] i_hit;

  assign i_rst_n = !first_r;
  assign i_shot  = '{fire: second_r, sub: i_sub, phase: i_phase};
  assign i_hit   = '0;

  always_comb begin
    i_pix_cfg = i_pix_cfg_in;
    for (int r = 0; r < ROWS; r++) begin
      i_pix_cfg[r].t0 = '0;
    end
  end

  `HARNESS u_harness (.*);

endmodule
