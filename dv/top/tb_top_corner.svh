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
