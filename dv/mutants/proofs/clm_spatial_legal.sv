// Spatial stage fed with gates as the front end sends them
module clm_spatial_legal
  import clm_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  cfg_t                     i_cfg,
    input  logic     [ROWS-1:0][1:0] i_usable,
    input  logic                     i_start,
    input  gate_t                    i_beat,
    output sp_flag_t                 o_flag,
    input  sp_flag_t                 i_flag_lo,
    input  sp_flag_t                 i_flag_hi,
    output gate_t                    o_gate,
    output logic     [ SUB-1:0]      o_confirm
);

  // Gate counter
  // A gate starts at beat 0 only from idle, so every state, the unreachable
  // ones of the induction included, gives contiguous beats that start with
  // a first beat.
  localparam logic [COARSE_W-1:0] LAST_BEAT = COARSE_W'(GATE_CYCLES - 1);

  logic                 active_r;
  logic  [COARSE_W-1:0] coarse_r;
  gate_t                gate;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      coarse_r <= '0;
    end else if (active_r) begin
      active_r <= (coarse_r != LAST_BEAT);
      coarse_r <= coarse_r + 1'b1;
    end else if (i_start) begin
      active_r <= 1'b1;
      coarse_r <= '0;
    end
  end

  always_comb begin
    gate        = i_beat;
    gate.valid  = active_r;
    gate.first  = active_r && (coarse_r == '0);
    gate.last   = active_r && (coarse_r == LAST_BEAT);
    gate.coarse = coarse_r;
  end

  clm_spatial u_spatial (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (i_cfg),
      .i_usable (i_usable),
      .i_gate   (gate),
      .o_flag   (o_flag),
      .i_flag_lo(i_flag_lo),
      .i_flag_hi(i_flag_hi),
      .o_gate   (o_gate),
      .o_confirm(o_confirm)
  );

endmodule
