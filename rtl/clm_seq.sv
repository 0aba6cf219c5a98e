// Shot and line sequencer. A free-running timer marks a slot every active
// period, and each slot either carries the next shot of the current line,
// starts a new line when the run, the staged settings and the record credits
// allow it, or passes empty. In flash mode the shots of a line step through
// the rows, o_row follows the row of the next shot whenever every front end
// is idle, and a shot waits at its slot until its row has settled. The laser
// fires up to 31 cycles after the slot by the dither, and staged settings
// are applied only between lines, once blooming suppression is idle.
module clm_seq
  import clm_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_port_rst_n,
    input  cfg_t              i_cfg,
    input  logic              i_enable,
    input  logic              i_upd_pending,
    input  logic              i_mode_change,
    output logic              o_apply,
    output logic              o_enable_clr,
    input  logic              i_credit,
    input  logic              i_line_written,
    input  logic              i_gates_idle,
    input  logic              i_bloom_idle,
    output shot_t             o_shot,
    output logic              o_laser_fire,
    output logic  [SUB_W-1:0] o_laser_phase,
    output logic  [ROW_W-1:0] o_row,
    output logic              o_busy,
    output logic              o_done
);

  localparam int unsigned DELAY_W = DITHER_W - SUB_W;
  localparam int unsigned REP_W = 8;
  localparam int unsigned OPEN_W = 2;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS - 1);

  // The timer leaves reset two cycles after the pin and looks one cycle
  // ahead of the slot, so it starts at 958 to put the first slot 961 cycles
  // after the pin rises.
  localparam logic [15:0] TIMER_RST = RST_PERIOD - 16'(RST_STAGES);

  // Mode of the active settings
  logic                flash;
  logic [   ROW_W-1:0] last_row;
  logic [CREDIT_W-1:0] line_credits;
  logic [CREDIT_W-1:0] pool;

  assign flash        = (ROWS > 1) && i_cfg.flash;
  assign last_row     = flash ? LAST_ROW : '0;
  assign line_credits = flash ? CREDIT_W'(PIXELS) : CREDIT_W'(NUM_CH);
  assign pool         = flash ? CREDIT_W'(2 * PIXELS) : CREDIT_W'(2 * NUM_CH);

  // Shot timer
  // The timer stops at zero while the shot of its slot is held for the row,
  // and the slot follows in the cycle after the hold.
  logic [15:0] timer_r;
  logic        timer_done;
  logic        slot_next;
  logic        row_ok;

  assign timer_done = (timer_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r <= TIMER_RST;
    end else if (slot_next) begin
      timer_r <= i_cfg.period - 1'b1;
    end else if (!timer_done) begin
      timer_r <= timer_r - 1'b1;
    end
  end

  // Line state
  // The row, repeat and phase registers hold the next shot of the line, and
  // rest at the first shot of a line between lines.
  logic                  in_line_r;
  logic                  coarse_r;
  logic   [   REP_W-1:0] rep_r;
  logic   [   ROW_W-1:0] row_idx_r;
  logic                  parity_r;
  logic                  final_line_r;
  logic   [CREDIT_W-1:0] credit_r;
  logic   [  OPEN_W-1:0] open_lines_r;
  logic   [        15:0] run_lines_r;
  logic                  enable_r;
  logic                  apply_r;
  logic                  run_rise;
  logic                  restart;
  logic                  count_left;
  logic                  start_ok;
  logic                  shot_wanted;
  logic                  line_start;
  logic                  shot_go;
  logic                  shot_last;
  logic                  phase_end;
  logic   [   REP_W-1:0] rep_last;
  phase_t                shot_phase;
  logic                  run_final;

  // An EN rise starts a new count, so the line in progress, or a shot of it
  // still waiting to fire, is no longer the last of the run
  assign run_rise = i_enable && !enable_r;
  assign restart = run_rise && !line_start;
  assign count_left = (i_cfg.line_count == '0) || (run_lines_r < i_cfg.line_count) || run_rise;
  assign run_final    = (i_cfg.line_count != '0)
      && ((run_rise ? 16'd1 : run_lines_r + 1'b1) == i_cfg.line_count);

  // A line needs the run, no pending update, room for its records, and a
  // settled LFSR after an apply
  assign start_ok = !in_line_r && i_enable && count_left && !i_upd_pending && !apply_r
      && (credit_r >= line_credits);
  assign shot_wanted = in_line_r || start_ok;
  assign slot_next = timer_done && (!shot_wanted || row_ok);
  assign line_start = slot_next && start_ok;
  assign shot_go = slot_next && shot_wanted;

  assign rep_last = coarse_r ? i_cfg.kc - 1'b1 : i_cfg.kf - 1'b1;
  assign phase_end = (rep_r == rep_last) && (row_idx_r == last_row);
  assign shot_last = !coarse_r && phase_end;

  always_comb begin
    shot_phase.flash  = flash;
    shot_phase.row    = row_idx_r;
    shot_phase.coarse = coarse_r;
    shot_phase.first  = (rep_r == '0);
    shot_phase.last   = (rep_r == rep_last);
    shot_phase.parity = parity_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_line_r    <= 1'b0;
      coarse_r     <= 1'b1;
      rep_r        <= '0;
      row_idx_r    <= '0;
      parity_r     <= 1'b0;
      final_line_r <= 1'b0;
      run_lines_r  <= '0;
      enable_r     <= 1'b0;
      apply_r      <= 1'b0;
    end else begin
      enable_r <= i_enable;
      apply_r  <= o_apply;

      if (run_rise) begin
        run_lines_r  <= '0;
        final_line_r <= 1'b0;
      end
      if (line_start) begin
        run_lines_r  <= run_rise ? 16'd1 : run_lines_r + 1'b1;
        final_line_r <= run_final;
      end

      if (shot_go) begin
        if (shot_last) begin
          in_line_r <= 1'b0;
          coarse_r  <= 1'b1;
          rep_r     <= '0;
          row_idx_r <= '0;
          parity_r  <= ~parity_r;
        end else begin
          in_line_r <= 1'b1;
          if (row_idx_r != last_row) begin
            row_idx_r <= row_idx_r + 1'b1;
          end else if (phase_end) begin
            coarse_r  <= 1'b0;
            rep_r     <= '0;
            row_idx_r <= '0;
          end else begin
            rep_r     <= rep_r + 1'b1;
            row_idx_r <= '0;
          end
        end
      end
    end
  end

  // Record credits and lines not yet written to the output buffer
  // The pool is two lines of the active mode. A mode change is applied only
  // with every credit back, and the pool of the new mode is loaded then.
  logic credits_back;

  assign credits_back = (credit_r == pool);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r     <= CREDIT_W'(2 * NUM_CH);
      open_lines_r <= '0;
    end else begin
      if (o_apply && i_mode_change) begin
        credit_r <= flash ? CREDIT_W'(2 * NUM_CH) : CREDIT_W'(2 * PIXELS);
      end else begin
        credit_r <= credit_r + CREDIT_W'(i_credit) - (line_start ? line_credits : '0);
      end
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
  logic                 wait_end_r;
  logic                 fire_nxt;
  logic   [  SUB_W-1:0] fire_sub;
  phase_t               fire_phase;
  logic                 fire_final;
  logic                 fire_end;
  logic   [DELAY_W-1:0] go_delay;

  assign go_delay = dither[DITHER_W-1:SUB_W];

  always_comb begin
    fire_nxt   = 1'b0;
    fire_sub   = dither[SUB_W-1:0];
    fire_phase = shot_phase;
    fire_final = line_start ? run_final : final_line_r;
    fire_end   = shot_last;
    if (shot_go && go_delay == '0) begin
      fire_nxt = 1'b1;
    end else if (wait_r && delay_r == DELAY_W'(1)) begin
      fire_nxt   = 1'b1;
      fire_sub   = wait_sub_r;
      fire_phase = wait_phase_r;
      fire_final = wait_final_r;
      fire_end   = wait_end_r;
    end
    if (restart) begin
      fire_final = 1'b0;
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
      wait_end_r   <= shot_last;
    end else begin
      delay_r <= delay_r - 1'b1;
    end
    if (restart) begin
      wait_final_r <= 1'b0;
    end
  end

  // Shot and laser outputs, registered in the fire cycle
  shot_t shot_r;
  logic laser_r;
  logic [SUB_W-1:0] laser_phase_r;
  logic enable_clr_r;
  logic fire_final_r;
  logic fire_end_r;
  logic fired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shot_r       <= '0;
      enable_clr_r <= 1'b0;
      fired_r      <= 1'b0;
    end else begin
      shot_r.fire  <= fire_nxt;
      shot_r.sub   <= fire_nxt ? fire_sub : '0;
      shot_r.phase <= fire_nxt ? fire_phase : '0;
      enable_clr_r <= shot_r.fire && fire_end_r && fire_final_r && !run_rise;
      fired_r      <= shot_r.fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire_nxt) begin
      fire_final_r <= fire_final;
      fire_end_r   <= fire_end;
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

  // Row select
  // The target is the row of the next shot to fire, or row 0 between lines.
  // A shot waiting out its dither delay, or fired in this or the last cycle,
  // is not yet seen in every front end's idle flag, so it also keeps the row.
  logic [   ROW_W-1:0] row_r;
  logic [   ROW_W-1:0] target_row;
  logic [   ROW_W-1:0] row_nxt;
  logic                row_move;
  logic                shot_held;
  logic [SETTLE_W-1:0] settle_r;
  logic [SETTLE_W-1:0] settle_nxt;

  assign target_row = in_line_r ? row_idx_r : '0;
  assign shot_held = wait_r || shot_r.fire || fired_r;
  assign row_move = (target_row != row_r) && i_gates_idle && !shot_held;
  assign row_nxt = row_move ? target_row : row_r;

  // Cycles since the row changed, saturating, so the count in the slot
  // cycle must reach ROW_SETTLE
  always_comb begin
    if (row_move) begin
      settle_nxt = '0;
    end else if (settle_r == '1) begin
      settle_nxt = settle_r;
    end else begin
      settle_nxt = settle_r + 1'b1;
    end
  end

  assign row_ok = (row_nxt == row_idx_r) && (settle_nxt >= i_cfg.row_settle);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '1;
    end else begin
      settle_r <= settle_nxt;
    end
  end

  // The row pin takes the undelayed reset, as the laser pin does
  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      row_r <= '0;
    end else begin
      row_r <= row_nxt;
    end
  end

  assign o_row = row_r;

  // Apply between lines, once every started line has reached the buffer and
  // blooming suppression has handed over its last pixel, and for a mode
  // change once every record has left
  assign o_apply = i_upd_pending && !in_line_r && (open_lines_r == '0)
      && (!i_mode_change || credits_back) && i_bloom_idle;

  // Busy and done
  logic busy_r;
  logic busy_nxt;
  logic done_r;

  assign busy_nxt = in_line_r || shot_go || !credits_back || line_start || !i_bloom_idle;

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
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) credit_r <= pool);
  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) i_credit |-> !credits_back);
  a_open_lines :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_line_written |-> open_lines_r != '0);
  a_one_shot_waits :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) shot_go |-> !wait_r);
  a_apply_idle :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) o_apply |-> !shot_go);
  a_apply_bloom_idle :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) o_apply |-> i_bloom_idle);
  a_busy_bloom :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) !i_bloom_idle |=> o_busy);
  a_fire_pair :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) o_laser_fire == o_shot.fire);
  a_line_counts :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      line_start |-> i_cfg.kc != '0 && i_cfg.kf != '0);
  a_mode_change_empty :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_apply && i_mode_change |-> credits_back);
  a_line_mode_row :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_shot.fire && !o_shot.phase.flash |-> o_shot.phase.row == '0);
  a_flash_rows :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_shot.fire |-> 32'(o_shot.phase.row) < ROWS && (ROWS > 1 || !o_shot.phase.flash));
  a_row_idle :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) !i_gates_idle |=> $stable(o_row));
  a_row_shot :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_shot.fire |-> o_shot.phase.row == o_row);
  a_row_settled :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_laser_fire |-> settle_r >= i_cfg.row_settle);
  a_row_kept :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) o_laser_fire |=> $stable(
      o_row
  ) [* 2]);

endmodule
