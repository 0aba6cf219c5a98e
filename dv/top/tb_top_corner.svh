// Flash-mode corners of the run control, for coverage

// An endless flash run stopped by EN, EN cleared and set again inside a
// flash line, an apply between flash lines that keeps the mode, and a
// counted flash run that clears EN itself
task automatic test_flash_run_control();
  clm_tb_cfg first;
  clm_tb_cfg second;
  int length;
  int skipped;
  int enable;
  enable = clm_tb_reg("CTRL_EN", 0);

  // EN cleared in the second line of an endless run
  flash_channels();
  cfg.line_count = 0;
  cfg.clamp_all();
  length = cfg.shots();
  scene_flash(2, 10.0, 2.5);
  repeat (2) sb.make_line(cfg, spad);
  configure(cfg);
  apb.write(clm_tb_reg("CTRL", 0), enable);
  wait_fires(length + 2);
  apb.write(clm_tb_reg("CTRL", 0), 0);
  apb.check(clm_tb_reg("CTRL", 0), 0);
  wait_idle();
  flash_wait_row_zero();
  wait_quiet(3);
  check_status("after EN cleared in a flash line", 0, 0);

  // EN cleared and set again within a line, then cleared in the next
  scene_flash(2, 10.0, 2.5);
  repeat (2) sb.make_line(cfg, spad);
  apb.write(clm_tb_reg("CTRL", 0), enable);
  wait_fires(2);
  skipped = u_laser.skipped;
  apb.write(clm_tb_reg("CTRL", 0), 0);
  apb.write(clm_tb_reg("CTRL", 0), enable);
  wait_fires(length - 1);
  if (u_laser.skipped != skipped)
    sb.fail($sformatf("%0d slots passed between the flash lines", u_laser.skipped - skipped));
  wait_fires(1);
  apb.write(clm_tb_reg("CTRL", 0), 0);
  wait_idle();
  flash_wait_row_zero();
  wait_quiet(3);
  check_status("after the second stop", 0, 0);

  // An apply between flash lines with new settings in the same mode
  flash_channels();
  first = cfg.copy();
  flash_channels();
  second = cfg.copy();
  second.row_settle = $urandom_range(0, 1) ? 0 : $urandom_range(1, 255);
  $display("flash KC %0d KF %0d settle %0d, then KC %0d KF %0d settle %0d", first.kc, first.kf,
           first.row_settle, second.kc, second.kf, second.row_settle);
  flash_make(first, 2, 2);
  flash_make(second, 1, 2);
  run_switch(first, 2, second, 1);
  check_status("after the apply in flash mode", 0, 0);

  // A counted run reads EN 0 once it is over
  cfg = second.copy();
  scene_flash(2, 10.0, 2.5);
  run_lines(2);
  flash_wait_row_zero();
  wait_quiet(3);
  apb.check(clm_tb_reg("CTRL", 0), 0);
  check_status("after a counted flash run", 0, 0);
  check_counters("after the flash runs");
endtask

// A held line takes the first slot that comes more than ROOM_DELAY cycles
// after the beat that returns its room. The specification gives no figure,
// and the sequencer was seen to start a line at a slot three cycles after
// that beat and not at one two cycles after it.
localparam int ROOM_DELAY = 2;

