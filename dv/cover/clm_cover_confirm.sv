// Cover points of the detector's confirmation input, on its ports
module clm_cover_confirm
  import clm_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input cfg_t             i_cfg,
    input gate_t            i_gate,
    input logic   [SUB-1:0] i_confirm,
    input event_t           i_event
);

  localparam int unsigned LATENCY = 3;

  logic [SUB-1:0] hit_in;

  always_comb begin
    hit_in = '0;
    for (int s = 0; s < SPADS; s++) begin
      hit_in |= i_gate.hits[s];
    end
  end

  logic refused;
  logic accept;

  assign refused = i_rst_n && i_gate.valid && ((hit_in & ~i_confirm) != '0);
  assign accept  = i_rst_n && i_event.valid && i_event.hit;

  covergroup cg_confirm @(posedge i_clk);
    cp_sp_mode: coverpoint i_cfg.sp_mode iff (accept) {
      bins off = {0}; bins one = {1}; bins both = {2};
    }
  endgroup

  cg_confirm cg_confirm_inst = new();

  c_refused_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused);

  c_accept_beside_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused ##LATENCY accept);

  c_beat_all_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_gate.valid && (hit_in != '0) && (i_confirm == '0));

endmodule
