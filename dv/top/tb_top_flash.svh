// Flash mode: settings, scenes, runs across a mode change, and tests

// Flash-mode settings, each pixel with its own T0, CAL and a mask that
// keeps N SPADs
function automatic void flash_channels();
  cfg_random_channels();
  cfg.flash = 1;
  cfg.kc = $urandom_range(1, 2);
  cfg.kf = $urandom_range(1, 3);
  if (ci_form) begin
    cfg.kc = 1;
    cfg.kf = 1;
  end
  foreach (cfg.mask[p]) begin
    cfg.mask[p] = $urandom_range(0, 2) == 0 ? (1 << SPADS) - 1 : $urandom & ((1 << SPADS) - 1);
    while ($countones(cfg.mask[p]) < cfg.coinc_n) cfg.mask[p] |= 1 << $urandom_range(0, SPADS - 1);
  end
  cfg.clamp_all();
endfunction

// Returns in every pixel's own scene, and a hot SPAD in about a quarter of them
function automatic void scene_flash(int count, real photons, real sigma, real ambient = 2.0e-4);
  scene_clear();
  for (int p = 0; p < PIXELS; p++) begin
    clm_tb_scene sc;
    int gate;
    sc = spad.scene[p];
    sc.ambient = ambient;
    sc.dead_bins = 4;
    sc.crosstalk = 0.02;
    sc.afterpulse = 0.01;
    if ($urandom_range(0, 3) == 0) begin
      sc.hot.push_back($urandom_range(0, SPADS - 1));
      sc.hot_rate = 0.01;
    end
    gate = $urandom_range(200, 1500);
    for (int r = 0; r < count; r++) begin
      sc.add_return(real'(cfg.t0[p] + gate) + uniform() * 8.0, sigma, photons);
      gate = gate + 8 * (cfg.min_sep + cfg.boxcar) + $urandom_range(64, 4000 / count);
      if (gate > GATE_BINS - 200) break;
    end
  end
endfunction

// A run whose settings change once: lines with first, then lines with
// second. The second settings are staged before the run starts, and UPDATE
// is written after the first shot of the last line with first, so the
// apply comes at that line's end (and waits for an empty output FIFO when
// the mode changes). The period stays the same for the laser monitor.
int switch_update_fire;

task automatic switch_start(clm_tb_cfg first, int first_lines, clm_tb_cfg second, int second_lines);
  first.line_count = first_lines + second_lines;
  second.line_count = first.line_count;
  second.period = first.period;
  first.clamp_all();
  second.clamp_all();
  switch_update_fire = u_laser.fires + (first_lines - 1) * first.shots() + 1;
  configure(first);
  if (second_lines > 0) stage(second);
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
endtask

task automatic switch_update(clm_tb_cfg first, clm_tb_cfg second);
  wait_fire_total(switch_update_fire);
  u_laser.request(second.seed, second.dither_en, second.kc, second.kf, second.flash,
                  second.row_settle);
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0) | clm_tb_reg("CTRL_UPDATE", 0));
  flash_change_pending = second.flash != first.flash;
endtask

task automatic run_switch(clm_tb_cfg first, int first_lines, clm_tb_cfg second, int second_lines);
  switch_start(first, first_lines, second, second_lines);
  if (second_lines > 0) switch_update(first, second);
  wait_idle();
  flash_wait_row_zero();
endtask

// With one row MODE reads 0 and ignores writes, so a switch to flash mode
// leaves the staged settings of line mode as they were
int mode_writes_ignored = 0;

