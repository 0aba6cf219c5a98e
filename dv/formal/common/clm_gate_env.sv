// Settings and gate stream of a slice's spatial stage and detector, as a proof assumes them

module clm_gate_env
  import clm_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  cfg_t  i_cfg,
    input  gate_t i_gate,
    output logic  o_init,
    output cfg_t  o_cfg
);

  // Reset in the first step, settings constant after it
  logic init_r = 1'b1;
  cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    cfg_r  <= i_cfg;
  end

  assign o_init = init_r;
  assign o_cfg  = cfg_r;

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_cfg == cfg_r);
    end
  end

  // Legal ranges
  always_comb begin
    assume (i_cfg.window >= 6'd2 && i_cfg.window <= 6'(WIN_MAX));
    assume (i_cfg.coinc_n >= 5'd1 && i_cfg.coinc_n <= 5'(SPADS));
    assume (i_cfg.holdoff >= 6'(HOLDOFF_MIN) && i_cfg.holdoff <= 6'(HOLDOFF_MAX));
    assume (i_cfg.sp_mode <= SP_MODE_W'(2));
    assume (i_cfg.sp_n >= 5'd1 && i_cfg.sp_n <= 5'(SPADS));
    assume (i_cfg.sp_win <= SP_WIN_W'(SP_WIN_MAX));
  end

  // Gate stream shape, any length, gaps only between gates
  logic in_gate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_gate_r <= 1'b0;
    end else if (i_gate.valid) begin
      in_gate_r <= !i_gate.last;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      if (in_gate_r) begin
        assume (i_gate.valid && !i_gate.first);
      end else begin
        assume (!i_gate.valid || i_gate.first);
      end
    end
  end

endmodule
