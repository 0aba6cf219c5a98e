// Shot and line sequencer. A free-running timer marks a slot every active
// period, and each slot either carries the next shot of the current line,
// starts a new line when the run, the staged settings and the record credits
// allow it, or passes empty. The laser fires up to 31 cycles after the slot
// by the dither, and staged settings are applied only between lines.
module clm_seq
  import clm_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_port_rst_n,
    input  cfg_t              i_cfg,
    input  logic              i_enable,
    input  logic              i_upd_pending,
    output logic              o_apply,
    output logic              o_enable_clr,
    input  logic              i_credit,
    input  logic              i_line_written,
    output shot_t             o_shot,
    output logic              o_laser_fire,
    output logic  [SUB_W-1:0] o_laser_phase,
    output logic              o_busy,
    output logic              o_done
);

  localparam int unsigned CREDITS = 2 * NUM_CH;
  localparam int unsigned DELAY_W = DITHER_W - SUB_W;
  localparam int unsigned SHOT_IDX_W = 9;
  localparam int unsigned OPEN_W = 2;

  // The timer leaves reset two cycles after the pin and looks one cycle
  // ahead of the slot, so it starts at 958 to put the first slot 961 cycles
  // after the pin rises.
  localparam logic [15:0] TIMER_RST = RST_PERIOD - 16'(RST_STAGES);

  // Shot timer, slot in the cycle after the count reaches zero
  logic [15:0] timer_r;
  logic        slot_next;

  assign slot_next = (timer_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r <= TIMER_RST;
    end else if (slot_next) begin
      timer_r <= i_cfg.period - 1'b1;
    end else begin
      timer_r <= timer_r - 1'b1;
    end
  end

  // Line state
  logic                    in_line_r;
  logic   [SHOT_IDX_W-1:0] shot_idx_r;
  logic                    parity_r;
  logic                    final_line_r;
  logic   [  CREDIT_W-1:0] credit_r;
  logic   [    OPEN_W-1:0] open_lines_r;
  logic   [          15:0] run_lines_r;
  logic                    enable_r;
  logic                    apply_r;
  logic                    run_rise;
  logic                    count_left;
  logic                    line_start;
  logic                    shot_go;
  logic                    shot_last;
  logic   [SHOT_IDX_W-1:0] shot_idx;
  logic   [SHOT_IDX_W-1:0] coarse_shots;
  logic   [SHOT_IDX_W-1:0] line_shots;
  phase_t                  shot_phase;
  logic                    run_final;

  assign run_rise = i_enable && !enable_r;
  assign count_left = (i_cfg.line_count == '0) || (run_lines_r < i_cfg.line_count) || run_rise;
  assign run_final    = (i_cfg.line_count != '0)
      && ((run_rise ? 16'd1 : run_lines_r + 1'b1) == i_cfg.line_count);

  // A line needs the run, no pending update, room for its records, and a
  // settled LFSR after an apply
  assign line_start = slot_next && !in_line_r && i_enable && count_left && !i_upd_pending
      && !apply_r && (credit_r >= CREDIT_W'(NUM_CH));
  assign shot_go = (slot_next && in_line_r) || line_start;
  assign shot_idx = in_line_r ? shot_idx_r : '0;

  assign coarse_shots = SHOT_IDX_W'(i_cfg.kc);
  assign line_shots = SHOT_IDX_W'(i_cfg.kc) + SHOT_IDX_W'(i_cfg.kf);
  assign shot_last = (shot_idx == line_shots - 1'b1);

  always_comb begin
    shot_phase.coarse = (shot_idx < coarse_shots);
    shot_phase.first  = (shot_idx == '0) || (shot_idx == coarse_shots);
    shot_phase.last   = (shot_idx == coarse_shots - 1'b1) || shot_last;
    shot_phase.parity = parity_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_line_r    <= 1'b0;
      shot_idx_r   <= '0;
      parity_r     <= 1'b0;
      final_line_r <= 1'b0;
      run_lines_r  <= '0;
      enable_r     <= 1'b0;
      apply_r      <= 1'b0;
    end else begin
      enable_r <= i_enable;
      apply_r  <= o_apply;

      if (run_rise) begin
        run_lines_r <= '0;
      end
      if (line_start) begin
        run_lines_r  <= run_rise ? 16'd1 : run_lines_r + 1'b1;
        final_line_r <= run_final;
      end

      if (shot_go) begin
        if (shot_last) begin
          in_line_r  <= 1'b0;
          shot_idx_r <= '0;
          parity_r   <= ~parity_r;
        end else begin
          in_line_r  <= 1'b1;
          shot_idx_r <= shot_idx + 1'b1;
        end
      end
    end
  end

  // Record credits and lines not yet written to the output buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r     <= CREDIT_W'(CREDITS);
      open_lines_r <= '0;
    end else begin
      credit_r     <= credit_r + CREDIT_W'(i_credit) - (line_start ? CREDIT_W'(NUM_CH) : '0);
      open_lines_r <= open_lines_r + OPEN_W'(line_start) - OPEN_W'(i_line_written);
    end
  end

  // Dither
  logic [        15:0] lfsr_r;
  logic [DITHER_W-1:0] dither;

  assign dither = i_cfg.dither_en ? lfsr_r[DITHER_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r <= RST_SEED;
    end else if (apply_r) begin
      lfsr_r <= i_cfg.seed;
    end else if (shot_go) begin
      lfsr_r <= (lfsr_r >> 1) ^ (lfsr_r[0] ? LFSR_TAPS : '0);
    end
  end

  // Fire delay, a shot with delay k fires k cycles after its slot
  logic                 wait_r;
  logic   [DELAY_W-1:0] delay_r;
  logic   [  SUB_W-1:0] wait_sub_r;
  phase_t               wait_phase_r;
  logic                 wait_final_r;
  logic                 fire_nxt;
  logic   [  SUB_W-1:0] fire_sub;
  phase_t               fire_phase;
  logic                 fire_final;
  logic   [DELAY_W-1:0] go_delay;

  assign go_delay = dither[DITHER_W-1:SUB_W];

  always_comb begin
    fire_nxt   = 1'b0;
    fire_sub   = dither[SUB_W-1:0];
    fire_phase = shot_phase;
    fire_final = line_start ? run_final : final_line_r;
    if (shot_go && go_delay == '0) begin
      fire_nxt = 1'b1;
    end else if (wait_r && delay_r == DELAY_W'(1)) begin
      fire_nxt   = 1'b1;
      fire_sub   = wait_sub_r;
      fire_phase = wait_phase_r;
      fire_final = wait_final_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= 1'b0;
    end else if (shot_go && go_delay != '0) begin
      wait_r <= 1'b1;
    end else if (delay_r == DELAY_W'(1)) begin
      wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (shot_go) begin
      delay_r      <= go_delay;
      wait_sub_r   <= dither[SUB_W-1:0];
      wait_phase_r <= shot_phase;
      wait_final_r <= line_start ? run_final : final_line_r;
    end else begin
      delay_r <= delay_r - 1'b1;
    end
  end

  // Shot and laser outputs, registered in the fire cycle
  shot_t shot_r;
  logic laser_r;
  logic [SUB_W-1:0] laser_phase_r;
  logic enable_clr_r;
  logic fire_final_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shot_r       <= '0;
      enable_clr_r <= 1'b0;
    end else begin
      shot_r.fire  <= fire_nxt;
      shot_r.sub   <= fire_nxt ? fire_sub : '0;
      shot_r.phase <= fire_nxt ? fire_phase : '0;
      enable_clr_r <= shot_r.fire && shot_r.phase.last && !shot_r.phase.coarse && fire_final_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire_nxt) begin
      fire_final_r <= fire_final;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      laser_r       <= 1'b0;
      laser_phase_r <= '0;
    end else begin
      laser_r       <= fire_nxt;
      laser_phase_r <= fire_nxt ? fire_sub : '0;
    end
  end

  assign o_shot        = shot_r;
  assign o_laser_fire  = laser_r;
  assign o_laser_phase = laser_phase_r;
  assign o_enable_clr  = enable_clr_r;

  // Apply between lines, once every started line has reached the buffer
  assign o_apply       = i_upd_pending && !in_line_r && (open_lines_r == '0);

  // Busy and done
  logic busy_r;
  logic busy_nxt;
  logic done_r;

  assign busy_nxt = in_line_r || shot_go || (credit_r != CREDIT_W'(CREDITS)) || line_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
      done_r <= busy_r && !busy_nxt;
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;

  // Assertions
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) credit_r <= CREDIT_W'(CREDITS));
  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_credit |-> credit_r < CREDIT_W'(CREDITS));
  a_open_lines :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_line_written |-> open_lines_r != '0);
  a_one_shot_waits :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) shot_go |-> !wait_r);
  a_apply_idle :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) o_apply |-> !shot_go);
  a_fire_pair :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) o_laser_fire == o_shot.fire);

endmodule