task automatic flash_mode_ignored(clm_tb_cfg c);
  if (ROWS > 1) return;
  apb.write(int'(REG_FLASH), 32'h1 | (32'(c.row_settle) << 8));
  apb.check(int'(REG_FLASH), 32'(c.row_settle) << 8);
  mode_writes_ignored++;
endtask

// o_row is back at 0 once the last gate of the run has closed
task automatic flash_wait_row_zero();
  while (cycle <= row_hold_until + ROW_SLACK && cycle < watchdog - 10) @(posedge clk);
  if (row !== '0) sb.fail($sformatf("cycle %0d: o_row %0d after the run", cycle, row));
endtask

// Lines of a run made ahead, with the scene drawn afresh for each
task automatic flash_make(clm_tb_cfg c, int count, int returns);
  clm_tb_cfg keep;
  keep = cfg;
  cfg  = c;
  repeat (count) begin
    scene_flash(returns, 10.0, 2.5);
    sb.make_line(c, spad);
  end
  cfg = keep;
endtask

// Line-mode settings for a switch, with the same period
function automatic clm_tb_cfg flash_line_mode(clm_tb_cfg from);
  clm_tb_cfg c;
  c = from.copy();
  c.flash = 0;
  c.kc = $urandom_range(2, 4);
  c.kf = $urandom_range(2, 4);
  c.seed = $urandom_range(1, 65535);
  return c;
endfunction

// Registers of flash mode
task automatic flash_registers();
  logic [31:0] build;
  logic [31:0] data;
  int stored[ROWS][NUM_CH];
  int c;
  build = NUM_CH | (SPADS << 8) | (WIN_MAX << 16) | (ZONES << 24) | (ROWS << 28);
  apb.check(clm_tb_reg("BUILD", 0), build);
  apb.check(int'(REG_FLASH), 32'(RST_ROW_SETTLE) << 8);
  apb.check(int'(REG_PIX_ROW), 0);

  // MODE exists only with more than one row
  apb.write(int'(REG_FLASH), 32'hFFFF_A5FF);
  apb.check(int'(REG_FLASH), (ROWS > 1 ? 32'h1 : 32'h0) | 32'hA500);
  apb.write(int'(REG_FLASH), 32'(RST_ROW_SETTLE) << 8);

  // A row at or above ROWS stores ROWS - 1
  for (int r = 0; r < 4; r++) begin
    apb.write(int'(REG_PIX_ROW), 32'hFFFF_FFFC | r);
    apb.check(int'(REG_PIX_ROW), r < ROWS ? r : ROWS - 1);
  end

  // Each row's pixels through the channel block
  for (int r = 0; r < ROWS; r++) begin
    apb.write(int'(REG_PIX_ROW), r);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      stored[r][ch] = $urandom_range(0, 1023);
      apb.write(clm_tb_reg("CH_T0", ch), stored[r][ch]);
    end
  end
  for (int r = ROWS - 1; r >= 0; r--) begin
    apb.write(int'(REG_PIX_ROW), r);
    for (int ch = 0; ch < NUM_CH; ch++) apb.check(clm_tb_reg("CH_T0", ch), stored[r][ch]);
  end

  // Each access takes the row stored at its access phase, and CH_ALARM
  // ignores it
  c = $urandom_range(0, NUM_CH - 1);
  apb.write(int'(REG_PIX_ROW), 0);
  apb.write(clm_tb_reg("CH_CAL", c), 32'h1234);
  apb.write(int'(REG_PIX_ROW), ROWS - 1);
  apb.write(clm_tb_reg("CH_CAL", c), 32'h0ABC);
  apb.write(clm_tb_reg("CH_MASK", c), 32'h1);
  apb.write(int'(REG_CH) + REG_CH_STRIDE * c + int'(REG_CH_ALARM), 32'h0003_0002);
  apb.write(int'(REG_PIX_ROW), 0);
  apb.check(clm_tb_reg("CH_CAL", c), ROWS > 1 ? 32'h1234 : 32'h0ABC);
  apb.check(clm_tb_reg("CH_MASK", c), ROWS > 1 ? 32'((1 << SPADS) - 1) : 32'h1);
  apb.check(int'(REG_CH) + REG_CH_STRIDE * c + int'(REG_CH_ALARM), 32'h0003_0002);
  apb.write(int'(REG_CH) + REG_CH_STRIDE * c + int'(REG_CH_ALARM), 0);
  apb.read(int'(REG_PIX_ROW), data);
  if (data !== 0) sb.fail($sformatf("PIX_ROW reads %08h after a write of 0", data));
endtask

// Tests

task automatic test_flash_line();
  flash_registers();
  flash_channels();
  scene_flash(2, 10.0, 2.5);
  run_lines(2);
  flash_wait_row_zero();
  check_counters("after two flash lines");
  if (sb.observe && sb.zone_loads != 2 * cfg.records())
    sb.fail($sformatf("%0d zone loads, expected %0d", sb.zone_loads, 2 * cfg.records()));
endtask

// Every pixel solid at N 1 and holdoff 8, so that every gate cycle has an
// accept. CFAR_K 0 lifts the one coarse peak over the threshold in one and
// two zones, so the fine histogram of that zone is compared as well. The
// coarse histograms are also read out through the readout.
task automatic test_flash_dense();
  int valid;
  clm_tb_line line;
  flash_channels();
  cfg.kc = 1;
  cfg.kf = 1;
  cfg.coinc_n = 1;
  cfg.holdoff = 8;
  cfg.blank = 0;
  cfg.cfar_k = 0;
  scene_clear();
  for (int p = 0; p < PIXELS; p++) spad.scene[p].solid = 1;
  u_mem.set_ready($urandom_range(50, 100), $urandom_range(50, 100), 1, $urandom_range(1, 16));
  dma_arm(dma_random_base(), '1);
  cfg.line_count = 1;
  cfg.clamp_all();
  sb.make_line(cfg, spad);
  line = sb.drive_q[$];
  configure(cfg);
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
  wait_idle();
  dma_finish("capture of the dense flash line");
  valid = 0;
  for (int p = 0; p < cfg.records(); p++) valid += $countones(line.zone_valid[p]);
  $display("valid zones of the dense line: %0d in %0d pixels, so %0d fine histograms compared",
           valid, cfg.records(), valid);
endtask

// The LFSR state k shots before state
function automatic logic [15:0] flash_lfsr_back(logic [15:0] state, int k);
  repeat (k) begin
    bit low;
    low   = state[15];
    state = ((state ^ (low ? LFSR_TAPS : 16'h0)) << 1) | 16'(low);
  end
  return state;
endfunction

// Zone and record latency. Row 0's last coarse shot has dither 255 and T0
// 1023, and row 1's follows with T0 0, so row 1's taps come soon after row
// 0's gate ends and row 0's zone load must come before them. After a
// dither of 255 the LFSR gives 127 or 255, never 0, so the smallest dither
// row 1 can have is 127. A second line without dither has T0 1023 and 0
// on the same rows. The settle time is 0 and the period 960.
task automatic test_flash_latency();
  clm_tb_line made[$];
  string scenes[$];
  zone_latency_wanted   = 1;
  record_latency_wanted = 1;
  for (int pass = 0; pass < 2; pass++) begin
    logic [15:0] target;
    int shot;
    int lines;
    flash_channels();
    cfg.kc = 2;
    cfg.kf = 2;
    cfg.period = PERIOD_MIN;
    cfg.row_settle = 0;
    cfg.coinc_n = 1;
    cfg.holdoff = 8;
    // Rows 0 and 1 each on one time zero, so their single-SPAD peaks are
    // confirmed by a neighbour flag of one SPAD
    if (cfg.sp_mode > 0) cfg.sp_n = 1;
    for (int c = 0; c < NUM_CH; c++) begin
      cfg.t0[c] = 1023;
      if (ROWS > 1) cfg.t0[NUM_CH+c] = 0;
    end
    cfg.dither_en = pass == 0;
    shot = cfg.rows() * (cfg.kc - 1);
    target = {7'($urandom), 1'b0, 8'hFF};
    cfg.seed = flash_lfsr_back(target, shot);
    $display("pass %0d: dither %s, SEED %04h", pass, pass == 0 ? $sformatf
             ("255 on shot %0d, then %0d", shot, (target >> 1) & 'hFF) : "off", cfg.seed);

    // Equal peaks every third coarse bin in the first line, dense counts
    // in the second. The CI form keeps the first line of the dither pass,
    // which carries the FM-3 shot, and the second line of the pass without
    // dither.
    lines = 0;
    if (!ci_form || pass == 0) begin
      scene_clear();
      for (int p = 0; p < PIXELS; p++)
      for (int g = 4; g < GATE_BINS; g += 24) begin
        spad.scene[p].fixed_coarse.push_back(cfg.t0[p] + g);
        spad.scene[p].fixed_fine.push_back(cfg.t0[p] + g);
      end
      sb.make_line(cfg, spad);
      made.push_back(sb.drive_q[$]);
      scenes.push_back($sformatf("pass %0d, peak", pass));
      lines++;
    end
    if (!ci_form || pass == 1) begin
      scene_clear();
      for (int p = 0; p < PIXELS; p++) spad.scene[p].ambient = 0.01;
      sb.make_line(cfg, spad);
      made.push_back(sb.drive_q[$]);
      scenes.push_back($sformatf("pass %0d, dense", pass));
      lines++;
    end
    cfg.line_count = lines;
    configure(cfg);
    apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
    wait_idle();
  end
  flash_wait_row_zero();

  // Latency of each line, to show which case sets the figures
  foreach (made[i]) begin
    longint zone;
    zone = -1;
    foreach (made[i].zone_latency[p])
    if (made[i].zone_latency[p] > zone) zone = made[i].zone_latency[p];
    $display("%s line: zone latency up to %0d, record latency %0d", scenes[i], zone,
             made[i].record_latency);
  end
endtask

// A stalled sink holds the laser after exactly two lines of the active mode.
// The wait covers the rest of the running line and four more slots.
task automatic flash_check_held(int started_before, clm_tb_cfg c, string where);
  repeat ((c.shots() + 4) * c.period) @(posedge clk);
  if (sb.started - started_before != 2)
    sb.fail($sformatf(
            "%s: %0d lines started with the sink stalled, expected 2",
            where,
            sb.started - started_before
            ));
  $display("%s: %0d lines started with the sink stalled", where, sb.started - started_before);
endtask

// Ready at 50 %, then a stalled sink across a switch in each direction
// with records queued (line, line, flash, flash, line, line)
task automatic test_flash_backpressure();
  clm_tb_cfg line_cfg;
  clm_tb_cfg flash_cfg;
  int started;
  int skipped;
  string to_flash;
  string to_line;
  to_flash = ROWS > 1 ? "line mode, switch to flash pending" : "line mode, MODE write ignored";
  to_line  = ROWS > 1 ? "flash mode, switch to line mode pending" : "line mode, second update";
  flash_channels();
  u_sink.set_random(50);
  scene_flash(ZONES, 10.0, 2.5);
  run_lines(ci_form ? 1 : 2);
  flash_wait_row_zero();

  flash_cfg = cfg.copy();
  line_cfg = flash_line_mode(flash_cfg);
  line_cfg.line_count = 6;
  flash_cfg.line_count = 6;
  flash_cfg.period = line_cfg.period;
  line_cfg.clamp_all();
  flash_cfg.clamp_all();
  flash_make(line_cfg, 2, ZONES);
  flash_make(flash_cfg, 2, ZONES);
  flash_make(line_cfg, 2, ZONES);

  // Line mode, stalled, with the switch to flash pending. With one row the
  // MODE write is ignored, so the apply needs no empty FIFO and lands once
  // the running line's records are queued, with the sink still stalled.
  u_sink.set_stall(1 << 30);
  started = sb.started;
  skipped = u_laser.skipped;
  configure(line_cfg);
  stage(flash_cfg);
  flash_mode_ignored(flash_cfg);
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
  wait_fire_total(u_laser.fires + line_cfg.shots() + 1);
  u_laser.first_fire_after = -1;
  u_laser.request(flash_cfg.seed, flash_cfg.dither_en, flash_cfg.kc, flash_cfg.kf, flash_cfg.flash,
                  flash_cfg.row_settle);
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0) | clm_tb_reg("CTRL_UPDATE", 0));
  flash_change_pending = ROWS > 1;
  flash_check_held(started, line_cfg, to_flash);
  check_status(to_flash, 1, ROWS > 1);

  // Released, then stalled again once the first flash line has fired
  started = sb.started;
  u_sink.set_always();
  while (u_laser.first_fire_after < 0 || sb.started == started) @(posedge clk);
  u_sink.set_stall(1 << 30);
  stage(line_cfg);
  wait_fire_total(u_laser.fires + flash_cfg.shots());
  u_laser.request(line_cfg.seed, line_cfg.dither_en, line_cfg.kc, line_cfg.kf, 0,
                  line_cfg.row_settle);
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0) | clm_tb_reg("CTRL_UPDATE", 0));
  flash_change_pending = ROWS > 1;
  flash_check_held(started, flash_cfg, to_line);
  check_status(to_line, 1, ROWS > 1);
  started = sb.started;
  u_sink.set_random(50);
  wait_idle();
  flash_wait_row_zero();
  if (sb.started - started != 2)
    sb.fail($sformatf("%0d line-mode lines after the switch, expected 2", sb.started - started));

  // Line mode alone, stalled, holds after two lines as before flash mode
  cfg = line_cfg.copy();
  scene_returns(ZONES, 10.0, 2.5);
  u_sink.set_stall(1 << 30);
  started = sb.started;
  run_lines(3, 0);
  flash_check_held(started, cfg, "line mode after the switches");
  u_sink.set_always();
  wait_idle();
  $display("slots passed without a shot: %0d", u_laser.skipped - skipped);
  if (u_laser.skipped == skipped) sb.fail("the stalled sink never held a line");
  check_status("after the run", 0, 0);
  if (ROWS == 1 && mode_writes_ignored != 1)
    sb.fail($sformatf("%0d MODE writes checked, expected 1", mode_writes_ignored));
endtask

// o_row in flash mode with long and short settle times, and at both switches
task automatic test_flash_row();
  clm_tb_cfg flash_cfg;
  clm_tb_cfg line_cfg;
  int holds;
  int changes;
  holds   = u_laser.holds;
  changes = row_changes;

  // A settle time of 255 holds every flash shot past its timer
  flash_channels();
  cfg.row_settle = 255;
  cfg.kc = 1;
  cfg.kf = 1;
  scene_flash(2, 10.0, 2.5);
  run_lines(2);
  flash_wait_row_zero();
  $display("settle 255: %0d slots held, %0d row changes", u_laser.holds - holds,
           row_changes - changes);
  if (ROWS > 1 && u_laser.holds == holds) sb.fail("no slot was held for the row select");

  // Flash to line mode, whose first gate opens at the slot on T0 0
  flash_channels();
  cfg.kc = 1;
  cfg.kf = 1;
  cfg.row_settle = $urandom_range(0, 1) ? 255 : $urandom_range(0, 40);
  flash_cfg = cfg.copy();
  line_cfg = flash_line_mode(flash_cfg);
  line_cfg.dither_en = 0;
  line_cfg.row_settle = $urandom_range(100, 255);
  for (int c = 0; c < NUM_CH; c++) line_cfg.t0[c] = 0;
  $display("flash mode at settle %0d, then line mode at settle %0d", flash_cfg.row_settle,
           line_cfg.row_settle);
  flash_make(flash_cfg, 1, 2);
  flash_make(line_cfg, 1, 2);
  run_switch(flash_cfg, 1, line_cfg, 1);

  // Line to flash mode
  line_cfg = flash_line_mode(flash_cfg);
  flash_cfg.row_settle = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 64);
  $display("line mode, then flash mode at settle %0d", flash_cfg.row_settle);
  flash_make(line_cfg, 1, 2);
  flash_make(flash_cfg, 1, 2);
  run_switch(line_cfg, 1, flash_cfg, 1);
  $display("%0d slots held, %0d row changes in the test", u_laser.holds - holds,
           row_changes - changes);
  if (ROWS > 1 && row_changes == changes) sb.fail("o_row never changed");
endtask

// Captures in flash mode, across a mode change in each direction, an
// overrun and an error response
task automatic test_flash_dma();
  clm_tb_cfg flash_cfg;
  clm_tb_cfg line_cfg;
  logic [NUM_CH-1:0] mask;
  dma_irq_setup();

  // Several masked channels, every row of each
  flash_channels();
  cfg.kc = $urandom_range(1, 2);
  cfg.kf = $urandom_range(1, 2);
  scene_flash(2, 10.0, 2.5, 2.0e-3);
  u_mem.set_ready($urandom_range(50, 100), $urandom_range(50, 100), 1, $urandom_range(1, 24));
  mask = dma_random_mask();
  if (NUM_CH > 2) while ($countones(mask) < 2) mask[$urandom_range(0, NUM_CH-1)] = 1'b1;
  dma_arm(dma_random_base(), mask);
  run_lines(1, 0);
  dma_finish("flash capture");
  wait_idle();

  // ARM in line mode before the line's last coarse shot, with the switch
  // to flash mode pending: the line-mode line is captured
  flash_channels();
  cfg.kc = 1;
  cfg.kf = 1;
  flash_cfg = cfg.copy();
  line_cfg = flash_line_mode(flash_cfg);
  flash_make(line_cfg, 1, 2);
  flash_make(flash_cfg, 1, 2);
  u_mem.set_ready(100, 100, 1, 8);
  switch_start(line_cfg, 1, flash_cfg, 1);
  wait_fire_total(switch_update_fire);
  dma_arm(dma_random_base(), dma_random_mask());
  switch_update(line_cfg, flash_cfg);
  dma_finish("ARM in line mode, switch to flash pending");
  if (u_mem.flash) sb.fail("the line-mode line was captured in flash layout");
  wait_idle();

  // ARM after a flash line's last coarse shot, with the switch to line
  // mode pending: the next line runs in line mode and is captured so
  flash_make(flash_cfg, 1, 2);
  flash_make(line_cfg, 1, 2);
  switch_start(flash_cfg, 1, line_cfg, 1);
  switch_update(flash_cfg, line_cfg);
  wait_fire_total(switch_update_fire - 1 + flash_cfg.coarse_shots());
  dma_arm(dma_random_base(), dma_random_mask());
  dma_finish("ARM after a flash line's last coarse shot, switch to line mode pending");
  if (u_mem.flash) sb.fail("the line after the switch was captured in flash layout");
  wait_idle();

  // ARM in a flash line's coarse shots with the switch to line mode
  // pending: the flash line is captured in its own layout
  flash_make(flash_cfg, 1, 2);
  flash_make(line_cfg, 1, 2);
  switch_start(flash_cfg, 1, line_cfg, 1);
  wait_fire_total(switch_update_fire);
  dma_arm(dma_random_base(), dma_random_mask());
  switch_update(flash_cfg, line_cfg);
  dma_finish("ARM in a flash line, switch to line mode pending");
  if (!u_mem.flash && ROWS > 1) sb.fail("the flash line was not captured in flash layout");
  wait_idle();
  flash_wait_row_zero();

  // Overrun: the memory stalls until every bank of the captured line is reclaimed
  begin
    logic [31:0] status;
    longint last_busy;
    longint done_read;
    int entry;
    longint last;
    flash_channels();
    cfg.kc = 1;
    cfg.kf = 1;
    scene_flash(2, 10.0, 2.5, 2.0e-3);
    dma_memory_reset_knobs();
    u_mem.set_stall(1);
    dma_arm(dma_random_base(), '1, 0);
    run_lines(3, 0);
    do begin
      @(posedge clk);
      entry = dma_line_after(dma_arm_cycle);
    end while ((entry < 0 || dma_first_pulse.size() < entry + 3) && cycle < watchdog - 10);
    last = 0;
    for (int c = 0; c < NUM_CH; c++) if (dma_reclaim(entry, c) > last) last = dma_reclaim(entry, c);
    while (cycle < last + 64) @(posedge clk);
    u_mem.set_ready(100, 100, 1, 8);
    dma_wait_end("flash overrun", status, last_busy, done_read);
    entry = dma_line_after(dma_arm_cycle);
    u_mem.check_idle("flash overrun");
    dma_check_overrun("flash overrun", entry, status, last_busy, done_read, NUM_CH <= 2);
    dma_irq_clear("flash overrun");
    u_mem.set_ready(100, 100, 1, 4);
    wait_idle();
  end

  // Error response in a row region above row 0
  begin
    logic [1:0] resp;
    logic [AXI_ADDR_W-1:0] base;
    logic [AXI_ADDR_W-1:0] error_addr;
    logic [AXI_ADDR_W-1:0] burst;
    logic [31:0] status;
    longint last_busy;
    longint done_read;
    int c;
    int p;
    flash_channels();
    cfg.kc = 1;
    cfg.kf = 1;
    scene_flash(2, 10.0, 2.5, 2.0e-3);
    dma_memory_reset_knobs();
    u_mem.set_ready($urandom_range(50, 100), $urandom_range(50, 100), 1, $urandom_range(8, 40));
    mask = dma_random_mask();
    base = dma_random_base();
    do c = $urandom_range(0, NUM_CH - 1); while (!mask[c]);
    p = $urandom_range(ROWS > 1 ? 1 : 0, ROWS - 1) * NUM_CH + c;
    error_addr = base + AXI_ADDR_W'(DMA_CH_BYTES * p + $urandom_range(0, DMA_CH_BYTES - 1));
    resp = $urandom_range(0, 1) ? DMA_RESP_SLVERR : DMA_RESP_DECERR;
    u_mem.set_error(resp, error_addr);
    dma_arm(base, mask);
    run_lines(1, 0);
    burst = dma_burst_of(p, error_addr);
    dma_wait_end("flash error response", status, last_busy, done_read);
    if (status[5:4] !== (resp == DMA_RESP_SLVERR ? 2'(DMA_SLVERR) : 2'(DMA_DECERR)))
      sb.fail($sformatf("flash error response: ERR %0d", status[5:4]));
    apb.check(int'(REG_DMA_ADDR), burst);
    u_mem.check_idle("flash error response");
    $display("error response at %08h in row %0d, burst %08h", error_addr, p / NUM_CH, burst);
    dma_irq_clear("flash error response");
    dma_memory_reset_knobs();
    wait_idle();
  end
endtask

// A flash line with every SPAD firing in every sub-phase (FM-2), against
// the statistics model. The listed form runs KC 1 and KF 3. Its line counts
// pass the widths of a build without rows only once a channel sees 683
// shots (2^26 singles with 16 SPADs, 2^19 accepts in any build), which
// +wide reaches with KC 1 and KF 170 (684 shots with four rows). +full
// runs KC = KF = 255.
task automatic test_flash_stat();
  bit full;
  bit wide;
  full = $test$plusargs("full");
  wide = $test$plusargs("wide");
  stat_begin(4'(1 << IRQ_STAT));
  cfg.flash = 1;
  cfg.kc = full ? 255 : 1;
  cfg.kf = full ? 255 : wide ? 170 : 3;
  cfg.coinc_n = 1;
  cfg.holdoff = 8;
  cfg.blank = 0;
  cfg.cfar_k = 'h30;
  foreach (cfg.mask[p])
    cfg.mask[p] = $urandom_range(0, 1) ? (1 << SPADS) - 1 : $urandom_range(1, (1 << SPADS) - 1);
  cfg.mask[0] = (1 << SPADS) - 1;
  cfg.clamp_all();
  watchdog = cycle + 2 * longint'(cfg.shots()) * (cfg.period + 300) + 100000;
  stat_write_period(1);
  stat_check("STAT_PERIOD written");

  sb.make_solid_line(cfg);
  stat_fired.push_back(sb.drive_q[$]);
  stat_ambient_run(stat_fired.size() - 1);
  cfg.line_count = 1;
  stat_configure();
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
  stat_wait_lines(1);
  stat_check("after the solid line");
  wait_idle();
  check_counters("after the solid line");
  $display("channel 0: line SINGLES %0d (2^26 is %0d), ACCEPTS %0d (2^19 is %0d), NORET %0d",
           stat_snap_model[0][0], 1 << 26, stat_snap_model[0][1], 1 << 19, stat_snap_model[0][2]);
  if ((wide || full) && ROWS == 4 && stat_snap_model[0][1] < (1 << 19))
    sb.fail("testbench: the line's accepts stayed within 19 bits");
  stat_end();
endtask

// A register write and a reset in mid flash gate, an access in the first
// cycle after the reset
task automatic test_flash_mid_gate();
  logic [31:0] coinc_reset;
  flash_channels();
  cfg.kc = 1;
  cfg.kf = 1;
  scene_flash(2, 10.0, 2.5);
  run_lines(2, 0);

  // Staging writes inside a gate of row 1
  wait_fires(ROWS > 1 ? 2 : 1);
  repeat (300) @(posedge clk);
  apb.write(clm_tb_reg("COINC", 0), 1 | (2 << 8) | (20 << 16));
  apb.write(int'(REG_FLASH), 32'h0000_6300);
  apb.write(int'(REG_PIX_ROW), ROWS - 1);
  apb.write(clm_tb_reg("CH_T0", 0), 500);
  apb.write(clm_tb_reg("CH_MASK", 0), 1);
  apb.check(clm_tb_reg("CH_T0", 0), 500);
  apb.write(int'(REG_PIX_ROW), 0);
  apb.check(clm_tb_reg("COINC", 0), 1 | (2 << 8) | (20 << 16));
  apb.check(int'(REG_FLASH), 32'h0000_6300);
  apb.check(clm_tb_reg("CH_T0", 0), ROWS > 1 ? cfg.t0[0] : 500);
  while (sb.lines_done < 1) @(posedge clk);

  // Reset inside a gate of the second line, on a row other than 0
  do wait_fires(1); while (ROWS > 1 && row === '0 && cycle < watchdog - 10);
  repeat (200) @(posedge clk);
  $display("cycle %0d: reset with o_row %0d", cycle, row);
  hold_reset(4, 1);
  coinc_reset = RST_COINC_N | (RST_WINDOW << 8) | (RST_HOLDOFF << 16);
  apb.check(int'(REG_PIX_ROW), 0);
  apb.check(int'(REG_FLASH), 32'(RST_ROW_SETTLE) << 8);
  apb.check(clm_tb_reg("COINC", 0), coinc_reset);
  apb.write(int'(REG_PIX_ROW), ROWS - 1);
  apb.check(clm_tb_reg("CH_T0", 0), 0);
  apb.check(clm_tb_reg("CH_MASK", 0), (1 << SPADS) - 1);
  apb.write(int'(REG_PIX_ROW), 0);
  if (row !== '0) sb.fail($sformatf("o_row %0d after reset", row));
  cfg.seed = $urandom_range(1, 65535);
  scene_flash(2, 10.0, 2.5);
  run_lines(1);
  flash_wait_row_zero();
endtask

// Mean hits of a line, above which a random run is thinned
localparam real FLASH_LINE_HITS = 2.5e5;

function automatic real flash_line_hits(clm_tb_cfg c);
  flash_line_hits = 0.0;
  for (int p = 0; p < c.records(); p++) flash_line_hits += spad.scene[p].mean_hits();
  flash_line_hits = flash_line_hits * (c.kc + c.kf);
endfunction

// Only the first line of a run may cut the shot counts, because the lines
// modelled before share the run's settings. A run that keeps its counts
// dims its scenes instead, so that flash lines with KC and KF above 1 fit
// the budget too.
function automatic void flash_random_scene(clm_tb_cfg c, bit first_line, bit keep_counts);
  real hits;
  scene_clear();
  for (int p = 0; p < PIXELS; p++) begin
    spad.scene[p].draw_random(c.t0[p], ZONES + 1);
    if ($urandom_range(0, 4) == 0) begin
      spad.scene[p].hot.push_back($urandom_range(0, SPADS - 1));
      spad.scene[p].hot_rate = log_uniform(1.0e-3, 0.1);
    end
  end
  for (int row = 0; row < c.rows(); row++) flow_random_reflector(c, row);
  hits = flash_line_hits(c);
  while (first_line && !keep_counts && hits > FLASH_LINE_HITS && c.kc + c.kf > 2) begin
    if (c.kc > c.kf) c.kc--;
    else c.kf--;
    hits = flash_line_hits(c);
  end
  while (hits > FLASH_LINE_HITS) begin
    for (int p = 0; p < PIXELS; p++) begin
      spad.scene[p].ambient  = spad.scene[p].ambient / 2.0;
      spad.scene[p].hot_rate = spad.scene[p].hot_rate / 2.0;
    end
    hits = flash_line_hits(c);
  end
endfunction

function automatic void flash_draw(clm_tb_cfg c, int period);
  c.draw_random();
  c.flash = $urandom_range(0, 1);
  c.kc = $urandom_range(1, c.flash ? 2 : 4);
  c.kf = $urandom_range(1, c.flash ? 3 : 5);
  flow_random_bloom(c);
  c.period = period;
  case ($urandom_range(
      0, 3
  ))
    0: c.row_settle = 0;
    1: c.row_settle = 255;
    default: c.row_settle = $urandom_range(1, 40);
  endcase
endfunction

// Lines of one setting, each with a scene of its own
task automatic flash_random_make(clm_tb_cfg c, int count, bit keep_counts, ref clm_tb_line made[$]);
  for (int i = 0; i < count; i++) begin
    flash_random_scene(c, i == 0, keep_counts);
    sb.make_line(c, spad);
    made.push_back(sb.drive_q[$]);
  end
endtask

// Flash lines of the test by their shot counts after thinning
int flash_k_lines[string];

function automatic void flash_k_count(clm_tb_cfg c, int lines);
  string key;
  if (!c.flash || lines == 0) return;
  key = $sformatf("KC %0d KF %0d", c.kc, c.kf);
  if (!flash_k_lines.exists(key)) flash_k_lines[key] = 0;
  flash_k_lines[key] += lines;
endfunction

// Runs that mix modes, settings and sink timing, some with a mode change
// in mid-run. With one row every run is in line mode, and each switch
// writes MODE 1, which must read 0 and change nothing. The last run
// starts in flash mode if no earlier one did, and switches if no earlier
// one did. Two flash settings in three keep their shot counts, and the
// last run keeps KC and KF of 2 or more if no earlier flash line had both.
task automatic test_flash_random();
  int runs;
  int period;
  int modes[2];
  int switches;
  int wide_k;
  clm_tb_line made[$];
  wide_k = 0;
  runs   = $urandom_range(3, 4);
  if (ci_form) runs = 2;
  period = $urandom_range(PERIOD_MIN, 1100);
  modes = '{0, 0};
  switches = 0;
  irq_check = 1;
  apb.write(clm_tb_reg("IRQ_ENABLE", 0), $urandom & 'h1);
  for (int run = 0; run < runs; run++) begin
    clm_tb_cfg first;
    clm_tb_cfg second;
    int first_lines;
    int second_lines;
    bit first_keep;
    bit second_keep;
    first = new();
    flash_draw(first, period);
    first_keep = $urandom_range(0, 2) != 0;
    if (run == runs - 1 && modes[1] == 0 && !first.flash) begin
      first.flash = 1;
      first.kc = $urandom_range(1, 2);
      first.kf = $urandom_range(1, 3);
    end
    if (ROWS > 1 && run == runs - 1 && wide_k == 0) begin
      first.flash = 1;
      first.kc = 2;
      first.kf = $urandom_range(2, 3);
      first_keep = 1;
    end
    first.clamp_all();
    first_lines  = $urandom_range(1, 2);
    second_lines = $urandom_range(0, 1);
    if (run == runs - 1 && switches == 0) second_lines = 1;
    second = first;
    second_keep = first_keep;
    if (second_lines > 0) begin
      second = new();
      flash_draw(second, period);
      if ($urandom_range(0, 2) != 0) second.flash = !first.flash;
      second_keep = $urandom_range(0, 2) != 0;
      second.clamp_all();
      switches++;
    end

    // Line mode cuts its counts as before
    first_keep  = first_keep && first.flash;
    second_keep = second_keep && second.flash;
    made.delete();
    cfg = first;
    flash_random_make(first, first_lines, first_keep, made);
    if (second_lines > 0) begin
      cfg = second;
      flash_random_make(second, second_lines, second_keep, made);
    end
    cfg = first;

    // Every line's model against the settings that will be written
    foreach (made[i]) begin
      clm_tb_cfg written;
      written = i < first_lines ? first : second;
      if (made[i].cfg.kc != written.kc || made[i].cfg.kf != written.kf)
        sb.fail($sformatf(
                "run %0d line %0d: modelled with KC %0d KF %0d, written KC %0d KF %0d",
                run,
                made[i].index,
                made[i].cfg.kc,
                made[i].cfg.kf,
                written.kc,
                written.kf
                ));
    end
    $display(
        "run %0d: %0d lines in %s mode (KC %0d KF %0d settle %0d%s), then %0d in %s mode (KC %0d KF %0d settle %0d%s)",
        run, first_lines, first.flash ? "flash" : "line", first.kc, first.kf, first.row_settle,
        first_keep ? ", counts kept" : "", second_lines, second.flash ? "flash" : "line",
        second.kc, second.kf, second.row_settle, second_keep ? ", counts kept" : "");
    modes[first.flash]++;
    if (second_lines > 0) modes[second.flash]++;
    flash_k_count(first, first_lines);
    flash_k_count(second, second_lines);
    if (first.flash && first.kc > 1 && first.kf > 1) wide_k += first_lines;
    if (second.flash && second.kc > 1 && second.kf > 1) wide_k += second_lines;

    case ($urandom_range(
        0, 5
    ))
      0, 1: u_sink.set_always();
      2: begin
        int stall;
        stall = $urandom_range(2000, 30000);
        $display("  sink stalled for %0d cycles", stall);
        u_sink.set_stall(stall);
      end
      default: begin
        int percent;
        percent = $urandom_range(5, 100);
        $display("  sink ready in %0d%% of cycles", percent);
        u_sink.set_random(percent);
      end
    endcase
    watchdog = cycle + 8 * longint'(first_lines * first.shots() + second_lines * second.shots()) *
        period + 200000;
    switch_start(first, first_lines, second, second_lines);
    if (second_lines > 0) begin
      flash_mode_ignored(second);
      switch_update(first, second);
    end
    wait_idle();
    flash_wait_row_zero();
    cfg = second_lines > 0 ? second : first;
    u_sink.set_always();
  end
  wait_quiet(3);
  check_status("after the random flash runs", 0, 0);
  check_counters("after the random flash runs");
  check_staged(cfg);
  $display("runs in line mode %0d, in flash mode %0d, MODE writes ignored %0d", modes[0], modes[1],
           mode_writes_ignored);
  foreach (flash_k_lines[key]) $display("flash lines with %s: %0d", key, flash_k_lines[key]);
  $display("flash lines with KC and KF above 1: %0d", wide_k);
  if (ROWS > 1 && modes[1] == 0) sb.fail("no run in flash mode");
  if (ROWS > 1 && wide_k == 0) sb.fail("no flash line with KC and KF above 1");
  if (ROWS == 1 && (modes[1] != 0 || mode_writes_ignored != switches))
    sb.fail($sformatf("%0d MODE writes checked in %0d switches", mode_writes_ignored, switches));
endtask
