// Sequencer testbench with a slot-level model of the line schedule
module tb_clm_seq;
  import clm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 300000;
  localparam int FIRST_SLOT = 961;
  localparam int WRITE_DELAY = 40;
  localparam int CREDIT_DELAY = 60;

  logic clk = 1'b0;
  logic rst_pin;
  logic rst_n;
  logic port_rst_n;

  always #5 clk = ~clk;

  clm_tb_reset u_reset (
      .i_clk       (clk),
      .i_rst_pin   (rst_pin),
      .o_rst_n     (rst_n),
      .o_port_rst_n(port_rst_n)
  );

  cfg_t              cfg;
  logic              enable;
  logic              pending;
  logic              apply;
  logic              enable_clr;
  logic              credit;
  logic              line_written;
  shot_t             shot;
  logic              laser_fire;
  logic  [SUB_W-1:0] laser_phase;
  logic              busy;
  logic              done;

  clm_seq u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_port_rst_n  (port_rst_n),
      .i_cfg         (cfg),
      .i_enable      (enable),
      .i_upd_pending (pending),
      .o_apply       (apply),
      .o_enable_clr  (enable_clr),
      .i_credit      (credit),
      .i_line_written(line_written),
      .o_shot        (shot),
      .o_laser_fire  (laser_fire),
      .o_laser_phase (laser_phase),
      .o_busy        (busy),
      .o_done        (done)
  );

  int errors = 0;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  // Cycle count relative to R, the first cycle with the pin high
  int cyc = -100;
  bit released = 0;

  always @(posedge clk) begin
    if (released) cyc <= cyc + 1;
    if (cyc > int'(WATCHDOG_CYCLES)) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cyc);
  end

  // Stimulus knobs, driven with nonblocking assignments
  bit   hold_credits = 0;
  cfg_t next_cfg;

  // Model state
  typedef struct {
    int cycle;
    int sub;
    phase_t phase;
    bit final_shot;
  } fire_t;

  fire_t expected_fires[$];
  int next_slot = FIRST_SLOT;
  bit in_line = 0;
  int shot_index = 0;
  bit parity = 0;
  int free_credits = 2 * NUM_CH;
  int open_lines = 0;
  int run_lines = 0;
  bit final_line = 0;
  bit enable_last = 0;
  bit apply_last = 0;
  logic [15:0] lfsr = 16'hACE1;
  int fires_seen = 0;
  int lines_seen = 0;
  int applies_seen = 0;
  int clears_seen = 0;
  int dones_seen = 0;
  int clear_due = -1;
  int write_due[$];
  int credit_due[$];

  always @(posedge clk) begin
    int c;
    c = cyc;
    if (released && c >= 0) begin
      if (enable && !enable_last) run_lines = 0;

      // Slot decision, taken on the inputs of the cycle before the slot
      if (c == next_slot - 1) begin
        bit go;
        bit start;
        go = 0;
        start = 0;
        if (in_line) begin
          go = 1;
        end else if (enable && (cfg.line_count == 0 || run_lines < cfg.line_count)
                     && !pending && !apply_last && free_credits >= int'(NUM_CH)) begin
          go = 1;
          start = 1;
          run_lines++;
          final_line = (cfg.line_count != 0) && (run_lines == cfg.line_count);
          free_credits -= NUM_CH;
          open_lines++;
          in_line = 1;
          shot_index = 0;
        end
        if (go) begin
          fire_t f;
          int d;
          d = cfg.dither_en ? int'(lfsr[7:0]) : 0;
          f.cycle = next_slot + d / 8;
          f.sub = d % 8;
          f.phase.coarse = shot_index < cfg.kc;
          f.phase.first = shot_index == 0 || shot_index == cfg.kc;
          f.phase.last = shot_index == cfg.kc - 1 || shot_index == cfg.kc + cfg.kf - 1;
          f.phase.parity = parity;
          f.final_shot = (shot_index == cfg.kc + cfg.kf - 1);
          if (f.final_shot && final_line) clear_due = f.cycle + 1;
          expected_fires.push_back(f);
          lfsr = (lfsr >> 1) ^ (lfsr[0] ? LFSR_TAPS : 16'h0);
          shot_index++;
          if (shot_index == cfg.kc + cfg.kf) begin
            in_line = 0;
            parity  = !parity;
          end
        end
        next_slot += cfg.period;
      end
      if (apply_last) lfsr = cfg.seed;

      // Apply at once between lines once every started line is written
      if (apply !== (pending && !in_line && open_lines == 0)) begin
        fail($sformatf("cycle %0d: o_apply %0b", c, apply));
      end
      apply_last = apply;
      if (apply) begin
        applies_seen++;
        pending <= 1'b0;
        cfg <= next_cfg;
      end

      // Fires in order and in time
      if (expected_fires.size() > 0 && expected_fires[0].cycle < c) begin
        fail($sformatf("cycle %0d: shot due in cycle %0d did not fire", c, expected_fires[0].cycle
             ));
        void'(expected_fires.pop_front());
      end
      if (laser_fire !== shot.fire) fail($sformatf("cycle %0d: laser and shot differ", c));
      if (laser_fire) begin
        fires_seen++;
        if (expected_fires.size() == 0 || expected_fires[0].cycle != c) begin
          fail($sformatf("cycle %0d: unexpected fire", c));
        end else begin
          fire_t f;
          f = expected_fires.pop_front();
          if (laser_phase !== 3'(f.sub) || shot.sub !== 3'(f.sub)) begin
            fail($sformatf("cycle %0d: phase %0d, expected %0d", c, laser_phase, f.sub));
          end
          if (shot.phase !== f.phase) begin
            fail($sformatf("cycle %0d: shot phase %b, expected %b", c, shot.phase, f.phase));
          end
          if (f.final_shot) begin
            lines_seen++;
            write_due.push_back(c + WRITE_DELAY);
            for (int i = 0; i < int'(NUM_CH); i++) credit_due.push_back(c + CREDIT_DELAY + 2 * i);
          end
        end
      end

      // End of a counted run
      if (enable_clr !== (c == clear_due))
        fail($sformatf("cycle %0d: o_enable_clr %0b", c, enable_clr));
      if (enable_clr) begin
        clears_seen++;
        enable <= 1'b0;
      end
      if (done) dones_seen++;

      // Lines reach the buffer, records leave later
      if (line_written) open_lines--;
      if (credit) free_credits++;
      line_written <= 1'b0;
      if (write_due.size() > 0 && write_due[0] == c) begin
        void'(write_due.pop_front());
        line_written <= 1'b1;
      end
      credit <= 1'b0;
      if (credit_due.size() > 0 && credit_due[0] <= c && !hold_credits) begin
        void'(credit_due.pop_front());
        credit <= 1'b1;
      end
      enable_last = enable;
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle();
    while (busy !== 1'b0 || expected_fires.size() != 0 || credit_due.size() != 0
           || write_due.size() != 0) begin
      @(posedge clk);
    end
    wait_cycles(4);
  endtask

  initial begin
    int seed;
    int lines_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cfg            = '0;
    cfg.kc         = 8'd2;
    cfg.kf         = 8'd3;
    cfg.period     = RST_PERIOD;
    cfg.line_count = '0;
    cfg.seed       = RST_SEED;
    cfg.dither_en  = 1'b1;
    next_cfg       = cfg;
    enable         = 1'b1;
    pending        = 1'b0;
    credit         = 1'b0;
    line_written   = 1'b0;
    rst_pin        = 1'b0;

    wait_cycles(5);
    rst_pin  <= 1'b1;
    released <= 1'b1;
    cyc      <= 0;

    // Free run from reset, the first slot at R + 961
    wait (lines_seen >= 3);

    // Withheld records stop the laser after two lines
    hold_credits <= 1'b1;
    lines_before = lines_seen;
    wait_cycles(12 * 5 * int'(RST_PERIOD));
    if (lines_seen > lines_before + 2) fail("lines ran without record credits");
    if (expected_fires.size() != 0) fail("shots pending while credits are held");
    hold_credits <= 1'b0;
    wait (lines_seen >= lines_before + 4);

    // Update requested in mid-line, applied after the started lines are written
    next_cfg        = cfg;
    next_cfg.period = 16'd1000;
    next_cfg.seed   = 16'h1234;
    @(posedge clk);
    while (!u_dut.in_line_r) @(posedge clk);
    pending <= 1'b1;
    wait (applies_seen == 1);
    lines_before = lines_seen;
    wait (lines_seen >= lines_before + 2);

    // Counted run of three lines, set up while idle
    enable <= 1'b0;
    wait_idle();
    next_cfg            = cfg;
    next_cfg.line_count = 16'd3;
    next_cfg.dither_en  = 1'b0;
    @(posedge clk);
    pending <= 1'b1;
    wait (applies_seen == 2);
    wait_cycles(3);
    lines_before = lines_seen;
    enable <= 1'b1;
    wait (clears_seen == 1);
    wait_idle();
    wait_cycles(4 * int'(RST_PERIOD));
    if (lines_seen != lines_before + 3)
      fail($sformatf("counted run gave %0d lines", lines_seen - lines_before));
    if (busy !== 1'b0) fail("busy after the run");
    if (dones_seen < 2) fail($sformatf("%0d done pulses", dones_seen));

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