// A stalled sink in flash mode. Two lines start and the third is held
// before its first shot, also after the sink has taken fewer records than
// a flash line needs (enough for a line-mode line). Once the sink takes
// the first line's last record, the held line starts at the next slot.
task automatic test_flash_credit_hold();
  int started;
  int skipped;
  int fires;
  int need;
  int partial;
  int returned_before;
  int returned;
  int lines_before;
  int lead;
  longint room;
  longint target_slot;
  longint start_slot;

  flash_channels();
  cfg.kc = 1;
  cfg.kf = 1;
  cfg.row_settle = $urandom_range(0, 64);
  cfg.line_count = 4;
  cfg.clamp_all();
  need = cfg.records();
  partial = ROWS > 1 ? NUM_CH : need / 2;
  $display("%s mode, %0d records a line, settle %0d", cfg.flash ? "flash" : "line", need,
           cfg.row_settle);
  flash_make(cfg, 4, ZONES);

  // Two lines with the sink stalled, then four slots without a shot
  u_sink.set_stall(1 << 30);
  started = sb.started;
  skipped = u_laser.skipped;
  fires = u_laser.fires;
  returned_before = sb.returned;
  configure(cfg);
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
  wait_fire_total(fires + 2 * cfg.shots());
  repeat (4 * cfg.period + ROW_SLACK) @(posedge clk);
  if (sb.started - started != 2)
    sb.fail($sformatf("%0d lines started with the sink stalled, expected 2", sb.started - started));
  if (u_laser.skipped - skipped < 3)
    sb.fail($sformatf("%0d slots passed with the sink stalled", u_laser.skipped - skipped));
  if (tvalid !== 1'b1) sb.fail("no record offered while the line was held");
  if (row !== '0) sb.fail($sformatf("o_row %0d while the line was held", row));
  check_status("held for room", 1, 0);

  // The sink takes some records, fewer than a line needs
  u_sink.set_always();
  while (sb.returned - returned_before < partial && cycle < watchdog - 10) @(posedge clk);
  u_sink.set_stall(1 << 30);
  repeat (4) @(posedge clk);
  returned = sb.returned - returned_before;
  skipped  = u_laser.skipped;
  repeat (3 * cfg.period) @(posedge clk);
  $display("room for %0d records returned, %0d needed: %0d slots passed", returned, need,
           u_laser.skipped - skipped);
  if (returned >= need || returned < partial)
    sb.fail($sformatf("testbench: %0d records taken, meant %0d to %0d", returned, partial, need - 1
            ));
  if (sb.started - started != 2)
    sb.fail($sformatf("a line started with room for %0d records of %0d", returned, need));
  if (u_laser.skipped - skipped < 2)
    sb.fail($sformatf("%0d slots passed after the partial release", u_laser.skipped - skipped));

  // Released so that the first line's last beat comes up to 24 cycles
  // before a slot, at one beat a cycle. The held line starts at the first
  // slot after its room is back.
  lead = $urandom_range(0, 24);
  target_slot = u_laser.next_slot;
  while (target_slot - cycle < cfg.line_beats() - sb.beat_index + lead + 8)
    target_slot += cfg.period;
  while (cycle < target_slot - (cfg.line_beats() - sb.beat_index) - lead) @(posedge clk);
  lines_before = sb.lines_done;
  u_sink.set_always();
  while (sb.lines_done == lines_before && cycle < watchdog - 10) @(posedge clk);
  room = sb.line_end_cycle;
  while (sb.started - started < 3 && cycle < watchdog - 10) @(posedge clk);
  start_slot = u_laser.last_slot;
  $display(
      "room back in cycle %0d, %0d cycles before the slot aimed at, the held line's slot in cycle %0d",
      room, target_slot - room, start_slot);
  if (start_slot <= room || start_slot > room + ROOM_DELAY + cfg.period)
    sb.fail($sformatf(
            "held line started in the slot of cycle %0d, room back in cycle %0d", start_slot, room
            ));
  wait_idle();
  flash_wait_row_zero();
  wait_quiet(3);
  if (sb.started - started != 4)
    sb.fail($sformatf("%0d lines ran, expected 4", sb.started - started));
  check_status("after the run", 0, 0);
  check_counters("after the held run");
endtask

// A lit flash line's last beat can come up to about 70 cycles later than
// in the line alone that timed it, so its switch aims the first slot after
// the apply SETTLE_MARGIN cycles before row 0 has settled. Where the last
// beat leaves no room for that, the slot is aimed RECORD_SLACK cycles past
// it. A slot less than APPLY_GAP cycles after the last beat may fall in
// the apply's two cycles, so either it or the next one may serve.
localparam int SETTLE_MARGIN = 8;
localparam int RECORD_SLACK = 40;
localparam int APPLY_GAP = 4;

// Cycle of a line-mode shot whose slot comes at cycle slot_cycle, with row
// 0 shown from cycle row_zero
function automatic longint settle_fire(longint slot_cycle, longint row_zero, int settle);
  return slot_cycle < row_zero + settle ? row_zero + settle : slot_cycle;
endfunction

// A flash line at ROW_SETTLE 0 without dither, then a line-mode line at
// ROW_SETTLE 255 with T0 0, whose first shot is checked against o_row. A
// dark flash line runs at P = 960, and its last beat follows o_row's return
// to 0 by a few cycles. A lit one has T0 1023 on the last pixel only, so
// the other pixels of the last row are ranged while its gate is still
// open, and its period comes from a run of the same line alone. Returns
// whether the line-mode slot was held.
task automatic settle_switch(input bit lit, output bit held);
  clm_tb_cfg flash_cfg;
  clm_tb_cfg line_cfg;
  longint slot;
  longint row_zero;
  longint record_end;
  longint settle_end;
  longint first_slot;
  longint expected;
  longint fire;
  int holds;
  int changes;

  flash_channels();
  cfg.kc = 1;
  cfg.kf = 1;
  cfg.dither_en = 0;
  cfg.row_settle = 0;
  cfg.period = PERIOD_MIN;
  foreach (cfg.t0[p]) cfg.t0[p] = 0;
  if (lit) cfg.t0[PIXELS-1] = 1023;
  flash_cfg = cfg.copy();

  // Timing of the lit line alone
  if (lit) begin
    scene_flash(2, 10.0, 2.5);
    run_lines(1, 0);
    wait_fires(cfg.shots());
    slot = u_laser.last_slot;
    while (row !== '0 && cycle < watchdog - 10) @(posedge clk);
    repeat (2) @(posedge clk);
    row_zero = u_laser.row_since;
    wait_idle();
    record_end = sb.line_end_cycle - slot;
    settle_end = row_zero - slot + 255 - SETTLE_MARGIN;
    flash_cfg.period = ROWS > 1 && settle_end >= record_end + APPLY_GAP + SETTLE_MARGIN ?
        settle_end : record_end + RECORD_SLACK;
    if (flash_cfg.period < PERIOD_MIN) flash_cfg.period = PERIOD_MIN;
    $display("lit flash line alone: last beat at slot + %0d", record_end);
  end

  // The flash line, then the line-mode line
  line_cfg = flash_line_mode(flash_cfg);
  line_cfg.dither_en = 0;
  line_cfg.row_settle = 255;
  for (int c = 0; c < NUM_CH; c++) line_cfg.t0[c] = 0;
  if (lit) begin
    flash_make(flash_cfg, 1, 2);
  end else begin
    scene_clear();
    sb.make_line(flash_cfg, spad);
  end
  flash_make(line_cfg, 1, 2);
  holds = u_laser.holds;
  changes = row_changes;
  u_laser.first_fire_after = -1;
  switch_start(flash_cfg, 1, line_cfg, 1);
  switch_update(flash_cfg, line_cfg);
  wait_fire_total(switch_update_fire - 1 + flash_cfg.shots());
  slot = u_laser.last_slot;
  while (row !== '0 && cycle < watchdog - 10) @(posedge clk);
  repeat (2) @(posedge clk);
  row_zero = u_laser.row_since;
  while (u_laser.first_fire_after < 0 && cycle < watchdog - 10) @(posedge clk);
  fire = u_laser.first_fire_after;

  // The first slot after the last beat, held until o_row has shown row 0
  // for 255 cycles
  first_slot = slot + flash_cfg.period;
  while (first_slot <= sb.line_end_cycle) first_slot += flash_cfg.period;
  expected = settle_fire(first_slot, row_zero, line_cfg.row_settle);
  if (first_slot < sb.line_end_cycle + APPLY_GAP && fire == settle_fire(
          first_slot + flash_cfg.period, row_zero, line_cfg.row_settle
      )) begin
    first_slot += flash_cfg.period;
    expected = fire;
  end
  held = first_slot < row_zero + line_cfg.row_settle;
  $display("%s, P %0d: last flash slot %0d, o_row 0 from %0d, last beat %0d, line-mode shot %0d%s",
           lit ? "lit" : "dark", flash_cfg.period, slot, row_zero, sb.line_end_cycle, fire,
           held ? $sformatf(", slot of %0d held", first_slot) : ", no hold");
  if (fire != expected)
    sb.fail($sformatf("first line-mode shot in cycle %0d, expected %0d", fire, expected));
  if (u_laser.holds - holds != int'(held))
    sb.fail($sformatf("%0d slots held for the row select, expected %0d", u_laser.holds - holds, held
            ));
  if (ROWS == 1 && row_changes != changes) sb.fail("o_row changed with one row");
  wait_idle();
  flash_wait_row_zero();
  wait_quiet(3);
  check_status("after the switch", 0, 0);
endtask

// A line-mode slot held for the row select after a flash line, with a dark
// and then a lit flash line. The dark one must hold the slot in every build
// with rows. With one row o_row never changes and no slot may be held.
task automatic test_flash_settle_line();
  bit held;
  settle_switch(0, held);
  if (ROWS > 1 && !held) sb.fail("the dark flash line's switch held no line-mode slot");
  settle_switch(1, held);
  check_counters("after the switches");
endtask
