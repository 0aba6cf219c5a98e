// Sequencer runs of a fixed line count with the dither on
module tb_mutant_seq;
  import clm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_LINES = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  cfg_t              cfg;
  logic              enable = 1'b0;
  logic              enable_clr;
  logic              credit = 1'b0;
  logic              line_written = 1'b0;
  logic              apply;
  shot_t             shot;
  logic              laser_fire;
  logic  [SUB_W-1:0] laser_phase;
  logic  [ROW_W-1:0] row;
  logic              busy;
  logic              done;

  clm_seq u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_port_rst_n  (rst_n),
      .i_cfg         (cfg),
      .i_enable      (enable),
      .i_upd_pending (1'b0),
      .i_mode_change (1'b0),
      .o_apply       (apply),
      .o_enable_clr  (enable_clr),
      .i_credit      (credit),
      .i_line_written(line_written),
      .i_gates_idle  (1'b1),
      .i_bloom_idle  (1'b1),
      .o_shot        (shot),
      .o_laser_fire  (laser_fire),
      .o_laser_phase (laser_phase),
      .o_row         (row),
      .o_busy        (busy),
      .o_done        (done)
  );

  int errors = 0;

  // A fault that fails a check in every cycle would fill the disk
  localparam int ERROR_LIMIT = 10;

  always @(errors)
    if (errors >= ERROR_LIMIT)
      $fatal(1, "TEST FAILED: stopped after %0d errors", errors);

  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > int'(WATCHDOG_CYCLES)) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  // Lines and their credits
  int lines = 0;
  int owed = 0;
  int delayed_final = 0;
  bit start = 1'b0;
  int first_line = 0;

  always @(posedge clk) begin
    credit       <= 1'b0;
    line_written <= 1'b0;
    if (!rst_n) begin
      owed <= 0;
    end else if (owed > 0) begin
      credit <= 1'b1;
      owed   <= owed - 1;
    end
    if (rst_n && shot.fire && shot.phase.coarse && shot.phase.first) begin
      lines <= lines + 1;
    end
    if (rst_n && shot.fire && !shot.phase.coarse && shot.phase.last) begin
      line_written <= 1'b1;
      owed         <= owed + NUM_CH;
    end
    if (rst_n && row !== '0) begin
      errors++;
      $error("cycle %0d: o_row %0d in line mode", cycle, row);
    end
    if (enable_clr) begin
      enable <= 1'b0;
    end else if (start) begin
      enable <= 1'b1;
    end
  end

  // Fire delay of each line's last shot, so the check is known to reach it
  int slot_cycle = 0;

  always @(posedge clk) begin
    if (u_dut.shot_go) slot_cycle <= cycle;
    if (rst_n && shot.fire && !shot.phase.coarse && shot.phase.last && (cycle - slot_cycle > 2)) begin
      delayed_final <= delayed_final + 1;
    end
  end

  initial begin
    cfg           = '0;
    cfg.period    = 16'(PERIOD_MIN);
    cfg.kc        = 1;
    cfg.kf        = 1;
    cfg.dither_en = 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    for (int count = 1; count <= int'(MAX_LINES); count++) begin
      cfg.line_count = 16'(count);
      first_line = lines;
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      repeat (2) @(posedge clk);
      for (int t = 0; enable && t < (count + 2) * 3 * int'(PERIOD_MIN); t++) begin
        @(posedge clk);
      end
      repeat (4 * PERIOD_MIN) @(posedge clk);
      if (enable || (lines - first_line != count)) begin
        errors++;
        $error("line count %0d: %0d lines started, %0s", count, lines - first_line,
               enable ? "enable still set" : "enable cleared");
      end
    end

    if (delayed_final == 0) begin
      errors++;
      $error("no last fine shot fired with a dither delay");
    end
    $display("%0d runs, %0d last shots with a dither delay", MAX_LINES, delayed_final);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
