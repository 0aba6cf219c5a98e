// Requests that meet in one cycle, and the readout's outstanding limit

localparam int MEET_IRQ_MASK = 'hF;
// Cycles from a held last beat to its handshake, which leaves room for the
// setup phase of an access aimed at the handshake
localparam int MEET_HOLD = 3;

// Fire cycles since reset
longint meet_fires[$];

always @(negedge clk) begin
  if (rst_n !== 1'b1) meet_fires.delete();
  else if (laser_fire === 1'b1) meet_fires.push_back(cycle);
end

// One write with its access phase in cycle at, which must be at least three
// cycles ahead
task automatic meet_write_at(longint at, int addr, logic [31:0] data, logic [3:0] strobe);
  logic [31:0] rdata;
  logic err;
  if (at < cycle + 3) begin
    sb.fail($sformatf("testbench: write to %03h aimed at cycle %0d in cycle %0d", addr, at, cycle));
    return;
  end
  do @(negedge clk); while (cycle < at - 2);
  @(posedge clk);
  apb.transfer(1, addr, data, strobe, rdata, err, 1);
  if (access_cycle != at)
    sb.fail($sformatf(
            "testbench: write to %03h placed in cycle %0d, wanted %0d", addr, access_cycle, at));
  if (err !== 1'b0) sb.fail($sformatf("write to %03h: PSLVERR", addr));
endtask

// First cycle from now in which o_irq reads 1
task automatic meet_irq_rise(output longint rise);
  rise = -1;
  while (rise < 0 && cycle < watchdog - 10) begin
    @(negedge clk);
    if (irq === 1'b1) rise = cycle;
  end
endtask

// o_irq high in every cycle from first to last
task automatic meet_irq_steady(longint first, longint last, string where);
  while (cycle < last) begin
    @(negedge clk);
    if (cycle >= first && irq !== 1'b1)
      sb.fail($sformatf("%s: o_irq low in cycle %0d, the status bit was cleared", where, cycle));
  end
endtask

task automatic meet_irq_bit(int bit_index, logic expected, string where);
  logic [31:0] data;
  apb.read(clm_tb_reg("IRQ_STATUS", 0), data);
  if (data[bit_index] !== expected)
    sb.fail($sformatf(
            "%s: IRQ_STATUS reads %08h, bit %0d expected %b", where, data, bit_index, expected));
endtask

function automatic int meet_beat_index(logic [BEAT_W-1:0] beat);
  beat_t fields;
  fields = beat_t'(beat);
  return (int'(fields.row) * NUM_CH + int'(fields.chan)) * ZONES + int'(fields.echo);
endfunction

// Let the stream run until the beat before the last of a line is taken,
// then hold the last beat. Returns the first cycle it is held in.
task automatic meet_hold_last(output longint held);
  held = -1;
  forever begin
    @(negedge clk);
    if (tvalid === 1'b1 && tready === 1'b1 && meet_beat_index(tdata) == LINE_BEATS - 2) break;
    if (cycle > watchdog - 10) return;
  end
  u_sink.set_stall(1 << 30);
  do @(negedge clk); while (!(tvalid === 1'b1 && tlast === 1'b1) && cycle < watchdog - 10);
  held = cycle;
  if (tready !== 1'b0) sb.fail("testbench: the last beat of the line was not held");
endtask

// Let the held last beat be taken in cycle take
task automatic meet_release(longint take);
  while (cycle < take - 1) @(negedge clk);
  u_sink.set_stall(1);
endtask

// Release the held last beat and clear IRQ_STATUS bits delay cycles after
// its handshake, with o_irq watched around the clear
task automatic meet_release_clear(longint held, int delay, int bit_index, string where);
  longint take;
  longint at;
  take = held + MEET_HOLD;
  at   = take + delay;
  fork
    meet_release(take);
    meet_write_at(at, clm_tb_reg("IRQ_STATUS", 0), 32'(1) << bit_index, 4'hF);
    meet_irq_steady(at - 2, at + 4, where);
  join
  if (sb.line_end_cycle != take)
    sb.fail($sformatf("testbench: last beat taken in cycle %0d, wanted %0d", sb.line_end_cycle, take
            ));
  u_sink.set_always();
  $display("%s: cleared in cycle %0d, %0d cycles after the last beat", where, at, delay);
endtask

// The same hits in every shot of every line, on channels with one time zero
// and no dither, so that every line is ranged in the same cycles after its
// last gate
function automatic void meet_fixed_scene();
  int t0;
  t0 = $urandom_range(0, 1023);
  foreach (cfg.t0[c]) cfg.t0[c] = t0;
  scene_clear();
  for (int c = 0; c < NUM_CH; c++) begin
    int gate;
    gate = $urandom_range(300, 5000);
    for (int s = 0; s < cfg.coinc_n; s++) begin
      spad.scene[c].fixed_coarse.push_back((s << OFFSET_BITS) | (t0 + gate));
      spad.scene[c].fixed_fine.push_back((s << OFFSET_BITS) | (t0 + gate));
    end
  end
endfunction

// IRQ_STATUS written in the cycle its event recurs: LINE, DONE, DMA, STAT.
// Each bit is set beforehand, so o_irq stays high only if the event wins,
// and it would dip if the clear came a cycle early.
task automatic test_w1c_collide();
  int status_addr;
  int enable_addr;
  int lines;
  longint held;
  longint rise;
  longint take;
  int done_delay;
  int stat_delay;
  clm_tb_line first;
  clm_tb_line second;
  status_addr = clm_tb_reg("IRQ_STATUS", 0);
  enable_addr = clm_tb_reg("IRQ_ENABLE", 0);
  cfg_random_channels();
  cfg.kc = 1;
  cfg.kf = 1;
  irq_check = 1;

  // LINE reads 1 from the second cycle after the last beat
  apb.write(enable_addr, 32'(1) << IRQ_LINE);
  scene_returns(ZONES, 10.0, 2.5);
  lines = sb.lines_done;
  run_lines(2, 0);
  while (sb.lines_done < lines + 1 && cycle < watchdog - 10) @(posedge clk);
  meet_hold_last(held);
  meet_release_clear(held, 1, IRQ_LINE, "LINE");
  wait_idle();
  meet_irq_bit(IRQ_LINE, 1'b1, "after the LINE clear");
  apb.write(status_addr, 32'(1) << IRQ_LINE);
  meet_irq_bit(IRQ_LINE, 1'b0, "LINE cleared while idle");

  // DONE follows BUSY, which has no port: its delay after the last beat is
  // measured in a first run and the clear aimed at it in a second
  apb.write(status_addr, MEET_IRQ_MASK);
  apb.write(enable_addr, 32'(1) << IRQ_DONE);
  scene_returns(ZONES, 10.0, 2.5);
  run_lines(1, 0);
  meet_hold_last(held);
  take = held + MEET_HOLD;
  meet_release(take);
  meet_irq_rise(rise);
  done_delay = int'(rise - 2 - take);
  $display("DONE set %0d cycles after the last beat", done_delay);
  if (done_delay < 0 || done_delay > 64)
    sb.fail($sformatf("DONE set %0d cycles after the last beat of the run", done_delay));
  u_sink.set_always();
  wait_idle();
  if (done_delay >= 0 && done_delay <= 64) begin
    scene_returns(ZONES, 10.0, 2.5);
    run_lines(1, 0);
    meet_hold_last(held);
    meet_release_clear(held, done_delay, IRQ_DONE, "DONE");
    wait_idle();
    meet_irq_bit(IRQ_DONE, 1'b1, "after the DONE clear");
    apb.write(status_addr, 32'(1) << IRQ_DONE);
    meet_irq_bit(IRQ_DONE, 1'b0, "DONE cleared while idle");
  end

  // DMA reads 1 two cycles after the last write response, which the memory
  // holds to a chosen cycle. A capture with no channel sets the bit first.
  begin
    logic [31:0] status;
    longint last_busy;
    longint done_read;
    longint last;
    dma_irq_setup();
    u_mem.set_ready(100, 100, 1, 8);
    dma_arm(dma_random_base(), '0);
    dma_wait_end("capture with no channel", status, last_busy, done_read);
    dma_arm(dma_random_base(), dma_random_mask());
    u_mem.hold_last_until = watchdog;
    scene_returns(ZONES, 10.0, 2.5);
    run_lines(3, 0);
    do
    @(negedge clk);
    while (!(u_mem.responses == u_mem.bursts_expected - 1 && u_mem.flight.size() == 1 &&
             u_mem.flight[0].response_cycle >= 0) && cycle < watchdog - 10);
    last = cycle + 8;
    if (u_mem.flight.size() != 0 && u_mem.flight[0].response_cycle > cycle)
      last = u_mem.flight[0].response_cycle + 8;
    u_mem.hold_last_until = last;
    fork
      meet_write_at(last + 1, status_addr, 32'(1) << IRQ_DMA, 4'hF);
      meet_irq_steady(last - 1, last + 5, "DMA");
    join
    if (u_mem.end_cycle != last)
      sb.fail($sformatf("testbench: last response in cycle %0d, wanted %0d", u_mem.end_cycle, last
              ));
    u_mem.hold_last_until = -1;
    $display("DMA: cleared in cycle %0d, the cycle after the last response", last + 1);
    dma_finish("capture ending as DMA is cleared");
    wait_idle();
  end

  // STAT is set when a line is written into the output FIFO, which the
  // ports do not show. Both lines take the same time, so the delay of the
  // first line's STAT after its last gate places the clear for the second.
  // The interrupt model knows STAT only in the statistics tests.
  irq_check = 0;
  apb.write(status_addr, MEET_IRQ_MASK);
  apb.write(enable_addr, 32'(1) << IRQ_STAT);
  apb.write(int'(REG_STAT_PERIOD), 1);
  cfg.dither_en = 0;
  meet_fixed_scene();
  repeat (2) sb.make_line(cfg, spad);
  first = sb.drive_q[sb.drive_q.size()-2];
  second = sb.drive_q[sb.drive_q.size()-1];
  cfg.line_count = 2;
  configure(cfg);
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
  while (first.fine_end < 0 && cycle < watchdog - 10) @(posedge clk);
  meet_irq_rise(rise);
  stat_delay = int'(rise - 2 - first.fine_end);
  $display("STAT of the first line set %0d cycles after its last gate", stat_delay);
  while (second.fine_end < 0 && cycle < watchdog - 10) @(posedge clk);
  if (stat_delay < 3 || stat_delay > RECORD_LIMIT) begin
    sb.fail($sformatf("STAT set %0d cycles after the last gate of its line", stat_delay));
  end else begin
    fork
      meet_write_at(second.fine_end + stat_delay, status_addr, 32'(1) << IRQ_STAT, 4'hF);
      meet_irq_steady(second.fine_end + stat_delay - 2, second.fine_end + stat_delay + 4, "STAT");
    join
    $display("STAT: cleared in cycle %0d, %0d cycles after the last gate", access_cycle,
             stat_delay);
  end
  wait_idle();
  meet_irq_bit(IRQ_STAT, 1'b1, "after the STAT clear");
  apb.write(status_addr, 32'(1) << IRQ_STAT);
  meet_irq_bit(IRQ_STAT, 1'b0, "STAT cleared while idle");
  apb.write(int'(REG_STAT_PERIOD), 0);
endtask

// Start a counted run of one line and return the line
task automatic meet_line(output clm_tb_line line);
  sb.make_line(cfg, spad);
  line = sb.drive_q[sb.drive_q.size()-1];
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
endtask

// A staged write in the apply cycle. UPDATE is written in mid-line, so the
// apply waits for the line's records, and DITHER is staged with SEED 0,
// which the apply clamps to 1. A write of SEED's high byte before the apply
// reads back clamped from nothing (high byte, low byte 0) and is applied.
// The same write in or after the apply cycle leaves the clamped seed active
// and reads back with the clamped low byte 1. The laser monitor checks the
// seed that is active in the next line.
// The sub-phase of a gate moves its ranging by a cycle, so every seed here
// gives the last shot of a line a dither with sub-phase 0, and the apply
// keeps its place after the last gate from line to line.
task automatic test_write_in_apply();
  int dither_addr;
  int status_addr;
  int update;
  logic [31:0] staged;
  logic [31:0] early;
  logic [31:0] late;
  logic [31:0] data;
  logic [7:0] high;
  longint when;
  longint pending_read;
  longint applied_read;
  longint first;
  longint last;
  longint found;
  bit before_seen;
  clm_tb_line line;
  dither_addr = clm_tb_reg("DITHER", 0);
  status_addr = clm_tb_reg("STATUS", 0);
  update = clm_tb_reg("CTRL_UPDATE", 0);
  cfg_random_channels();
  cfg.kc = 1;
  cfg.kf = 1;
  cfg.line_count = 1;
  meet_fixed_scene();
  cfg.seed = 16 * $urandom_range(1, 4095);
  configure(cfg);
  staged = clm_tb_reg("DITHER_EN", 0);
  high   = 8'(2 * $urandom_range(1, 127));
  early  = staged | (32'(high) << 8);
  late   = early | 1;

  // The apply cycle to within three, from STATUS polled after the last shot
  meet_line(line);
  wait_fires(1);
  apb.write(dither_addr, staged);
  apb.write(clm_tb_reg("CTRL", 0), update);
  while (line.fine_end < 0 && cycle < watchdog - 10) @(posedge clk);
  pending_read = -1;
  applied_read = -1;
  do begin
    read_timed(status_addr, data, when);
    if (data[1] === 1'b1) pending_read = when;
    else applied_read = when;
  end while (applied_read < 0 && cycle < watchdog - 10);
  if (pending_read < 0) sb.fail("testbench: the update was applied before STATUS was read");
  first = pending_read - line.fine_end;
  last  = applied_read - 1 - line.fine_end;
  $display("apply between %0d and %0d cycles after the last gate", first, last);
  wait_idle();
  apb.check(dither_addr, staged | 1);
  cfg.seed = 1;
  u_laser.apply(cfg.period, cfg.seed, cfg.dither_en, cfg.kc, cfg.kf);

  // The write one cycle later in each line, from a cycle before the apply
  found = -1;
  before_seen = 0;
  for (longint offset = first - 1; offset <= last && found < 0; offset++) begin
    meet_line(line);
    wait_fires(1);
    apb.write(dither_addr, staged);
    apb.write(clm_tb_reg("CTRL", 0), update);
    while (line.fine_end < 0 && cycle < watchdog - 10) @(posedge clk);
    meet_write_at(line.fine_end + offset, dither_addr, 32'(high) << 8, 4'b0010);
    wait_idle();
    check_status("after the apply", 0, 0);
    apb.read(dither_addr, data);
    if (data === early) begin
      $display("write %0d cycles after the last gate: before the apply", offset);
      cfg.seed = 32'(high) << 8;
      before_seen = 1;
    end else if (data === late) begin
      $display("write %0d cycles after the last gate: in the apply cycle", offset);
      cfg.seed = 1;
      if (before_seen) found = offset;
      else sb.fail("testbench: the first write aimed before the apply came after it");
    end else begin
      sb.fail(
          $sformatf(
          "DITHER reads %08h after a write near the apply, expected %08h or %08h", data, early, late
          ));
      break;
    end
    u_laser.apply(cfg.period, cfg.seed, cfg.dither_en, cfg.kc, cfg.kf);
  end
  if (found < 0 && before_seen) sb.fail("no write met the apply");

  // The next line runs on the seed that was active after the apply
  meet_line(line);
  wait_idle();
  apb.check(dither_addr, found < 0 ? early : late);
endtask

// Gate cycles of a channel from start that come after cycle cut
function automatic longint meet_after(longint start, longint cut);
  longint count;
  count = start + GATE_CYCLES - 1 - cut;
  if (count < 0) return 0;
  if (count > GATE_CYCLES) return GATE_CYCLES;
  return count;
endfunction

// Cycle after which a clear let the counts of every channel run on, or -1.
// Each gate cycle adds per_cycle[c] to channel c.
function automatic longint meet_cut(longint counts[NUM_CH], longint per_cycle[NUM_CH],
                                    longint fires[2], longint low, longint high);
  for (longint cut = low; cut <= high; cut++) begin
    bit match;
    match = 1;
    for (int c = 0; c < NUM_CH && match; c++) begin
      longint expected;
      expected = 0;
      foreach (fires[s]) expected += per_cycle[c] * meet_after(fires[s] + cfg.t0[c] / SUB, cut);
      if (counts[c] != expected) match = 0;
    end
    if (match) return cut;
  end
  return -1;
endfunction

// CNT_CLR inside a gate with every SPAD firing in every sub-phase, so that
// every channel counts and accepts in every cycle. The ports do not show
// when a hit is counted, so the check is that each counter holds exactly
// the counts after one cycle, the same for every channel, and that this
// cycle lies inside every channel's gate.
task automatic test_cnt_clr_accept();
  clm_tb_line line;
  longint fires[2];
  longint at;
  longint window;
  longint singles[NUM_CH];
  longint accepts[NUM_CH];
  longint per_hit[NUM_CH];
  longint per_accept[NUM_CH];
  longint singles_cut;
  longint accepts_cut;
  cfg_random_channels();
  cfg.kc = 1;
  cfg.kf = 1;
  cfg.dither_en = 0;
  cfg.coinc_n = 1;
  cfg.holdoff = HOLDOFF_MIN;
  cfg.blank = 0;
  foreach (cfg.t0[c]) cfg.t0[c] = SUB * $urandom_range(0, 127);
  foreach (cfg.mask[c]) cfg.mask[c] = $urandom_range(1, (1 << SPADS) - 1);
  scene_clear();
  for (int c = 0; c < NUM_CH; c++) spad.scene[c].solid = 1;
  run_lines(1, 0);
  line = sb.drive_q[sb.drive_q.size()-1];
  for (int c = 0; c < NUM_CH; c++) begin
    per_hit[c] = SUB * $countones(cfg.mask[c]);
    per_accept[c] = 1;
    if (line.singles[c] != 2 * GATE_CYCLES * per_hit[c] || line.accepts[c] != 2 * GATE_CYCLES)
      sb.fail($sformatf(
              "testbench: channel %0d of the solid line has %0d singles and %0d accepts",
              c,
              line.singles[c],
              line.accepts[c]
              ));
  end

  // Inside the first gate of every channel
  wait_fires(1);
  fires[0] = u_laser.last_fire_cycle;
  at = fires[0] + 128 + $urandom_range(16, 600);
  meet_write_at(at, clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_CNT_CLR", 0), 4'hF);
  wait_idle();
  fires[1] = u_laser.last_fire_cycle;
  apb.check(clm_tb_reg("CTRL", 0), 0);
  for (int c = 0; c < NUM_CH; c++) begin
    logic [31:0] data;
    apb.read(clm_tb_reg("CH_SINGLES", c), data);
    singles[c] = data;
    apb.read(clm_tb_reg("CH_ACCEPTS", c), data);
    accepts[c] = data;
  end

  window = 64;
  singles_cut = meet_cut(singles, per_hit, fires, at - window, at + window);
  accepts_cut = meet_cut(accepts, per_accept, fires, at - window, at + window);
  $display("CNT_CLR in cycle %0d: SINGLES run on after cycle %0d, ACCEPTS after cycle %0d", at,
           singles_cut, accepts_cut);
  $display("channel 0: SINGLES %0d, ACCEPTS %0d", singles[0], accepts[0]);
  if (singles_cut < 0 || accepts_cut < 0)
    sb.fail($sformatf(
            "counters after CNT_CLR in cycle %0d are no count of the cycles after one cycle", at));
  for (int c = 0; c < NUM_CH; c++) begin
    longint start;
    start = fires[0] + cfg.t0[c] / SUB;
    if (singles_cut >= 0 && (singles_cut < start || singles_cut >= start + GATE_CYCLES - 1))
      sb.fail($sformatf("channel %0d: SINGLES cleared outside its gate", c));
    if (accepts_cut >= 0 && (accepts_cut < start || accepts_cut >= start + GATE_CYCLES - 1))
      sb.fail($sformatf("channel %0d: ACCEPTS cleared outside its gate", c));
    sb.singles_total[c] = singles[c];
    sb.accepts_total[c] = accepts[c];
  end

  // Counting goes on from the cleared values
  scene_returns(ZONES, 10.0, 2.5, 2.0e-3);
  run_lines(1);
  check_counters("after a line past the clear");
endtask

// Write responses held back long enough that eight bursts wait for theirs.
// A one-channel capture has fewer bursts, and then all of them are
// outstanding together.
task automatic test_dma_outstanding();
  int latency;
  int limit;
  int full_cycles;
  cfg_random_channels();
  cfg.kc = 2;
  cfg.kf = 2;
  scene_returns(ZONES, 10.0, 2.5, 2.0e-3);
  dma_irq_setup();
  latency = $urandom_range(180, 260);
  u_mem.set_ready(100, 100, latency, latency + 20);
  u_mem.max_outstanding = 0;
  dma_arm(dma_random_base(), '1);
  run_lines(3, 0);
  full_cycles = 0;
  while (u_mem.responses < u_mem.bursts_expected && cycle < watchdog - 10) begin
    @(negedge clk);
    if (u_mem.outstanding == DMA_OUTSTANDING) full_cycles++;
  end
  dma_finish("capture with held responses");
  limit = u_mem.bursts_expected < 8 ? u_mem.bursts_expected : 8;
  $display("responses after %0d cycles: %0d bursts, at most %0d outstanding, %0d cycles at 8",
           latency, u_mem.bursts_expected, u_mem.max_outstanding, full_cycles);
  if (u_mem.max_outstanding != limit)
    sb.fail($sformatf("at most %0d bursts outstanding, expected %0d", u_mem.max_outstanding, limit
            ));
  wait_idle();
endtask
