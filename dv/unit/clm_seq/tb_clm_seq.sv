// Sequencer testbench with a cycle-level model of the line schedule and the row select
module tb_clm_seq;
  import clm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2400000;
  localparam int FIRST_SLOT = 961;
  localparam int WRITE_DELAY = 40;
  localparam int CREDIT_DELAY = 60;

  // Front ends stay busy from the cycle after the fire to the end of the
  // gate and the beats still in their pipeline
  localparam int GATE_TAIL = 770;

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
  logic              mode_change;
  logic              apply;
  logic              enable_clr;
  logic              credit;
  logic              line_written;
  logic              gates_idle;
  logic              bloom_idle;
  shot_t             shot;
  logic              laser_fire;
  logic  [SUB_W-1:0] laser_phase;
  logic  [ROW_W-1:0] row;
  logic              busy;
  logic              done;

  clm_seq u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_port_rst_n  (port_rst_n),
      .i_cfg         (cfg),
      .i_enable      (enable),
      .i_upd_pending (pending),
      .i_mode_change (mode_change),
      .o_apply       (apply),
      .o_enable_clr  (enable_clr),
      .i_credit      (credit),
      .i_line_written(line_written),
      .i_gates_idle  (gates_idle),
      .i_bloom_idle  (bloom_idle),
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

  task automatic fail(string what);
    errors++;
    $error("%s", what);
    if (errors >= ERROR_LIMIT) $fatal(1, "TEST FAILED: stopped after %0d errors", errors);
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
  int   t0_of_row             [ROWS];
  int   idle_noise = 0;

  // Blooming suppression stays busy for bloom_tail cycles after each line is
  // written, and is idle throughout while bloom_tail is 0
  int   bloom_tail = 0;
  int   bloom_busy_until = -1;
  int   bloom_waits = 0;
  int   bloom_busy_cycles = 0;

  // The register block flags a staged MODE that differs from the active one
  assign mode_change = (ROWS > 1) && (next_cfg.flash != cfg.flash);

  // Model state
  typedef struct {
    int cycle;
    int sub;
    phase_t phase;
    bit final_shot;
  } fire_t;

  typedef struct {
    int first;
    int last;
  } window_t;

  fire_t expected_fires[$];
  window_t busy_windows[$];
  int next_slot = FIRST_SLOT;
  bit in_line = 0;
  bit line_flash = 0;
  int shot_index = 0;
  bit parity = 0;
  int free_credits = 2 * NUM_CH;
  int open_lines = 0;
  int run_lines = 0;
  bit final_line = 0;
  bit enable_last = 0;
  bit apply_last = 0;
  logic [15:0] lfsr = 16'hACE1;
  int model_row = 0;
  int row_since = -1000000;
  int last_fire = -1000000;
  int fires_seen = 0;
  int lines_seen = 0;
  int flash_lines_seen = 0;
  int applies_seen = 0;
  int clears_seen = 0;
  int dones_seen = 0;
  int clear_due = -1;

  // Slot and fire of the last shot of the line that ends the run, and where
  // the latest EN rise fell
  int final_slot = -1;
  int final_fire = -1;
  int rise_cycle = -1;
  bit rise_in_line = 0;
  bit rise_in_final = 0;
  bit rise_at_start = 0;
  int write_due[$];
  int credit_due[$];

  // Scenario counts, so each check is known to have been reached
  int row_changes = 0;
  int held_cycles = 0;
  int held_slots = 0;
  int held_starts = 0;
  int held_zero = 0;
  int mode_waits = 0;
  bit holding = 0;
  bit bloom_idle_last = 1;

  function automatic bit flash_mode();
    return (ROWS > 1) && cfg.flash;
  endfunction

  function automatic int line_records(bit flash);
    return flash ? int'(PIXELS) : int'(NUM_CH);
  endfunction

  // Front ends idle in cycle c
  function automatic bit model_idle(int c);
    foreach (busy_windows[i]) begin
      if (c >= busy_windows[i].first && c <= busy_windows[i].last) return 0;
    end
    return 1;
  endfunction

  // Row, phase and flags of shot k of a line, counted over all its shots
  function automatic fire_t line_shot(int k, bit flash);
    fire_t f;
    int rows;
    int kc;
    int kf;
    int j;
    int phase_shots;
    rows = flash ? ROWS : 1;
    kc = int'(cfg.kc);
    kf = int'(cfg.kf);
    f.phase.flash = flash;
    f.phase.coarse = k < rows * kc;
    j = f.phase.coarse ? k : k - rows * kc;
    phase_shots = f.phase.coarse ? kc : kf;
    f.phase.row = ROW_W'(j % rows);
    f.phase.first = j < rows;
    f.phase.last = j >= rows * (phase_shots - 1);
    f.phase.parity = parity;
    f.final_shot = (k == rows * (kc + kf) - 1);
    return f;
  endfunction

  always @(posedge clk) begin
    int c;
    c = cyc;
    if (released && c >= 0) begin
      bit in_flight;
      int target;

      // An EN rise starts a new count. The line in progress, or its last
      // shot still waiting to fire, is no longer the last of the run, and
      // the self-clear is dropped if the rise comes no later than that fire.
      if (enable && !enable_last) begin
        rise_cycle = c;
        rise_in_line = in_line;
        rise_in_final = final_line;
        rise_at_start = 0;
        run_lines = 0;
        final_line = 0;
        if (c < clear_due) clear_due = -1;
      end
      while (busy_windows.size() > 0 && busy_windows[0].last < c) void'(busy_windows.pop_front());

      // Row pin, then the row for the next cycle: it moves to the row of the
      // next shot to fire only while no shot is on its way and every front
      // end is idle
      if (row !== ROW_W'(model_row))
        fail($sformatf("cycle %0d: o_row %0d, expected %0d", c, row, model_row));
      in_flight = (c <= last_fire);
      target = 0;
      if (in_flight) target = model_row;
      else if (in_line) target = int'(line_shot(shot_index, line_flash).phase.row);
      if (target != model_row && !in_flight && gates_idle) begin
        model_row = target;
        row_since = c + 1;
        row_changes++;
      end

      // Slot decision, taken on the inputs of the cycle before the slot. A
      // shot whose row has not been shown for ROW_SETTLE cycles at the slot
      // holds the timer until it has.
      if (c >= next_slot - 1) begin
        bit start_ok;
        bit wanted;
        int shot_row;
        start_ok = !in_line && enable && (cfg.line_count == 0 || run_lines < cfg.line_count)
            && !pending && !apply_last && free_credits >= line_records(flash_mode());
        wanted = in_line || start_ok;
        shot_row = in_line ? int'(line_shot(shot_index, line_flash).phase.row) : 0;
        if (wanted && (shot_row != model_row || c + 1 - row_since < int'(cfg.row_settle))) begin
          held_cycles++;
          if (!holding) begin
            held_slots++;
            if (!in_line) held_starts++;
            if (cfg.row_settle == 0) held_zero++;
          end
          holding = 1;
        end else begin
          holding = 0;
          if (wanted) begin
            fire_t f;
            window_t w;
            int d;
            if (start_ok) begin
              if (c == rise_cycle) rise_at_start = 1;
              run_lines++;
              final_line = (cfg.line_count != 0) && (run_lines == cfg.line_count);
              line_flash = flash_mode();
              free_credits -= line_records(line_flash);
              open_lines++;
              in_line = 1;
              shot_index = 0;
            end
            d = cfg.dither_en ? int'(lfsr[7:0]) : 0;
            f = line_shot(shot_index, line_flash);
            f.cycle = c + 1 + d / 8;
            f.sub = d % 8;
            if (f.final_shot && final_line) begin
              clear_due  = f.cycle + 1;
              final_slot = c;
              final_fire = f.cycle;
            end
            expected_fires.push_back(f);
            last_fire = f.cycle;
            w.first = f.cycle + 1;
            w.last = f.cycle + ((f.sub + t0_of_row[f.phase.row]) >> 3) + GATE_TAIL +
                $urandom_range(idle_noise);
            busy_windows.push_back(w);
            lfsr = lfsr_step(lfsr);
            shot_index++;
            if (f.final_shot) begin
              in_line = 0;
              parity  = !parity;
            end
          end
          next_slot = c + 1 + int'(cfg.period);
        end
      end
      if (apply_last) lfsr = cfg.seed;

      // Apply at once between lines once every started line is written, and
      // for a mode change once every record has left
      begin
        bit all_back;
        bit expect_apply;
        all_back = free_credits == 2 * line_records(flash_mode());
        expect_apply = pending && !in_line && open_lines == 0 && (!mode_change || all_back)
            && bloom_idle;
        if (pending && !in_line && open_lines == 0 && (!mode_change || all_back) && !bloom_idle)
          bloom_waits++;
        if (pending && !in_line && open_lines == 0 && mode_change && !all_back) mode_waits++;
        if (apply !== expect_apply) fail($sformatf("cycle %0d: o_apply %0b", c, apply));
        apply_last = apply;
        if (apply) begin
          applies_seen++;
          if (mode_change) free_credits = 2 * line_records(!flash_mode());
          pending <= 1'b0;
          cfg <= next_cfg;
        end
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
            if (f.phase.flash) flash_lines_seen++;
            write_due.push_back(c + WRITE_DELAY);
            for (int i = 0; i < line_records(f.phase.flash); i++) begin
              credit_due.push_back(c + CREDIT_DELAY + 2 * i);
            end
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

      // BUSY follows every cycle in which blooming suppression is busy
      if (c > 0 && !bloom_idle_last && busy !== 1'b1) begin
        fail($sformatf("cycle %0d: BUSY low after blooming suppression was busy", c));
      end
      if (!bloom_idle) bloom_busy_cycles++;
      bloom_idle_last = bloom_idle;

      // Lines reach the buffer, records leave later
      if (line_written) begin
        open_lines--;
        if (bloom_tail > 0) bloom_busy_until = c + bloom_tail;
      end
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
      gates_idle <= model_idle(c + 1);
      bloom_idle <= !(c + 1 <= bloom_busy_until);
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

  // Staged settings applied through the update request
  task automatic request_update();
    int applies_then = applies_seen;
    @(posedge clk);
    pending <= 1'b1;
    wait (applies_seen == applies_then + 1);
  endtask

  // Counted runs with EN written 0 and then 1 at a chosen point
  typedef enum int {
    NO_TOGGLE,
    EARLIER_LINE,
    LINE_START,
    MID_LAST_LINE,
    WAIT_EARLY,
    WAIT_LATE,
    AT_FIRE,
    AFTER_FIRE
  } restart_t;

  function automatic logic [15:0] lfsr_step(logic [15:0] value);
    return (value >> 1) ^ (value[0] ? LFSR_TAPS : 16'h0);
  endfunction

  // A seed whose shot number 'shot' after the reload waits at least four
  // cycles, so that the rise can be placed inside the wait and in the fire
  // cycle with time to spare
  function automatic logic [15:0] seed_for(int shot, int start);
    for (int n = 0; n < 65536; n++) begin
      logic [15:0] seed;
      logic [15:0] value;
      seed = 16'(start + n);
      if (seed == '0) continue;
      value = seed;
      repeat (shot) value = lfsr_step(value);
      if (value[7:3] >= 5'd4) return seed;
    end
    $fatal(1, "no seed delays shot %0d", shot);
  endfunction

  task automatic rise_at(int target, string name);
    if (cyc > target - 1) fail($sformatf("%s: rise for cycle %0d set too late", name, target));
    while (cyc < target - 1) @(posedge clk);
    enable <= 1'b1;
  endtask

  task automatic restart_case(int count, restart_t kind, bit flash);
    string name;
    int shots;
    int lines_before;
    int clears_before;
    int lines_expected;
    int clears_expected;
    int old_slot;
    int old_fire;
    name = $sformatf("%s, LINE_COUNT %0d", kind.name(), count);
    if (flash) name = {name, ", flash"};
    shots = (flash ? int'(ROWS) : 1) * 5;

    enable <= 1'b0;
    wait_idle();
    next_cfg            = cfg;
    next_cfg.flash      = flash;
    next_cfg.kc         = 8'd2;
    next_cfg.kf         = 8'd3;
    next_cfg.period     = RST_PERIOD;
    next_cfg.line_count = 16'(count);
    next_cfg.dither_en  = 1'b1;
    next_cfg.row_settle = 8'd0;
    next_cfg.seed       = seed_for(count * shots - 1, 16'h1000 + 64 * count + 8 * int'(kind));
    request_update();
    wait_idle();
    final_slot = -1;
    final_fire = -1;
    old_slot = -1;
    old_fire = -1;
    rise_cycle = -1;
    lines_before = lines_seen;
    clears_before = clears_seen;
    @(posedge clk);
    enable <= 1'b1;

    // EN falls two shots into the line, and rises where the case puts it
    lines_expected  = count;
    clears_expected = 1;
    case (kind)
      EARLIER_LINE, LINE_START: wait (in_line && run_lines == 1 && shot_index == 2);
      NO_TOGGLE: ;
      default: wait (in_line && final_line && shot_index == 2);
    endcase
    if (kind != NO_TOGGLE) begin
      @(posedge clk);
      enable <= 1'b0;
    end
    case (kind)
      EARLIER_LINE, MID_LAST_LINE: begin
        wait_cycles(4);
        enable <= 1'b1;
        lines_expected = (kind == EARLIER_LINE) ? 1 + count : 2 * count;
      end
      LINE_START: begin
        wait (!in_line);
        rise_at(next_slot - 1, name);
        lines_expected = 1 + count;
        if (count == 1) clears_expected = 2;
      end
      WAIT_EARLY, WAIT_LATE, AT_FIRE, AFTER_FIRE: begin
        wait (final_fire >= 0);
        old_slot = final_slot;
        old_fire = final_fire;
        case (kind)
          WAIT_EARLY: rise_at(old_slot + 2, name);
          WAIT_LATE:  rise_at(old_fire - 1, name);
          AT_FIRE:    rise_at(old_fire, name);
          default:    rise_at(old_fire + 1, name);
        endcase
        lines_expected = (kind == AFTER_FIRE) ? count : 2 * count;
      end
      default: ;
    endcase

    // The run ends with EN cleared and no line after it
    wait (clears_seen == clears_before + clears_expected);
    wait_idle();
    wait_cycles(3 * int'(RST_PERIOD));

    // Where the rise fell
    case (kind)
      EARLIER_LINE:
      if (!rise_in_line || rise_in_final) fail($sformatf("%s: rise not in an earlier line", name));
      LINE_START: if (!rise_at_start) fail($sformatf("%s: rise not at a line start", name));
      MID_LAST_LINE:
      if (!rise_in_line || !rise_in_final) fail($sformatf("%s: rise not in the last line", name));
      WAIT_EARLY, WAIT_LATE:
      if (!(rise_cycle > old_slot && rise_cycle < old_fire))
        fail($sformatf(
             "%s: rise in cycle %0d, outside the wait from %0d to %0d",
             name,
             rise_cycle,
             old_slot,
             old_fire
             ));
      AT_FIRE:
      if (rise_cycle != old_fire)
        fail($sformatf("%s: rise in cycle %0d, fire in %0d", name, rise_cycle, old_fire));
      AFTER_FIRE:
      if (rise_cycle != old_fire + 1)
        fail($sformatf("%s: rise in cycle %0d, fire in %0d", name, rise_cycle, old_fire));
      default: ;
    endcase

    if (lines_seen - lines_before != lines_expected)
      fail($sformatf("%s: %0d lines, expected %0d", name, lines_seen - lines_before, lines_expected
           ));
    if (clears_seen - clears_before != clears_expected)
      fail($sformatf(
           "%s: %0d self-clears, expected %0d", name, clears_seen - clears_before, clears_expected
           ));
    if (enable !== 1'b0) fail($sformatf("%s: EN still set after the run", name));
    $display("%s: %0d lines, %0d self-clears, rise in cycle %0d", name, lines_seen - lines_before,
             clears_seen - clears_before, rise_cycle);
  endtask

  task automatic draw_t0();
    foreach (t0_of_row[r]) t0_of_row[r] = $urandom_range(1023);
    t0_of_row[$urandom_range(ROWS-1)] = 1023;
    $display("T0 of the rows: %p", t0_of_row);
  endtask

  initial begin
    int seed;
    int lines_before;
    int flash_before;
    int applies_before;
    int held_before;
    int changes_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cfg            = '0;
    cfg.kc         = 8'd2;
    cfg.kf         = 8'd3;
    cfg.period     = RST_PERIOD;
    cfg.line_count = '0;
    cfg.seed       = RST_SEED;
    cfg.dither_en  = 1'b1;
    cfg.row_settle = RST_ROW_SETTLE;
    next_cfg       = cfg;
    enable         = 1'b1;
    pending        = 1'b0;
    credit         = 1'b0;
    line_written   = 1'b0;
    gates_idle     = 1'b1;
    bloom_idle     = 1'b1;
    rst_pin        = 1'b0;
    draw_t0();

    wait_cycles(5);
    if (row !== '0) fail("o_row not 0 in reset");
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

    // Line mode never moves the row nor holds a shot
    if (row_changes != 0 || held_cycles != 0) begin
      fail($sformatf("line mode: %0d row changes, %0d held cycles", row_changes, held_cycles));
    end

    // Switch to flash mode with records still queued: the apply waits for
    // every credit, then the lines step through the rows
    next_cfg            = cfg;
    next_cfg.line_count = '0;
    next_cfg.dither_en  = 1'b1;
    next_cfg.period     = RST_PERIOD;
    @(posedge clk);
    pending <= 1'b1;
    wait (applies_seen == 3);
    enable <= 1'b1;
    wait (lines_seen >= lines_before + 5);
    hold_credits <= 1'b1;
    while (!(open_lines == 0 && !in_line && free_credits < 2 * line_records(0))) @(posedge clk);
    applies_before = applies_seen;
    next_cfg = cfg;
    next_cfg.flash = 1'b1;
    next_cfg.kc = 8'd1;
    next_cfg.kf = 8'd2;
    next_cfg.row_settle = 8'($urandom_range(8, 40));
    idle_noise = 150;
    @(posedge clk);
    pending <= 1'b1;
    wait_cycles(4 * int'(RST_PERIOD));
    if (ROWS > 1 && applies_seen != applies_before) fail("mode change applied with credits out");
    hold_credits <= 1'b0;
    wait (applies_seen == applies_before + 1);
    if (ROWS > 1 && mode_waits == 0) fail("no mode change waited for its credits");
    lines_before = lines_seen;
    flash_before = flash_lines_seen;
    wait (lines_seen >= lines_before + 3);

    // Withheld records stop flash lines after two lines of the mode
    hold_credits <= 1'b1;
    lines_before = lines_seen;
    wait_cycles(8 * 3 * int'(ROWS) * int'(RST_PERIOD));
    if (lines_seen > lines_before + 2) fail("flash lines ran without record credits");
    if (lines_seen < lines_before + 1) fail("no flash line ran on the credits left");
    hold_credits <= 1'b0;
    wait (lines_seen >= lines_before + 4);

    // No extra settle, and new T0 values
    draw_t0();
    next_cfg = cfg;
    next_cfg.row_settle = 8'd0;
    request_update();
    lines_before = lines_seen;
    wait (lines_seen >= lines_before + 3);
    if (ROWS > 1 && flash_lines_seen < flash_before + 8) begin
      fail($sformatf("%0d flash lines", flash_lines_seen - flash_before));
    end

    // Back to line mode, requested in mid-line with the longest settle. The
    // apply follows the last record, and the first line-mode shot at the
    // next slot waits for row 0 to settle.
    while (!in_line) @(posedge clk);
    applies_before = applies_seen;
    held_before = held_starts;
    lines_before = lines_seen;
    next_cfg = cfg;
    next_cfg.flash = 1'b0;
    next_cfg.row_settle = 8'd255;
    idle_noise = 0;
    @(posedge clk);
    pending <= 1'b1;
    wait (applies_seen == applies_before + 1);
    if (ROWS > 1 && lines_seen != lines_before + 1)
      fail("mode change applied before the line ended");
    lines_before = lines_seen;
    wait (lines_seen >= lines_before + 3);
    if (ROWS > 1 && held_starts == held_before) fail("first line-mode shot not held for row 0");

    // Line mode again, so neither the row nor a shot waits
    changes_before = row_changes;
    held_before = held_cycles;
    lines_before = lines_seen;
    wait (lines_seen >= lines_before + 3);
    if (row_changes != changes_before || held_cycles != held_before) fail("line mode held a shot");

    if (ROWS > 1) begin
      if (row_changes == 0 || held_slots == 0 || held_zero == 0) begin
        fail($sformatf(
             "flash mode: %0d row changes, %0d held slots, %0d with no settle",
             row_changes,
             held_slots,
             held_zero
             ));
      end
    end else if (row_changes != 0 || held_cycles != 0 || flash_lines_seen != 0) begin
      fail($sformatf(
           "build without flash mode: %0d row changes, %0d flash lines",
           row_changes,
           flash_lines_seen
           ));
    end
    // Blooming suppression still busy after the last line of a counted run
    // is written: the apply and BUSY wait for it, and DONE follows it
    begin
      int dones_before;
      int done_cycle;
      enable <= 1'b0;
      wait_idle();
      next_cfg            = cfg;
      next_cfg.line_count = 16'd2;
      request_update();
      bloom_tail = 700;
      applies_before = applies_seen;
      lines_before = lines_seen;
      enable <= 1'b1;
      wait (clears_seen == 2);
      while (open_lines != 0 || write_due.size() != 0) @(posedge clk);
      @(posedge clk);
      dones_before = dones_seen;
      if (bloom_idle !== 1'b0) fail("blooming suppression idle at the last write");
      next_cfg = cfg;
      next_cfg.line_count = '0;
      @(posedge clk);
      pending <= 1'b1;
      wait (applies_seen == applies_before + 1);
      if (cyc <= bloom_busy_until) fail("apply while blooming suppression was busy");
      while (dones_seen == dones_before) @(posedge clk);
      done_cycle = cyc;
      if (done_cycle <= bloom_busy_until)
        fail($sformatf(
             "DONE in cycle %0d, blooming suppression busy to %0d", done_cycle, bloom_busy_until));
      if (lines_seen != lines_before + 2)
        fail($sformatf("counted run with a bloom tail gave %0d lines", lines_seen - lines_before));
      if (bloom_waits == 0) fail("no apply waited for blooming suppression");
      $display("apply waited %0d cycles for blooming suppression, %0d cycles busy, DONE at %0d",
               bloom_waits, bloom_busy_cycles, done_cycle);
      bloom_tail = 0;
      wait_idle();
      enable <= 1'b1;
    end

    // EN written 0 and then 1 in counted runs, the front ends idle soon
    // after each shot, so that no line start waits for its row
    foreach (t0_of_row[r]) t0_of_row[r] = 0;
    for (int count = 1; count <= 3; count++) begin
      for (int kind = NO_TOGGLE; kind <= AFTER_FIRE; kind++) begin
        // A run of one line has no earlier line
        if (kind == EARLIER_LINE && count == 1) continue;
        restart_case(count, restart_t'(kind), 1'b0);
      end
    end
    if (ROWS > 1) begin
      for (int kind = NO_TOGGLE; kind <= AFTER_FIRE; kind++) begin
        restart_case(2, restart_t'(kind), 1'b1);
      end
    end
    enable <= 1'b0;
    wait_idle();
    next_cfg = cfg;
    next_cfg.flash = 1'b0;
    next_cfg.line_count = '0;
    request_update();
    enable <= 1'b1;

    $display("%0d lines, %0d in flash mode, %0d row changes, %0d held slots (%0d line starts)",
             lines_seen, flash_lines_seen, row_changes, held_slots, held_starts);
    $display("%0d cycles held, %0d slots held with no settle, %0d cycles of a mode change waiting",
             held_cycles, held_zero, mode_waits);

    // Reset during a flash line: the row pin leaves its row in the first reset cycle
    if (ROWS > 1) begin
      next_cfg = cfg;
      next_cfg.flash = 1'b1;
      next_cfg.row_settle = 8'd4;
      request_update();
      while (row === '0) @(posedge clk);
      released <= 1'b0;
      @(posedge clk);
      rst_pin <= 1'b0;
      @(posedge clk);
      @(negedge clk);
      if (row !== '0) fail("o_row kept its row in the first reset cycle");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
