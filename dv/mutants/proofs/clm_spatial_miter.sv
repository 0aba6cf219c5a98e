// Spatial stage and its planted copy side by side on the same inputs
//
// Both copies get every input, the outputs must agree from the first cycle
// after reset, and the settings, usable bits, neighbour flags and hits are
// free in every cycle. The gate stream is held to the shape that clm_fe
// asserts (a_gate_opens_first): a beat that is not a first beat follows a
// beat of the same gate.
module clm_spatial_miter
  import clm_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input cfg_t                     i_cfg,
    input logic     [ROWS-1:0][1:0] i_usable,
    input gate_t                    i_gate,
    input sp_flag_t                 i_flag_lo,
    input sp_flag_t                 i_flag_hi
);

  // Reset in the first step
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Gate stream
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else begin
      open_r <= i_gate.valid && !i_gate.last;
    end
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else if (i_rst_n && i_gate.valid && !i_gate.first) begin
      assume (open_r);
    end
  end

  // Original and mutant
  sp_flag_t           original_flag;
  gate_t              original_gate;
  logic     [SUB-1:0] original_confirm;
  sp_flag_t           mutant_flag;
  gate_t              mutant_gate;
  logic     [SUB-1:0] mutant_confirm;

  clm_spatial u_original (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (i_cfg),
      .i_usable (i_usable),
      .i_gate   (i_gate),
      .o_flag   (original_flag),
      .i_flag_lo(i_flag_lo),
      .i_flag_hi(i_flag_hi),
      .o_gate   (original_gate),
      .o_confirm(original_confirm)
  );

  clm_spatial_mutant u_mutant (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (i_cfg),
      .i_usable (i_usable),
      .i_gate   (i_gate),
      .o_flag   (mutant_flag),
      .i_flag_lo(i_flag_lo),
      .i_flag_hi(i_flag_hi),
      .o_gate   (mutant_gate),
      .o_confirm(mutant_confirm)
  );

  // Outputs
  always_comb begin
    if (!init_r) begin
      assert (mutant_flag == original_flag);
      assert (mutant_gate == original_gate);
      assert (mutant_confirm == original_confirm);
    end
  end

  // Invariants for the induction
  // The registers off the hit path agree, and a neighbour slot's tag and
  // flags wherever the slot is valid. The hit history and the registered
  // window may differ only after a cycle without a beat. The next beat is
  // then a first beat, which masks the history, and the flags of that cycle
  // are zero, so neither copy counts the idle hit words.
  always_comb begin
    if (!init_r) begin
      assert (u_mutant.win_mask_r == u_original.win_mask_r);
      assert (u_mutant.reach_mask_r == u_original.reach_mask_r);
      assert (u_mutant.in_window_valid_r == u_original.in_window_valid_r);
      assert (u_mutant.in_window_coarse_r == u_original.in_window_coarse_r);
      assert (u_mutant.delay_r == u_original.delay_r);
      assert (u_mutant.confirm_r == u_original.confirm_r);
      assert (u_mutant.nbr_valid_r == u_original.nbr_valid_r);
      for (int n = 0; n < u_original.SIDES; n++) begin
        for (int slot = 0; slot < SP_HIST; slot++) begin
          if (u_original.nbr_valid_r[n][slot]) begin
            assert (u_mutant.nbr_tag_r[n][slot] == u_original.nbr_tag_r[n][slot]);
            assert (u_mutant.nbr_flag_r[n][slot] == u_original.nbr_flag_r[n][slot]);
          end
        end
      end

      if (open_r) begin
        assert (u_original.in_window_valid_r);
      end
      if (u_original.in_window_valid_r) begin
        assert (u_mutant.window_columns_r == u_original.window_columns_r);
        for (int h = 0; h < u_original.HIST; h++) begin
          assert (u_mutant.column_hist_r[h] == u_original.column_hist_r[h]);
        end
      end
    end
  end

endmodule
