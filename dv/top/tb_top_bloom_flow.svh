// Blooming suppression through the whole block: latency, applies, stalls, dense input and reset

// Reset values of BLOOM and BLOOM_SRC, kept apart from the package
localparam logic [31:0] BLOOM_RESET = 32'h0004_0210;
localparam logic [31:0] BLOOM_SRC_RESET = 32'h0000_8000;

function automatic void flow_bloom(clm_tb_cfg c, int mode, int radius, int shift, int tol,
                                   int src_min);
  c.bl_mode = mode;
  c.bl_radius = radius;
  c.bl_shift = shift;
  c.bl_tol = tol;
  c.bl_src_min = src_min;
endfunction

// Channel settings of the flow tests. N 1 lets a faint return through the
// coincidence, and CAL stays within a fine bin, so that a faint echo and
// the bright one beside it lie within BL_TOL of each other.
function automatic void flow_channels(int kc, int kf);
  cfg_random_channels();
  cfg.kc = kc;
  cfg.kf = kf;
  cfg.coinc_n = 1;
  cfg.holdoff = 8;
  foreach (cfg.cal[p]) cfg.cal[p] = int'($urandom_range(0, 512)) - 256;
endfunction

// A retroreflector on every third channel of each row, with stray light
// of 0.5 photons a shot on the channels beside it, so that every faint
// echo has a saturated neighbour at its range. At three coarse and five
// fine shots a faint echo is marked with BL_SHIFT 1 when one to three fine
// shots detect it, and about two faint pixels in three are.
function automatic void flow_halo_scene(clm_tb_cfg c);
  real stray[$];
  scene_clear();
  spad.set_ambient(1.0e-5, 4);
  stray.push_back(0.5 / 30.0);
  for (int row = 0; row < c.rows(); row++) begin
    int phase;
    int gate;
    phase = $urandom_range(0, 2);
    gate  = $urandom_range(300, 2500);
    for (int ch = 0; ch < NUM_CH; ch++)
    if ((ch + phase) % 3 == 0) spad.add_retro(c, row, ch, real'(gate), 30.0, stray);
  end
endfunction

// ZONES bright returns on the last channel of each row, after the halo's
// gates, so that every echo of that pixel is valid. With one channel its
// last echo is the line's last, and the pixel becomes final a few cycles
// after the line has been written, which an apply must wait for.
function automatic void flow_last_echoes(clm_tb_cfg c);
  for (int row = 0; row < c.rows(); row++)
  for (int zone = 0; zone < ZONES; zone++)
  spad.add_target(c, row, NUM_CH - 1, 1, real'(3000 + 900 * zone), 2.5, 12.0);
endfunction

// Marked beats of a line as the model gives them
function automatic int flow_marks(clm_tb_line line);
  flow_marks = 0;
  foreach (line.out_tuser[i]) flow_marks += line.out_tuser[i];
endfunction

// The lines of the test must carry marks, or the test would not show them
// leaving under their own settings. Only builds of eight channels or more
// are held to it, because a narrow row can miss every faint echo.
function automatic void flow_need_marks(string where, clm_tb_line lines[$]);
  int marks;
  marks = 0;
  foreach (lines[i]) marks += flow_marks(lines[i]);
  $display("%s: %0d marked beats in %0d lines", where, marks, lines.size());
  if (NUM_CH >= 8 && marks == 0) sb.fail($sformatf("%s: no marked beat", where));
endfunction

// Largest record latency of the last COUNT lines fired
function automatic longint flow_latency(int count);
  flow_latency = -1;
  for (int i = dma_lines.size() - count; i < dma_lines.size(); i++)
  if (i >= 0 && dma_lines[i].record_latency > flow_latency)
    flow_latency = dma_lines[i].record_latency;
endfunction

// Record latency with spatial coincidence on (SP_MODE 1), as
// top_record_latency_sp1 measures it, first with BL_MODE 0 and then with
// BL_MODE 1 and BL_RADIUS 2 on the same hits
task automatic test_record_latency_bl();
  longint figure[2];
  int lines;
  lines = ci_form ? 1 : 2;
  record_latency_wanted = 1;
  cfg_random_channels();
  cfg.sp_mode = 1;
  flow_bloom(cfg, 0, 2, 1, 8, 'h8000);
  sp_close_t0();
  sp_scene_returns(ZONES, 12.0, 2.5);
  spad.tape_start();
  for (int pass = 0; pass < 2; pass++) begin
    cfg.bl_mode = pass;
    if (pass) spad.tape_rewind();
    run_lines(lines);
    sp_check_echoes(lines);
    figure[pass] = flow_latency(lines);
  end
  if (!spad.tape_done()) sb.fail("the BL_MODE 1 lines did not replay the hits of BL_MODE 0");
  spad.tape_stop();
  $display("MEASURE record_latency_bl0 %0d %0d", figure[0], RECORD_LIMIT);
  $display("MEASURE record_latency_bl1 %0d %0d", figure[1], RECORD_LIMIT);
  $display("BL_MODE 1 adds %0d cycles to the last record", figure[1] - figure[0]);
  foreach (figure[i])
    if (figure[i] < 0 || figure[i] > RECORD_LIMIT)
      sb.fail($sformatf("BL_MODE %0d: last record %0d cycles after the last gate", i, figure[i]));
endtask

// Polls STATUS from an update request until the apply. UPD_PENDING must
// read 1 with BUSY from the request on, and no line may start meanwhile.
task automatic flow_wait_apply(string where, output longint pending_seen,
                               output longint applied_seen);
  logic [31:0] status;
  longint when;
  pending_seen = -1;
  applied_seen = -1;
  u_laser.first_fire_after = -1;
  for (int i = 0; i < 40000 && applied_seen < 0; i++) begin
    read_timed(clm_tb_reg("STATUS", 0), status, when);
    if (status[1] === 1'b1) begin
      pending_seen = when;
      if (status[0] !== 1'b1)
        sb.fail($sformatf("%s: cycle %0d: UPD_PENDING with BUSY %b", where, when, status[0]));
      if (u_laser.first_fire_after >= 0)
        sb.fail($sformatf("%s: cycle %0d: a line started with the update pending", where, when));
    end else begin
      applied_seen = when;
    end
  end
  if (pending_seen < 0) sb.fail($sformatf("%s: UPD_PENDING never read 1", where));
  if (applied_seen < 0) sb.fail($sformatf("%s: the update was never applied", where));
  $display("%s: apply between cycles %0d and %0d", where, pending_seen, applied_seen);
endtask

// An apply to BL_MODE 0 that also changes KF, requested while the last
// line's records are not yet final: right after the last shot of a
// counted run with the sink stalled, or after EN was cleared in mid-line
// with the sink ready at random. The second line's last channel has a
// valid echo in every zone. Both lines must leave whole under the
// settings they were ranged with, and a line with the new settings follows.
task automatic flow_apply_pass(bit stop);
  clm_tb_cfg first;
  clm_tb_cfg second;
  clm_tb_line lines[$];
  clm_tb_line last;
  longint pending_seen;
  longint applied_seen;
  int enable;
  int update;
  int fires;
  int beats_before;
  string where;
  enable = clm_tb_reg("CTRL_EN", 0);
  update = clm_tb_reg("CTRL_UPDATE", 0);
  where  = stop ? "EN cleared in mid-line" : "after the last line";

  flow_channels(3, 5);
  flow_bloom(cfg, 2, $urandom_range(1, 2), 1, 8, 'h8000);
  cfg.line_count = stop ? 0 : 2;
  cfg.clamp_all();
  first = cfg;
  for (int i = 0; i < 2; i++) begin
    flow_halo_scene(first);
    if (i == 1) flow_last_echoes(first);
    sb.make_line(first, spad);
    lines.push_back(sb.drive_q[$]);
  end
  last = lines[1];
  configure(first);

  second = first.copy();
  second.bl_mode = 0;
  second.kf = first.kf + 2;
  second.seed = $urandom_range(1, 65535);
  second.line_count = 1;
  second.clamp_all();

  if (stop) u_sink.set_random(50);
  else u_sink.set_stall(1 << 30);
  beats_before = sb.beats_seen;
  fires = u_laser.fires;
  apb.write(clm_tb_reg("CTRL", 0), enable);
  wait_fire_total(fires + first.shots() + 1);
  if (stop) begin
    apb.write(clm_tb_reg("CTRL", 0), 0);
    apb.check(clm_tb_reg("CTRL", 0), 0);
  end
  stage(second);
  if (stop) begin
    u_laser.request(second.seed, second.dither_en, second.kc, second.kf);
  end else begin
    wait_fire_total(fires + 2 * first.shots());
    if (u_laser.shot_in_line != 0) sb.fail("testbench: the run did not end with its last line");
  end
  apb.write(clm_tb_reg("CTRL", 0), update);
  check_status({where, ", update requested"}, 1, 1);
  flow_wait_apply(where, pending_seen, applied_seen);
  if (!stop) u_laser.apply(second.period, second.seed, second.dither_en, second.kc, second.kf);
  if (applied_seen >= 0 && applied_seen <= last.fine_end)
    sb.fail($sformatf(
            "%s: applied by cycle %0d, before the last gate ended in cycle %0d",
            where,
            applied_seen,
            last.fine_end
            ));
  apb.check(int'(REG_BLOOM), bloom_word(second));
  apb.check(clm_tb_reg("LINE", 0), second.kc | (second.kf << 8));
  apb.check(clm_tb_reg("CTRL", 0), 0);

  // A stalled sink keeps every record, so the apply came without it
  if (!stop) begin
    if (sb.beats_seen != beats_before) sb.fail("the stalled sink took a beat");
    check_status("applied with the sink stalled", 1, 0);
    u_sink.set_random(50);
  end
  wait_idle();
  u_sink.set_always();
  check_status({where, ", drained"}, 0, 0);
  flow_need_marks(where, lines);

  // The new settings, and the stream still running
  cfg = second;
  flow_halo_scene(second);
  sb.make_line(second, spad);
  apb.write(clm_tb_reg("CTRL", 0), enable);
  wait_idle();
  wait_quiet(2);
  check_status({where, ", line with the new settings"}, 0, 0);
endtask

task automatic test_bloom_apply_idle();
  flow_apply_pass(0);
endtask

task automatic test_bloom_apply_disable();
  flow_apply_pass(1);
endtask

// A pending apply with the sink stalled lands once the running line is
// final, while every queued beat is still waiting, and the next line is
// then held for room
task automatic flow_stalled_apply(string where, int started, int beats_before, clm_tb_cfg c);
  longint pending_seen;
  longint applied_seen;
  flow_wait_apply(where, pending_seen, applied_seen);
  if (sb.beats_seen != beats_before) sb.fail($sformatf("%s: the stalled sink took a beat", where));
  repeat (4 * c.period) @(posedge clk);
  if (sb.started != started)
    sb.fail($sformatf("%s: %0d lines started, expected %0d", where, sb.started, started));
  check_status(where, 1, 0);
endtask

// Two lines each with BL_MODE 2, 0 and 1, the sink stalled across both
// applies, so that two lines wait in the output FIFO at each. Every beat
// must leave with the mark and VALID of its own line.
task automatic test_bloom_stall_apply();
  clm_tb_cfg c[3];
  clm_tb_line lines[3][$];
  int modes[3];
  int started;
  int fires;
  int done;
  modes = '{2, 0, 1};
  flow_channels(3, 5);
  flow_bloom(cfg, 2, $urandom_range(1, 2), 1, 8, $urandom_range(0, 1) ? 'h8000 : 'h1000);
  cfg.line_count = 6;
  cfg.clamp_all();
  foreach (c[i]) begin
    c[i] = cfg.copy();
    c[i].bl_mode = modes[i];
    c[i].bl_radius = $urandom_range(1, 2);
    if (i > 0) c[i].seed = $urandom_range(1, 65535);
    c[i].clamp_all();
    repeat (2) begin
      flow_halo_scene(c[i]);
      sb.make_line(c[i], spad);
      lines[i].push_back(sb.drive_q[$]);
    end
  end

  // BL_MODE 2, then 0 pending with both lines queued
  u_sink.set_stall(1 << 30);
  started = sb.started;
  fires   = u_laser.fires;
  configure(c[0]);
  stage(c[1]);
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
  wait_fire_total(fires + c[0].shots() + 1);
  u_laser.request(c[1].seed, c[1].dither_en, c[1].kc, c[1].kf);
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0) | clm_tb_reg("CTRL_UPDATE", 0));
  flow_stalled_apply("BL_MODE 2 to 0", started + 2, sb.beats_seen, c[0]);

  // Released until the first BL_MODE 0 line fires, then stalled again with
  // BL_MODE 1 pending from the second one
  // Both BL_MODE 2 lines have left by then, so the next line has room
  done = sb.lines_done;
  u_sink.set_always();
  while (sb.started == started + 2 || sb.lines_done < done + 2) @(posedge clk);
  u_sink.set_stall(1 << 30);
  fires = u_laser.fires;
  stage(c[2]);
  wait_fire_total(fires + c[1].shots());
  u_laser.request(c[2].seed, c[2].dither_en, c[2].kc, c[2].kf);
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0) | clm_tb_reg("CTRL_UPDATE", 0));
  flow_stalled_apply("BL_MODE 0 to 1", started + 4, sb.beats_seen, c[1]);

  u_sink.set_random(50);
  wait_idle();
  u_sink.set_always();
  wait_quiet(2);
  check_status("after the run", 0, 0);
  flow_need_marks("BL_MODE 2 lines", lines[0]);
  flow_need_marks("BL_MODE 1 lines", lines[2]);
endtask

// top_dense with BL_MODE 2 and every valid echo a source
task automatic test_bloom_dense();
  flow_bloom(cfg, 2, 2, 1, 255, 0);
  test_dense();
endtask

// top_backpressure with blooming on and the halo scene
task automatic test_bloom_backpressure();
  clm_tb_line lines[$];
  flow_channels(3, 5);
  flow_bloom(cfg, $urandom_range(1, 2), 2, 1, 8, 'h8000);
  u_sink.set_random(50);
  flow_halo_scene(cfg);
  run_lines(2);
  u_sink.set_stall(3 * (cfg.kc + cfg.kf) * cfg.period);
  flow_halo_scene(cfg);
  run_lines(4, 0);
  while (u_sink.mode == u_sink.READY_STALL && cycle < u_sink.stall_until) @(posedge clk);
  u_sink.set_random(50);
  wait_idle();
  $display("slots passed without a shot: %0d", u_laser.skipped);
  if (u_laser.skipped == 0) sb.fail("the stalled sink never held a line");
  for (int i = dma_lines.size() - 6; i < dma_lines.size(); i++)
    if (i >= 0) lines.push_back(dma_lines[i]);
  flow_need_marks("backpressure", lines);
endtask

// A staging write to BLOOM and BLOOM_SRC inside a line, which must not
// change how that line is marked, then a reset in mid-line with beats
// waiting on the stream. In the first cycle after reset BLOOM is read
// (with wait states until PREADY rises) and the stream must show no beat.
task automatic test_bloom_mid_line();
  clm_tb_line lines[$];
  logic [31:0] written;
  logic [31:0] data;
  logic err;
  flow_channels(3, 5);
  flow_bloom(cfg, 1, 2, 1, 8, 'h8000);
  flow_halo_scene(cfg);
  run_lines(3, 0);
  lines.push_back(sb.drive_q[0]);

  // Staging writes inside the first line's fine shots
  wait_fires(cfg.kc + 2);
  written = 32'h0000_0800 | (32'(cfg.bl_tol + 1) << 16);
  apb.write(int'(REG_BLOOM), written);
  apb.write(int'(REG_BLOOM_SRC), 32'h1);
  apb.check(int'(REG_BLOOM), written);
  apb.check(int'(REG_BLOOM_SRC), 32'h1);
  while (sb.lines_done < 1) @(posedge clk);
  flow_need_marks("line with the staging writes", lines);

  // The second line waits on a stalled sink, and the reset falls in a fine
  // gate of the third
  u_sink.set_stall(1 << 30);
  while (sb.started < 3) @(posedge clk);
  wait_fires(cfg.kc + 1);
  repeat (200) @(posedge clk);
  if (tvalid !== 1'b1) sb.fail("no beat waiting when the reset was applied");

  @(posedge clk);
  rst_n <= 1'b0;
  apb.idle();
  sb.on_reset();
  u_sink.set_always();
  repeat (4) @(posedge clk);
  rst_n <= 1'b1;
  fork
    begin
      @(negedge clk);
      if (tvalid !== 1'b0) sb.fail("o_tvalid high in the first cycle after reset");
      if (tready !== 1'b1) sb.fail("testbench: the sink was not ready after reset");
    end
    apb.transfer(0, int'(REG_BLOOM), '0, '0, data, err, 1);
  join
  if (data !== BLOOM_RESET || err !== 1'b0)
    sb.fail($sformatf("BLOOM read in the first cycle after reset: %08h, pslverr %b", data, err));
  if (apb.wait_states < 1) sb.fail("BLOOM read in the first cycle after reset had no wait state");
  apb.check(int'(REG_BLOOM_SRC), BLOOM_SRC_RESET);

  // A line with blooming on after the reset
  cfg.seed = $urandom_range(1, 65535);
  flow_halo_scene(cfg);
  run_lines(1);
  lines.delete();
  lines.push_back(dma_lines[$]);
  flow_need_marks("line after the reset", lines);
endtask

// Bloom settings of a random test, past their legal ranges as well, so
// that the apply's clamps are exercised. BL_MODE is 0 in one draw of
// eight. In seven draws of eight BL_SHIFT is at most the largest shift
// that still marks a halo ghost at the drawn KF (flow_shift_reach), because
// a ghost of one fine accept is only about four times fainter than its
// saturated source at KF 3 and never fainter than half at KF 2. Wide
// tolerances come more often, for the ghosts drawn as stray light.
function automatic void flow_random_bloom(clm_tb_cfg c);
  c.bl_mode = $urandom_range(0, 7) == 0 ? 0 : $urandom_range(1, 3);
  c.bl_radius = $urandom_range(0, 3);
  c.bl_shift = $urandom_range(0, 7) == 0 ? $urandom_range(0, 15) :
      $urandom_range(1, flow_shift_reach(c.kf));
  c.bl_tol = $urandom_range(0, 2) == 0 ? $urandom_range(0, 16) : $urandom_range(16, 255);
  case ($urandom_range(
      0, 4
  ))
    0: c.bl_src_min = 0;
    1: c.bl_src_min = 'h1FFFF;
    2: c.bl_src_min = 'h8000;
    default: c.bl_src_min = $urandom_range(0, 'h1FFFF);
  endcase
  flow_print_bloom("blooming drawn", c);
endfunction

function automatic void flow_print_bloom(string title, clm_tb_cfg c);
  $display("%s: BL_MODE %0d BL_RADIUS %0d BL_SHIFT %0d BL_TOL %0d BL_SRC_MIN %05h", title,
           c.bl_mode, c.bl_radius, c.bl_shift, c.bl_tol, c.bl_src_min);
endfunction

// A retroreflector in two random scenes of a row in three, with stray
// light of about 0.2 to 4 photons a shot on the nearest channels, so that
// the halo is seen in a few shots, and less on up to two more each side
function automatic void flow_random_reflector(clm_tb_cfg c, int row);
  real stray[$];
  real part;
  if ((c.bl_mode & 'h3) != 0 && $urandom_range(0, 7) != 0) begin
    flow_random_halo(c, row);
    return;
  end
  if ($urandom_range(0, 2) == 0) return;
  part = log_uniform(0.01, 0.06);
  repeat ($urandom_range(
      1, 3
  )) begin
    stray.push_back(part);
    part = part * log_uniform(0.1, 1.0);
  end
  spad.add_retro(c, row, $urandom_range(0, NUM_CH - 1), real'($urandom_range(0, GATE_BINS - 1)),
                 log_uniform(20.0, 60.0), stray, log_uniform(0.3, 1.5));
endfunction

// Ranging arithmetic without ambient: LN[n], the intensity of a source
// saturated in every fine shot, that of a ghost with one fine accept, and
// the walk correction of an intensity
localparam int FLOW_LN2 = 2839;

function automatic int flow_ln(int n);
  return n > 1 ? int'(4096.0 * $ln(real'(n))) : 0;
endfunction

function automatic int flow_source_inten(int kf);
  return flow_ln(kf) + FLOW_LN2;
endfunction

// At KF 2 the ghost also has the count of flow_halo_ghost in its last
// ambient group, which takes 1/16 of that count off it
function automatic int flow_ghost_inten(int kf);
  if (kf > 2) return flow_ln(kf) - flow_ln(kf - 1);
  if (kf == 2) return FLOW_LN2 - (FLOW_LN2 >> 4);
  return FLOW_LN2;
endfunction

function automatic int flow_walk(clm_tb_cfg c, int inten);
  int t;
  t = inten >> 12;
  if (t >= WALK_ENTRIES - 1) return c.walk[WALK_ENTRIES-1];
  return c.walk[t] + (((c.walk[t+1] - c.walk[t]) * ((inten >> 4) & 255)) >>> 8);
endfunction

// Largest BL_SHIFT at which a ghost of one fine accept is marked, at
// least 1
function automatic int flow_shift_reach(int kf);
  int ghost;
  int source;
  ghost = flow_ghost_inten(kf);
  source = flow_source_inten(kf);
  flow_shift_reach = 1;
  while (flow_shift_reach < BL_SHIFT_MAX && (ghost << (flow_shift_reach + 1)) < source)
  flow_shift_reach++;
endfunction

// A pixel of a halo keeps fewer returns of its own than ZONES, none of
// them within MIN_SEP of the halo, so that the halo has a zone. A clean
// pixel is also dark and has no hot SPAD and no afterpulse, because an
// accept in the holdoff before a ghost's one count or in the source's
// ambient groups would change their intensities.
function automatic void flow_halo_pixel(clm_tb_cfg c, int pixel, real gate, bit clean);
  clm_tb_scene sc;
  real near;
  real centre;
  sc = spad.scene[pixel];
  near = 8.0 * real'(c.min_sep + 8);
  centre = real'(c.t0[pixel]) + gate;
  for (int r = sc.return_pos.size() - 1; r >= 0; r--)
  if (r >= ZONES - 1 || (sc.return_pos[r] > centre - near && sc.return_pos[r] < centre + near))
  begin
    sc.return_pos.delete(r);
    sc.return_sigma.delete(r);
    sc.return_photons.delete(r);
  end
  if (!clean) return;
  sc.ambient = $urandom_range(0, 3) == 0 ? 0.0 : log_uniform(1.0e-6, 1.0e-4);
  sc.hot.delete();
  sc.afterpulse = 0.0;
endfunction

// A ghost of fixed hits on every SPAD at gate bin bin, in every coarse
// shot and in the first fine shot, so that its zone is sure and its
// intensity is that of one accept in KF shots. At KF 2 that is exactly
// half the source, so the second fine shot also gets a count in data bin
// 63 of the ghost's zone (outside the peak search) to give it an ambient
// above 0. The zone's place follows from the coarse hits alone.
function automatic void flow_halo_ghost(clm_tb_cfg c, int pixel, int bin);
  clm_tb_scene sc;
  int offset;
  int data_bin;
  sc = spad.scene[pixel];
  offset = c.t0[pixel] + bin;
  data_bin = (bin & 7) + 4 * c.boxcar + 24;
  for (int s = 0; s < SPADS; s++) begin
    sc.fixed_coarse.push_back((s << OFFSET_BITS) | offset);
    sc.fixed_first_fine.push_back((s << OFFSET_BITS) | offset);
    if (c.kf == 2) begin
      sc.fixed_shot.push_back(2);
      sc.fixed_shot_hit.push_back((s << OFFSET_BITS) | (offset + 63 - data_bin));
    end
  end
endfunction

// With blooming on, seven rows in eight get a halo that the rule can mark
// in place of the reflector above: a source that saturates at any N, and
// a ghost on every channel within BL_RADIUS at the source's range after
// CH_CAL and the walk correction. The ghosts one channel away have fixed
// hits (flow_halo_ghost). Those two channels away get stray light of
// which each SPAD fires with the chance that makes about N - 0.6 of its
// unmasked SPADs fire in a shot (0.4 at N 1), so that roughly two shots
// in five pass the coincidence and their marks vary. The source and the
// fixed ghosts are clean pixels in seven halos of eight.
function automatic void flow_random_halo(clm_tb_cfg c, int row);
  int  radius;
  int  chan;
  int  source;
  int  source_walk;
  int  ghost_walk;
  real gate;
  bit  clean;
  radius = clamp(c.bl_radius & 'h3, 1, BL_RADIUS_MAX);
  chan = $urandom_range(0, NUM_CH - 1);
  source = row * NUM_CH + chan;
  gate = real'($urandom_range(1000, GATE_BINS - 1000));
  clean = $urandom_range(0, 7) != 0;
  source_walk = flow_walk(c, flow_source_inten(c.kf));
  ghost_walk = flow_walk(c, flow_ghost_inten(c.kf));
  flow_halo_pixel(c, source, gate, clean);
  spad.scene[source].add_return(real'(c.t0[source]) + gate, 0.5, log_uniform(200.0, 400.0));
  for (int d = -radius; d <= radius; d++) begin
    clm_tb_scene sc;
    int spads;
    real place;
    real fired;
    real chance;
    if (d == 0 || chan + d < 0 || chan + d >= NUM_CH) continue;
    flow_halo_pixel(c, source + d, gate, clean && (d == -1 || d == 1));
    place = gate + real'(c.cal[source] - c.cal[source+d] + source_walk - ghost_walk) / 256.0;
    if (d == -1 || d == 1) begin
      flow_halo_ghost(c, source + d, int'(place));
      continue;
    end
    sc = spad.scene[source+d];
    spads = $countones(c.mask[source+d] & ((1 << SPADS) - 1));
    fired = c.coinc_n > 1 ? real'(c.coinc_n) - 0.6 : 0.4;
    chance = spads > 0 ? fired / real'(spads) : 0.95;
    if (chance > 0.95) chance = 0.95;
    sc.add_return(real'(c.t0[source+d]) + place, 0.5, -real'(SPADS) * $ln(1.0 - chance));
  end
  $display("halo on row %0d channel %0d at gate bin %0.0f, BL_RADIUS %0d, %s pixels", row, chan,
           gate, radius, clean ? "clean" : "drawn");
endfunction
