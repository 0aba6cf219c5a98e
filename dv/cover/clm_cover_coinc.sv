// Cover points of the coincidence detector
module clm_cover_coinc
  import clm_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input cfg_t                             i_cfg,
    input event_t                           i_event,
    input logic                             i_cnt_clr,
    input logic                             i_accept,
    input logic   [SUB_W-1:0]               i_accept_sub,
    input logic   [SPADS-1:0][SUB-1:0][5:0] i_latest,
    input logic   [      5:0]               i_bound
);

  // An accept counting a hit of an earlier cycle
  logic straddle;

  always_comb begin
    straddle = 1'b0;
    for (int s = 0; s < SPADS; s++) begin
      if (($signed(
              i_latest[s][i_accept_sub]
          ) > $signed(
              i_bound
          )) && ($signed(
              i_latest[s][i_accept_sub]
          ) < 0)) begin
        straddle = 1'b1;
      end
    end
  end

  logic hit;
  assign hit = i_event.valid && i_event.hit;

  covergroup cg_coinc @(posedge i_clk);
    cp_sub: coverpoint i_event.sub iff (i_rst_n && hit) {bins sub[] = {[0 : SUB - 1]};}
    cp_n: coverpoint i_cfg.coinc_n iff (i_rst_n && hit) {
      bins one = {1}; bins between = {[2 : SPADS - 1]}; bins all = {SPADS};
    }
    cp_holdoff: coverpoint i_cfg.holdoff iff (i_rst_n && hit) {
      bins shortest = {HOLDOFF_MIN};
      bins between = {[HOLDOFF_MIN + 1 : HOLDOFF_MAX - 1]};
      bins longest = {HOLDOFF_MAX};
    }
    cp_window: coverpoint i_cfg.window iff (i_rst_n && hit) {
      bins narrowest = {2}; bins between = {[3 : WIN_MAX - 1]}; bins widest = {WIN_MAX};
    }
  endgroup

  cg_coinc cg_coinc_inst = new();

  c_window_straddle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_accept && straddle);

  c_accept_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit ##1 hit);

  c_cnt_clr_accept :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cnt_clr && hit);

endmodule
