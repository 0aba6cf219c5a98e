// Sequencer and its planted copy side by side on the same inputs
//
// Both copies get every input, and the outputs must agree from the first
// cycle after reset. The inputs are free except for the two rules that the
// rest of the design keeps. A record credit comes back only after a line
// has taken it, and never for the last row of the line in progress, because
// those records are written after the line's last fine gate. The
// flash bit changes only in the cycle after an apply with a mode change (the
// register block loads the settings with the apply), and it is clear after
// a reset.
module clm_seq_miter
  import clm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_port_rst_n,
    input cfg_t i_cfg,
    input logic i_enable,
    input logic i_upd_pending,
    input logic i_mode_change,
    input logic i_credit,
    input logic i_line_written,
    input logic i_gates_idle,
    input logic i_bloom_idle
);

  // Reset in the first step
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Original and mutant
  logic              original_apply;
  logic              original_enable_clr;
  shot_t             original_shot;
  logic              original_laser_fire;
  logic  [SUB_W-1:0] original_laser_phase;
  logic  [ROW_W-1:0] original_row;
  logic              original_busy;
  logic              original_done;
  logic              mutant_apply;
  logic              mutant_enable_clr;
  shot_t             mutant_shot;
  logic              mutant_laser_fire;
  logic  [SUB_W-1:0] mutant_laser_phase;
  logic  [ROW_W-1:0] mutant_row;
  logic              mutant_busy;
  logic              mutant_done;

  clm_seq u_original (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_rst_n  (i_port_rst_n),
      .i_cfg         (i_cfg),
      .i_enable      (i_enable),
      .i_upd_pending (i_upd_pending),
      .i_mode_change (i_mode_change),
      .o_apply       (original_apply),
      .o_enable_clr  (original_enable_clr),
      .i_credit      (i_credit),
      .i_line_written(i_line_written),
      .i_gates_idle  (i_gates_idle),
      .i_bloom_idle  (i_bloom_idle),
      .o_shot        (original_shot),
      .o_laser_fire  (original_laser_fire),
      .o_laser_phase (original_laser_phase),
      .o_row         (original_row),
      .o_busy        (original_busy),
      .o_done        (original_done)
  );

  clm_seq_mutant u_mutant (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_rst_n  (i_port_rst_n),
      .i_cfg         (i_cfg),
      .i_enable      (i_enable),
      .i_upd_pending (i_upd_pending),
      .i_mode_change (i_mode_change),
      .o_apply       (mutant_apply),
      .o_enable_clr  (mutant_enable_clr),
      .i_credit      (i_credit),
      .i_line_written(i_line_written),
      .i_gates_idle  (i_gates_idle),
      .i_bloom_idle  (i_bloom_idle),
      .o_shot        (mutant_shot),
      .o_laser_fire  (mutant_laser_fire),
      .o_laser_phase (mutant_laser_phase),
      .o_row         (mutant_row),
      .o_busy        (mutant_busy),
      .o_done        (mutant_done)
  );

  // Credits that may come back
  // Every credit taken out may come back, except those of the last row of
  // the line in progress. In line mode that row is the whole line.
  logic returnable;

  assign returnable = 32'(u_original.credit_r) + (u_original.in_line_r ? NUM_CH : 0) <
      32'(u_original.pool);

  // Settings that the register block loads with an apply
  logic after_reset_r;
  logic after_apply_r;
  logic change_r;
  logic flash_r;

  always_ff @(posedge i_clk) begin
    after_reset_r <= !i_rst_n;
    after_apply_r <= original_apply;
    change_r      <= i_mode_change;
    flash_r       <= i_cfg.flash;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n && !i_port_rst_n);
    end else begin
      if (i_rst_n && i_credit) begin
        assume (returnable);
      end
      if (after_reset_r) begin
        assume (!i_cfg.flash);
      end else if (after_apply_r && change_r) begin
        assume (i_cfg.flash != flash_r);
      end else begin
        assume (i_cfg.flash == flash_r);
      end
    end
  end

  // Outputs
  always_comb begin
    if (!init_r) begin
      assert (mutant_apply == original_apply);
      assert (mutant_enable_clr == original_enable_clr);
      assert (mutant_shot == original_shot);
      assert (mutant_laser_fire == original_laser_fire);
      assert (mutant_laser_phase == original_laser_phase);
      assert (mutant_row == original_row);
      assert (mutant_busy == original_busy);
      assert (mutant_done == original_done);
    end
  end

  // Invariants for the induction
  // Every register agrees, and those without a reset wherever they are
  // read. The credits never pass the pool, and in a line the last row's
  // credits are still out, so in a line the sequencer never has every
  // credit back. That is the only state in which the mutant's busy flag
  // would differ.
  always_comb begin
    if (!init_r) begin
      assert (u_mutant.timer_r == u_original.timer_r);
      assert (u_mutant.in_line_r == u_original.in_line_r);
      assert (u_mutant.coarse_r == u_original.coarse_r);
      assert (u_mutant.rep_r == u_original.rep_r);
      assert (u_mutant.row_idx_r == u_original.row_idx_r);
      assert (u_mutant.parity_r == u_original.parity_r);
      assert (u_mutant.final_line_r == u_original.final_line_r);
      assert (u_mutant.run_lines_r == u_original.run_lines_r);
      assert (u_mutant.enable_r == u_original.enable_r);
      assert (u_mutant.apply_r == u_original.apply_r);
      assert (u_mutant.credit_r == u_original.credit_r);
      assert (u_mutant.open_lines_r == u_original.open_lines_r);
      assert (u_mutant.lfsr_r == u_original.lfsr_r);
      assert (u_mutant.wait_r == u_original.wait_r);
      assert (u_mutant.shot_r == u_original.shot_r);
      assert (u_mutant.enable_clr_r == u_original.enable_clr_r);
      assert (u_mutant.fired_r == u_original.fired_r);
      assert (u_mutant.settle_r == u_original.settle_r);
      assert (u_mutant.busy_r == u_original.busy_r);
      assert (u_mutant.done_r == u_original.done_r);
      if (u_original.wait_r) begin
        assert (u_mutant.delay_r == u_original.delay_r);
        assert (u_mutant.wait_sub_r == u_original.wait_sub_r);
        assert (u_mutant.wait_phase_r == u_original.wait_phase_r);
        assert (u_mutant.wait_final_r == u_original.wait_final_r);
        assert (u_mutant.wait_end_r == u_original.wait_end_r);
      end
      if (u_original.shot_r.fire) begin
        assert (u_mutant.fire_final_r == u_original.fire_final_r);
        assert (u_mutant.fire_end_r == u_original.fire_end_r);
      end

      assert (u_original.credit_r <= u_original.pool);
      if (u_original.in_line_r) begin
        assert (32'(u_original.credit_r) + NUM_CH <= 32'(u_original.pool));
      end
    end
  end

endmodule
