// Statistics: model runs, register checks and tests

localparam int STAT_RETURN = 0;
localparam int STAT_DARK = 1;
localparam int STAT_SATURATED = 2;
localparam int STAT_KINDS = 3;
localparam int STAT_WEAK = 3;
// Cycles after the last beat of a line before its counts are taken as
// settled. The line is written into the output FIFO before that beat leaves,
// and the snapshot and STAT follow within two cycles.
localparam longint STAT_SETTLE = 4;
// Zone decisions this close before a read leave ST_AMBIENT uncompared
localparam longint STAT_AMBIENT_GAP = 4;

bit stat_on = 0;

// Lines made by the statistics tests since reset, in firing order, with the
// ambient of each channel's zone decision
clm_tb_line stat_fired[$];
int stat_ambient[$];

// Lines streamed since reset, with the cycle their counts settle and the
// STAT event the model gives them
int stat_streamed = 0;
longint stat_settled[$];
bit stat_line_irq[$];
int stat_irq_applied = 0;
bit stat_lost = 0;

// Events since reset, and the model's state after the last one
string stat_events[$];
bit stat_dirty = 1;
int stat_period_model;
int stat_periods_model;
logic [31:0] stat_alarm_model[2];
logic [31:0] stat_alarm_before[2];
longint stat_snap_model[NUM_CH][4];
logic [31:0] stat_thr_model[NUM_CH];
bit stat_irq_model;
bit stat_recross_model;
bit stat_end_model;

// Zone decisions since reset
int stat_zone_loads[NUM_CH];
longint stat_zone_cycle[NUM_CH];

// What the checks have seen
int stat_checks = 0;
int stat_ambient_compared = 0;
int stat_ambient_skipped = 0;
bit stat_seen_alarm[2];
bit stat_seen_below[2];
int stat_period_ends = 0;
int stat_raised[2] = '{0, 0};
int stat_recrosses = 0;

function automatic int stat_reg(logic [4:0] field, int chan);
  return int'(REG_ST) + REG_CH_STRIDE * chan + int'(field);
endfunction

function automatic int stat_thr_reg(int chan);
  return int'(REG_CH) + REG_CH_STRIDE * chan + int'(REG_CH_ALARM);
endfunction

// Model runs
function automatic void stat_model_run();
  stat_model_state(sb.dir, sb.model_dir, stat_events, stat_period_model, stat_periods_model,
                   stat_alarm_model, stat_alarm_before, stat_snap_model, stat_thr_model,
                   stat_irq_model, stat_recross_model, stat_end_model);
  stat_dirty = 0;
endfunction

// The model's state after the last event, and the alarms before it
function automatic void stat_model_state(
    string dir, string model_dir, ref string events[$], ref int period, ref int periods,
    ref logic [31:0] alarm[2], ref logic [31:0] alarm_before[2], ref longint snap[NUM_CH][4],
    ref logic [31:0] thr[NUM_CH], ref bit irq, ref bit recross, ref bit period_end);
  /* verilator no_inline_task */
  string path;
  string out;
  string text;
  int fd;
  int last;
  bit found;
  int bytes;
  path = {dir, "/stat.evt"};
  out  = {dir, "/stat.exp"};
  fd   = $fopen(path, "w");
  if (fd == 0) $fatal(1, "cannot write %s", path);
  $fdisplay(fd, "cfg num_ch %0d", NUM_CH);
  $fdisplay(fd, "cfg zones %0d", ZONES);
  $fdisplay(fd, "cfg rows %0d", ROWS);
  foreach (events[i]) $fdisplay(fd, "%s", events[i]);
  bytes = $ftell(fd);
  $fclose(fd);
  model_run(model_dir, "clm_stat_model.py", $sformatf("--bytes %s %0d %s %s", path, bytes, path, out
            ));

  // Only the state after the last event is kept
  last  = events.size();
  found = 0;
  fd    = $fopen(out, "r");
  if (fd == 0) $fatal(1, "cannot open %s", out);
  while ($fgets(
      text, fd
  ) > 0) begin
    string kind;
    int index;
    int c;
    int noret;
    int sat;
    int end_bit;
    int irq_bit;
    int recross_bit;
    longint count[4];
    if ($sscanf(text, "%s %d", kind, index) != 2) $fatal(1, "%s: bad line %s", out, text);
    if (index == last - 1 && kind == "state") begin
      if ($sscanf(
              text,
              "state %d period %d periods %d alarm_noret %h alarm_sat %h",
              index,
              noret,
              sat,
              alarm_before[0],
              alarm_before[1]
          ) != 5)
        $fatal(1, "%s: bad line %s", out, text);
    end
    if (index != last) continue;
    if (kind == "state") begin
      if ($sscanf(
              text,
              "state %d period %d periods %d alarm_noret %h alarm_sat %h end %d irq %d recross %d",
              index,
              period,
              periods,
              alarm[0],
              alarm[1],
              end_bit,
              irq_bit,
              recross_bit
          ) != 8)
        $fatal(1, "%s: bad line %s", out, text);
      irq = irq_bit != 0;
      recross = recross_bit != 0;
      period_end = end_bit != 0;
      found = 1;
    end else if (kind == "snap") begin
      if ($sscanf(
              text, "snap %d %d %d %d %d %d", index, c, count[0], count[1], count[2], count[3]
          ) != 6 || c < 0 || c >= NUM_CH)
        $fatal(1, "%s: bad line %s", out, text);
      foreach (count[k]) snap[c][k] = count[k];
    end else if (kind == "thr") begin
      if ($sscanf(text, "thr %d %d %d %d", index, c, noret, sat) != 4 || c < 0 || c >= NUM_CH)
        $fatal(1, "%s: bad line %s", out, text);
      thr[c] = 32'(noret) | (32'(sat) << 16);
    end else begin
      $fatal(1, "%s: unknown line %s", out, text);
    end
  end
  $fclose(fd);
  if (!found) $fatal(1, "%s: no state after event %0d", out, last);
endfunction

// The ambient of the zone decisions of the lines from first on, from the
// model, one decision per row
function automatic void stat_ambient_run(int first);
  string files;
  string out;
  string text;
  int fd;
  int seen;
  int decisions;
  files = "";
  decisions = 0;
  for (int k = first; k < stat_fired.size(); k++)
  foreach (stat_fired[k].results[r]) begin
    files = {files, " ", stat_fired[k].results[r]};
    decisions++;
  end
  out = $sformatf("%s/line%0d.amb", sb.dir, stat_fired[first].index);
  model_run(sb.model_dir, "clm_stat_model.py", $sformatf(
            "--ambient %0d %0d %s%s", NUM_CH, ZONES, out, files));
  fd = $fopen(out, "r");
  if (fd == 0) $fatal(1, "cannot open %s", out);
  seen = 0;
  while ($fgets(
      text, fd
  ) > 0) begin
    int c;
    int value;
    if ($sscanf(text, "ambient %d %d", c, value) != 2 || c != seen % NUM_CH)
      $fatal(1, "%s: bad line %s", out, text);
    stat_ambient.push_back(value);
    seen++;
  end
  $fclose(fd);
  if (seen != NUM_CH * decisions) $fatal(1, "%s: %0d values", out, seen);
endfunction

// Make a line, and take the ambient of its zone decisions from the model
function automatic void stat_make_line();
  sb.make_line(cfg, spad);
  stat_fired.push_back(sb.drive_q[$]);
  stat_ambient_run(stat_fired.size() - 1);
endfunction

// A line is unsettled from the end of its last gate, before which it cannot
// be written, until STAT_SETTLE cycles after its last beat
function automatic bit stat_unsettled(longint at);
  return stat_unsettled_in(at, stat_fired, stat_settled, stat_streamed);
endfunction

function automatic bit stat_unsettled_in(longint at, ref clm_tb_line fired[$],
                                         ref longint settled[$], input int streamed);
  /* verilator no_inline_task */
  foreach (fired[k]) begin
    if (fired[k].fine_end < 0 || at < fired[k].fine_end) continue;
    if (k >= streamed || at < settled[k]) return 1;
  end
  return 0;
endfunction

// Lines as they leave, and the zone decisions
always @(negedge clk) begin
  if (rst_n !== 1'b1) begin
    stat_fired.delete();
    stat_ambient.delete();
    stat_settled.delete();
    stat_line_irq.delete();
    stat_events.delete();
    stat_streamed = 0;
    stat_irq_applied = 0;
    stat_lost = 0;
    stat_dirty = 1;
    foreach (stat_zone_loads[c]) begin
      stat_zone_loads[c] = 0;
      stat_zone_cycle[c] = -1;
    end
  end else if (stat_on) begin
    // The netlist test sees the ports only, and runs no statistics test
`ifndef CLM_TB_PORTS_ONLY
    for (int c = 0; c < NUM_CH; c++) begin
      if (u_dut.zone_load[c] === 1'b1) begin
        stat_zone_loads[c]++;
        stat_zone_cycle[c] = cycle;
      end
    end
`endif
    while (stat_streamed < sb.lines_since_reset) begin
      clm_tb_line line;
      string text;
      if (stat_streamed >= stat_fired.size()) begin
        sb.fail($sformatf("cycle %0d: a line left that the statistics tests did not make", cycle));
        stat_on = 0;
        break;
      end
      line = stat_fired[stat_streamed];
      text = "line";
      foreach (line.results[r]) text = {text, " ", line.results[r]};
      stat_events.push_back(text);
      stat_model_run();
      if (stat_end_model) stat_period_ends++;
      if (stat_recross_model) stat_recrosses++;
      for (int k = 0; k < 2; k++)
      if ((stat_alarm_model[k] & ~stat_alarm_before[k]) != 0) stat_raised[k]++;
      stat_settled.push_back(cycle + STAT_SETTLE);
      stat_line_irq.push_back(stat_irq_model);
      stat_streamed++;
    end
  end
end

// Next IRQ_STATUS.STAT of the interrupt model, and whether it is known.
// It is unknown while a line is unsettled, and after a clear written then,
// until STAT is cleared at a settled time. A crossing of an alarm that is
// still set sets STAT like any other crossing.
function automatic logic stat_irq_next(logic value, output bit unknown);
  bit clear;
  bit unsettled;
  unknown = 0;
  if (!stat_on) return value;
  clear = apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1 &&
      apb.pwrite === 1'b1 && apb.pstrb[0] === 1'b1 && apb.paddr == REG_IRQ_STATUS &&
      apb.pwdata[IRQ_STAT] === 1'b1;
  unsettled = stat_unsettled(cycle);
  if (clear) stat_lost = unsettled;
  while (stat_irq_applied < stat_settled.size() && stat_settled[stat_irq_applied] <= cycle) begin
    if (stat_line_irq[stat_irq_applied]) value = 1'b1;
    stat_irq_applied++;
  end
  unknown = unsettled || stat_lost;
  return value;
endfunction

// Register access at settled times
task automatic stat_wait_settled();
  while (stat_streamed < sb.lines_since_reset || stat_unsettled(
      cycle
  )) begin
    @(posedge clk);
    if (cycle > watchdog - 10) break;
  end
endtask

task automatic stat_wait_lines(int lines);
  while (stat_streamed < lines && cycle < watchdog - 10) @(posedge clk);
  stat_wait_settled();
endtask

task automatic stat_write(int addr, logic [31:0] data, logic [3:0] strobe, string event_text);
  apb.write(addr, data, strobe);
  if (stat_unsettled(access_cycle))
    sb.fail(
        $sformatf(
        "testbench: %s written in cycle %0d, while a line was unsettled", event_text, access_cycle
        ));
  stat_events.push_back(event_text);
  stat_dirty = 1;
endtask

task automatic stat_write_period(logic [31:0] data, logic [3:0] strobe = 4'hF);
  stat_write(int'(REG_STAT_PERIOD), data, strobe, $sformatf("period 0x%0h 0x%0h", data, strobe));
endtask

task automatic stat_write_thr(int chan, logic [31:0] data, logic [3:0] strobe = 4'hF);
  stat_write(stat_thr_reg(chan), data, strobe, $sformatf("thr %0d 0x%0h 0x%0h", chan, data, strobe
             ));
endtask

task automatic stat_clear_alarm(bit sat, logic [31:0] data, logic [3:0] strobe = 4'hF);
  stat_write(sat ? int'(REG_ALARM_SAT) : int'(REG_ALARM_NORET), data, strobe, $sformatf(
             "clear %s 0x%0h 0x%0h", sat ? "sat" : "noret", data, strobe));
endtask

task automatic stat_clear_irq();
  stat_wait_settled();
  apb.write(int'(REG_IRQ_STATUS), 32'(1) << IRQ_STAT);
endtask

// One read against the model, which must fall in a settled time
task automatic stat_expect(int addr, logic [31:0] expected, string where, string name);
  logic [31:0] data;
  longint when;
  string fault;
  read_timed(addr, data, when);
  fault = stat_read_fault(data, expected, stat_unsettled(when), when, where, name);
  if (fault != "") sb.fail(fault);
endtask

function automatic string stat_read_fault(logic [31:0] data, logic [31:0] expected, bit unsettled,
                                          longint when, string where, string name);
  /* verilator no_inline_task */
  if (unsettled)
    return $sformatf("testbench: %s read in cycle %0d, while a line was unsettled", name, when);
  if (data !== expected)
    return $sformatf("%s: %s reads %08h, model %08h", where, name, data, expected);
  return "";
endfunction

// The registers of one channel against the model
task automatic stat_check_channel(int c, string where);
  logic [STAT_SINGLES_W-1:0] singles;
  logic [STAT_ACCEPTS_W-1:0] accepts;
  logic [31:0] data;
  longint when;
  singles = STAT_SINGLES_W'(stat_snap_model[c][0]);
  accepts = STAT_ACCEPTS_W'(stat_snap_model[c][1]);
  stat_expect(stat_thr_reg(c), stat_thr_model[c], where, $sformatf("CH_ALARM[%0d]", c));
  stat_expect(stat_reg(REG_ST_SINGLES_LO, c), singles[31:0], where, $sformatf(
              "ST_SINGLES_LO[%0d]", c));
  stat_expect(stat_reg(REG_ST_SINGLES_HI, c), 32'(singles[STAT_SINGLES_W-1:32]), where, $sformatf(
              "ST_SINGLES_HI[%0d]", c));
  stat_expect(stat_reg(REG_ST_ACCEPTS_LO, c), accepts[31:0], where, $sformatf(
              "ST_ACCEPTS_LO[%0d]", c));
  stat_expect(stat_reg(REG_ST_ACCEPTS_HI, c), 32'(accepts[STAT_ACCEPTS_W-1:32]), where, $sformatf(
              "ST_ACCEPTS_HI[%0d]", c));
  stat_expect(stat_reg(REG_ST_NORET, c), 32'(STAT_NORET_W'(stat_snap_model[c][2])), where,
              $sformatf("ST_NORET[%0d]", c));
  stat_expect(stat_reg(REG_ST_SAT, c), 32'(STAT_SAT_W'(stat_snap_model[c][3])), where, $sformatf(
              "ST_SAT[%0d]", c));

  // The latest zone decision of the channel, unless one was just made
  read_timed(stat_reg(REG_ST_AMBIENT, c), data, when);
  if (stat_zone_cycle[c] >= 0 && stat_zone_cycle[c] >= when - STAT_AMBIENT_GAP) begin
    stat_ambient_skipped++;
  end else begin
    int loads;
    logic [31:0] expected;
    loads = stat_zone_loads[c];
    expected = 0;
    if (loads * NUM_CH > stat_ambient.size())
      sb.fail(
          $sformatf(
          "channel %0d: %0d zone decisions for %0d modelled", c, loads, stat_ambient.size() / NUM_CH
          ));
    else if (loads > 0) expected = 32'(AMB_W'(stat_ambient[(loads-1)*NUM_CH+c]));
    stat_ambient_compared++;
    if (data !== expected)
      sb.fail($sformatf(
              "%s: ST_AMBIENT[%0d] reads %08h, model %08h after %0d decisions",
              where,
              c,
              data,
              expected,
              loads
              ));
  end

  // What the alarm checks have covered, at each period end
  if (stat_snap_model[c][2] != 0 && stat_snap_model[c][2] < longint'(stat_thr_model[c][15:0]))
    stat_seen_below[0] = 1;
  if (stat_snap_model[c][3] != 0 && stat_snap_model[c][3] < longint'(stat_thr_model[c][31:16]))
    stat_seen_below[1] = 1;
endtask

task automatic stat_check_globals(string where);
  stat_expect(int'(REG_STAT_STATUS), 32'(stat_periods_model), where, "STAT_STATUS");
  stat_expect(int'(REG_STAT_PERIOD), 32'(stat_period_model), where, "STAT_PERIOD");
  stat_expect(int'(REG_ALARM_NORET), stat_alarm_model[0], where, "ALARM_NORET");
  stat_expect(int'(REG_ALARM_SAT), stat_alarm_model[1], where, "ALARM_SAT");
  if (stat_alarm_model[0] != 0) stat_seen_alarm[0] = 1;
  if (stat_alarm_model[1] != 0) stat_seen_alarm[1] = 1;
endtask

// IRQ_STATUS is compared by the interrupt model, which must know STAT here
task automatic stat_check_irq(string where);
  logic [31:0] data;
  if (!irq_check) return;
  apb.read(int'(REG_IRQ_STATUS), data);
  if (stat_unknown) sb.fail($sformatf("testbench: %s: STAT unknown to the interrupt model", where));
endtask

// Every statistics register against the model
// One process runs every call, see configure
string stat_check_arg;
bit stat_check_busy = 0;

task automatic stat_check(string where);
  stat_check_arg  = where;
  stat_check_busy = 1;
  wait (!stat_check_busy);
endtask

initial
  forever begin
    wait (stat_check_busy);
    stat_check_run(stat_check_arg);
    stat_check_busy = 0;
  end

task automatic stat_check_run(string where);
  int streamed;
  stat_wait_settled();
  if (stat_dirty) stat_model_run();
  streamed = stat_streamed;

  stat_check_globals(where);
  for (int c = 0; c < NUM_CH; c++) stat_check_channel(c, where);
  stat_expect(int'(REG_STAT_STATUS), 32'(stat_periods_model), where, "STAT_STATUS again");
  stat_check_irq(where);
  if (stat_streamed != streamed)
    sb.fail($sformatf("testbench: %s: a line left during the register checks", where));
  stat_checks++;
  $display("cycle %0d: %s: PERIODS %0d, ALARM_NORET %08h, ALARM_SAT %08h, STAT %0b", cycle, where,
           stat_periods_model, stat_alarm_model[0], stat_alarm_model[1],
           irq_status_model[IRQ_STAT]);
endtask

// Scenes
function automatic int stat_kind(int chan, int step);
  return (chan + step) % STAT_KINDS;
endfunction

// Hits on N SPADs in one gate bin of every shot
function automatic void stat_fixed(clm_tb_scene sc, int chan, int gate, bit fine);
  for (int s = 0; s < cfg.coinc_n; s++) begin
    int hit;
    hit = (s << OFFSET_BITS) | (cfg.t0[chan] + gate);
    sc.fixed_coarse.push_back(hit);
    if (fine) sc.fixed_fine.push_back(hit);
  end
endfunction

// A return channel has a fixed coarse peak over two coarse bins, so its zone
// is certain, and a weak return that the fine shots detect only now and then,
// so its echo is seldom saturated. Its coarse shots also have a hit in the
// first and in the last gate cycle. A saturating channel sees its returns in
// every shot.
//
// A weak channel has the same coarse hits, no ambient, and a single hit in the
// first fine shot. With KF of 2 or more that bin counts fewer accepts than
// live shots, so the echo is valid and not saturated at any seed. A drawn
// return cannot promise that, and with KF of 1 every valid echo saturates.
function automatic void stat_scene_channel(int c, int kind);
  clm_tb_scene sc;
  int gate;
  int first;
  int last;
  sc   = spad.scene[c];
  gate = $urandom_range(300, 2500);
  case (kind)
    STAT_RETURN, STAT_WEAK: begin
      sc.dead_bins = 4;
      stat_fixed(sc, c, gate, 0);
      stat_fixed(sc, c, gate + 8, 0);
      if (kind == STAT_WEAK) begin
        sc.fixed_first_fine.push_back(cfg.t0[c] + gate + 4);
      end else begin
        sc.ambient = 2.0e-4;
        sc.add_return(real'(cfg.t0[c] + gate) + 4.5, 1.0, 0.8);
      end
      first = cfg.t0[c] + $urandom_range(0, 7);
      last  = cfg.t0[c] + GATE_BINS - 1 - $urandom_range(0, 7);
      sc.fixed_coarse.push_back(($urandom_range(0, SPADS - 1) << OFFSET_BITS) | first);
      sc.fixed_coarse.push_back(($urandom_range(0, SPADS - 1) << OFFSET_BITS) | last);
    end
    STAT_SATURATED: begin
      for (int z = 0; z < (ZONES > 1 ? 2 : 1); z++) begin
        stat_fixed(sc, c, gate, 1);
        gate = gate + 8 * (cfg.min_sep + cfg.boxcar) + $urandom_range(100, 1000);
      end
    end
    default: ;
  endcase
endfunction

function automatic void stat_scene(int step);
  scene_clear();
  for (int c = 0; c < NUM_CH; c++) stat_scene_channel(c, stat_kind(c, step));
endfunction

// Settings shared by the tests: short lines, every hit a coincidence
task automatic stat_begin(logic [3:0] irq_enable);
  stat_on  = 1;
  watchdog = cycle + 600000;
  cfg_random_channels();
  cfg.kc = 2;
  cfg.kf = 4;
  cfg.coinc_n = 1;
  cfg.clamp_all();
  irq_check = 1;
  apb.write(clm_tb_reg("IRQ_ENABLE", 0), 32'(irq_enable));
endtask

// Make the lines of a run, each with its own scene, and start it
task automatic stat_run(int lines, int step);
  for (int i = 0; i < lines; i++) begin
    stat_scene(step + i);
    stat_make_line();
  end
  cfg.line_count = lines;
  configure(cfg);
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
endtask

// The kinds of channel that the scenes must have given
function automatic void stat_scene_report();
  int valid = 0;
  int saturated = 0;
  int dark = 0;
  foreach (stat_fired[k]) begin
    if (stat_fired[k].beats.size() != stat_fired[k].cfg.line_beats()) continue;
    for (int p = 0; p < stat_fired[k].cfg.records(); p++) begin
      if (stat_fired[k].valid_echoes(p) == 0) dark++;
      for (int z = 0; z < ZONES; z++) begin
        beat_t beat;
        beat = beat_t'(stat_fired[k].beats[p*ZONES+z]);
        if (beat.valid && !beat.saturated) valid++;
        if (beat.saturated) saturated++;
      end
    end
  end
  $display("statistics scenes: %0d valid echoes without SAT, %0d with SAT, %0d dark channel lines",
           valid, saturated, dark);
  if (valid == 0) sb.fail("the scenes gave no valid echo without SAT");
  if (saturated == 0) sb.fail("the scenes gave no saturated echo");
  if (dark == 0) sb.fail("the scenes gave no channel without a valid echo");
endfunction

function automatic void stat_end();
  $display("statistics: %0d register checks, ST_AMBIENT %0d compared and %0d left out",
           stat_checks, stat_ambient_compared, stat_ambient_skipped);
  if (stat_checks == 0 || stat_ambient_compared == 0)
    sb.fail("the statistics registers were never compared");
  if (!irq_compared) sb.fail("o_irq was never compared with the model");
endfunction

// Tests
task automatic test_stat_periods();
  int masked;
  int step;
  int first;
  first = ci_form ? 3 : 7;
  stat_begin(4'(1 << IRQ_STAT));
  stat_check("after reset");
  step = $urandom_range(0, STAT_KINDS - 1);

  // The unused word of a block, and the block past the last channel
  apb.check(stat_reg(5'h1C, $urandom_range(0, NUM_CH - 1)), 0, 1);
  if (NUM_CH < 32) apb.check(stat_reg(REG_ST_SINGLES_LO, NUM_CH), 0, 1);

  // Periods of two lines over a run of seven, or three in the CI form.
  // Either leaves a period open at the end of the run.
  stat_write_period(2);
  stat_check("STAT_PERIOD written");
  stat_run(first, step);
  for (int i = 1; i <= first; i++) begin
    stat_wait_lines(i);
    stat_check($sformatf("line %0d of %0d", i, first));
    stat_clear_irq();
  end
  wait_idle();

  // One channel masked off. The first line ends the period that the last
  // run left open, and a restart after the second discards it.
  masked = $urandom_range(0, NUM_CH - 1);
  cfg.mask[masked] = 0;
  $display("channel %0d masked off", masked);
  stat_run(5, step + first);
  for (int i = 1; i <= 5; i++) begin
    stat_wait_lines(first + i);
    stat_check($sformatf("line %0d of 5", i));
    stat_clear_irq();
    if (i == 2) begin
      stat_write_period(3);
      stat_check("restart in mid-run");
    end
  end
  wait_idle();
  for (int k = first; k < first + 5; k++)
    if (stat_fired[k].singles[masked] != 0)
      sb.fail($sformatf("masked channel %0d has singles in line %0d", masked, k));
  cfg.mask[masked] = (1 << SPADS) - 1;

  // Periods of one line, then the statistics stopped. The high bytes of
  // the write are ignored.
  stat_write_period(32'hABCD_0001, 4'b1101);
  stat_run(2, step + first + 5);
  for (int i = 1; i <= 2; i++) begin
    stat_wait_lines(first + 5 + i);
    stat_check($sformatf("line %0d of 2", i));
    stat_clear_irq();
  end
  wait_idle();
  stat_write_period(0);
  stat_run(1, step + first + 7);
  stat_wait_lines(first + 8);
  stat_check("line with the statistics stopped");
  wait_idle();
  stat_check("after the last run");
  check_counters("after the last run");
  stat_scene_report();
  stat_end();
endtask

task automatic test_stat_alarms();
  localparam int LINES = 3;
  int phases;
  int saturated;
  bit shown;
  phases = NUM_CH >= 2 * STAT_KINDS ? 2 : 2 * STAT_KINDS;
  saturated = ZONES > 1 ? 2 : 1;
  shown = 0;
  stat_begin(0);
  stat_write_period(LINES);

  for (int phase = 0; phase < phases; phase++) begin
    // Thresholds that the dark and saturating channels crossing, or stay below
    for (int c = 0; c < NUM_CH; c++) begin
      bit crossing;
      int noret;
      int sat;
      crossing = ((c / STAT_KINDS) + (phase / STAT_KINDS)) % 2 == 0;
      noret = 0;
      sat = 0;
      case (stat_kind(
          c, phase
      ))
        STAT_DARK: begin
          noret = crossing ? 2 : LINES + 1;
          sat   = 1;
        end
        STAT_SATURATED: begin
          noret = 1;
          sat   = crossing ? saturated + 1 : LINES * saturated + 1;
        end
        default: ;
      endcase
      if ($urandom_range(0, 1) == 1) begin
        stat_write_thr(c, 32'(noret) | (32'(sat) << 16));
      end else begin
        stat_write_thr(c, 32'(noret) | 32'hDD00_0000, 4'b0011);
        stat_write_thr(c, 32'(sat) << 16 | 32'h0000_00EE, 4'b1100);
      end
    end

    // Every line of the phase has the same scene
    for (int i = 0; i < LINES; i++) begin
      stat_scene(phase);
      stat_make_line();
    end
    cfg.line_count = LINES;
    configure(cfg);
    apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));

    for (int i = 1; i <= LINES; i++) begin
      stat_wait_lines(phase * LINES + i);
      stat_check($sformatf("phase %0d line %0d", phase, i));

      // STAT masked, then enabled, then cleared
      if (!shown && irq_status_model[IRQ_STAT]) begin
        if (irq !== 1'b0) sb.fail("o_irq high with STAT set and masked");
        apb.write(clm_tb_reg("IRQ_ENABLE", 0), 32'(1) << IRQ_STAT);
        repeat (3) @(posedge clk);
        if (irq !== 1'b1) sb.fail("o_irq low with STAT set and enabled");
        shown = 1;
      end
      stat_clear_irq();
      repeat (3) @(posedge clk);
      if (irq !== 1'b0) sb.fail("o_irq high after STAT was cleared");

      // In odd phases the alarms are cleared in mid-period, and the
      // remaining lines, still at or above the thresholds, leave them clear
      if (phase % 2 == 1 && i == 2) begin
        stat_clear_alarm(0, 32'hFFFF_FFFF);
        stat_clear_alarm(1, 32'hFFFF_FFFF);
        stat_check($sformatf("phase %0d alarms cleared in mid-period", phase));
      end
    end
    wait_idle();

    // Clear with random data and byte strobes, then the rest
    stat_clear_alarm(0, $urandom, 4'($urandom));
    stat_clear_alarm(1, $urandom, 4'($urandom));
    stat_check($sformatf("phase %0d random clear", phase));
    stat_clear_alarm(0, 32'hFFFF_FFFF);
    stat_clear_alarm(1, 32'hFFFF_FFFF);
    stat_check($sformatf("phase %0d all clear", phase));
  end

  if (!shown) sb.fail("STAT was never set while masked");
  if (!stat_seen_alarm[0] || !stat_seen_alarm[1])
    sb.fail($sformatf("alarms raised: NORET %0b SAT %0b", stat_seen_alarm[0], stat_seen_alarm[1]));
  if (!stat_seen_below[0] || !stat_seen_below[1])
    sb.fail(
        $sformatf(
        "period counts below a threshold: NORET %0b SAT %0b", stat_seen_below[0], stat_seen_below[1]
        ));
  stat_end();
endtask

// A reset with a read of a statistics register in the first cycle after it
task automatic stat_reset_read(int addr, string name);
  logic [31:0] data;
  logic err;
  hold_reset(4);
  apb.transfer(0, addr, '0, '0, data, err, 1);
  if (data !== '0 || err !== 1'b0)
    sb.fail($sformatf("%s read in the first cycle after reset: %08h, pslverr %b", name, data, err));
  if (apb.wait_states < 1)
    sb.fail($sformatf("%s read in the first cycle after reset: no wait", name));
endtask

// A statistics register that the model holds nonzero, for the read after reset
task automatic stat_pick_nonzero(output int addr, output string name);
  int kinds[$];
  int addrs[$];
  string names[$];
  int present[$];
  int choices[$];
  int kind;
  int pick;
  if (stat_dirty) stat_model_run();

  // Candidates, each with its kind of register
  if (stat_periods_model != 0) begin
    kinds.push_back(0);
    addrs.push_back(int'(REG_STAT_STATUS));
    names.push_back("STAT_STATUS");
  end
  if (stat_period_model != 0) begin
    kinds.push_back(1);
    addrs.push_back(int'(REG_STAT_PERIOD));
    names.push_back("STAT_PERIOD");
  end
  for (int k = 0; k < 2; k++) begin
    if (stat_alarm_model[k] != 0) begin
      kinds.push_back(2 + k);
      addrs.push_back(k == 1 ? int'(REG_ALARM_SAT) : int'(REG_ALARM_NORET));
      names.push_back(k == 1 ? "ALARM_SAT" : "ALARM_NORET");
    end
  end
  for (int c = 0; c < NUM_CH; c++) begin
    logic [4:0] fields[4] = '{REG_ST_SINGLES_LO, REG_ST_ACCEPTS_LO, REG_ST_NORET, REG_ST_SAT};
    string field_names[4] = '{"ST_SINGLES_LO", "ST_ACCEPTS_LO", "ST_NORET", "ST_SAT"};
    for (int k = 0; k < 4; k++) begin
      if (stat_snap_model[c][k] != 0) begin
        kinds.push_back(4 + k);
        addrs.push_back(stat_reg(fields[k], c));
        names.push_back($sformatf("%s[%0d]", field_names[k], c));
      end
    end
    if (stat_thr_model[c] != 0) begin
      kinds.push_back(8);
      addrs.push_back(stat_thr_reg(c));
      names.push_back($sformatf("CH_ALARM[%0d]", c));
    end
  end
  if (kinds.size() == 0) begin
    sb.fail("testbench: no statistics register is nonzero before the reset");
    addr = int'(REG_STAT_STATUS);
    name = "STAT_STATUS";
    return;
  end

  // A kind first, so that the many channel registers do not crowd out the others
  for (int k = 0; k < 9; k++) begin
    foreach (kinds[i]) begin
      if (kinds[i] == k) begin
        present.push_back(k);
        break;
      end
    end
  end
  kind = present[$urandom_range(0, present.size()-1)];
  foreach (kinds[i]) if (kinds[i] == kind) choices.push_back(i);
  pick = choices[$urandom_range(0, choices.size()-1)];
  addr = addrs[pick];
  name = names[pick];
endtask

task automatic test_stat_reset();
  int addr;
  string name;
  int step;
  stat_begin(4'(1 << IRQ_STAT));
  step = $urandom_range(0, STAT_KINDS - 1);
  stat_write_period(2);
  for (int c = 0; c < NUM_CH; c++) stat_write_thr(c, 32'h0001_0001);

  // One period ends, the next is half counted, and the reset falls in the
  // gates of the line after. The alarms are cleared at the period end, so
  // that the third line raises them again.
  stat_run(4, step);
  stat_wait_lines(2);
  stat_check("first period end");
  stat_clear_alarm(0, 32'hFFFF_FFFF);
  stat_clear_alarm(1, 32'hFFFF_FFFF);
  stat_clear_irq();
  stat_wait_lines(3);
  stat_check("before the reset");
  stat_pick_nonzero(addr, name);
  while (sb.drive_q.size() != 0 && sb.drive_q[0].next_shot < 2 && cycle < watchdog - 10)
    @(posedge clk);
  repeat ($urandom_range(10, 700)) @(posedge clk);
  $display("reset in mid-period, %s read in the first cycle after it", name);
  stat_reset_read(addr, name);
  stat_check("after the reset in mid-period");

  // The statistics stay stopped, and the thresholds do nothing
  for (int c = 0; c < NUM_CH; c++) stat_write_thr(c, 32'h0001_0001);
  stat_run(2, step + 4);
  for (int i = 1; i <= 2; i++) begin
    stat_wait_lines(i);
    stat_check($sformatf("stopped, line %0d", i));
  end
  wait_idle();

  // A new period of one line counts only the lines after the reset
  stat_write_period(1);
  stat_run(2, step + 6);
  for (int i = 1; i <= 2; i++) begin
    stat_wait_lines(2 + i);
    stat_check($sformatf("after the reset, line %0d", i));
    stat_clear_irq();
  end
  wait_idle();

  // A reset at a quiet time, with another register read at once
  stat_pick_nonzero(addr, name);
  $display("reset while idle, %s read in the first cycle after it", name);
  stat_reset_read(addr, name);
  stat_check("after the reset while idle");
  stat_end();
endtask

// Constrained random statistics run

// Cycles kept free of hits before a CNT_CLR, so that the front end and the
// coincidence detector have counted the last one. Their latency is not part
// of the specification, so the gap is generous.
localparam longint STAT_CLEAR_GAP = 40;
// Longest span that the window guard may be asked for. A line whose last
// shot has not fired cannot end its gates sooner than a gate length later.
localparam longint STAT_SPAN_MAX = 700;

longint stat_last_hit = -1;
int stat_mid_done = 0;
int stat_mid_line = 0;
int stat_mid_skipped = 0;
int stat_cnt_clears = 0;
int stat_cnt_clears_mid = 0;
int stat_partial_checks = 0;

always @(posedge clk) if (rst_n === 1'b1 && spad_hit != '0) stat_last_hit = cycle;

// No line can be written from now until span cycles ahead
function automatic bit stat_clear_for(longint span);
  if (span > STAT_SPAN_MAX) $fatal(1, "testbench: window of %0d cycles asked for", span);
  if (stat_streamed < sb.lines_since_reset) return 0;
  foreach (stat_fired[k]) begin
    if (stat_fired[k].fine_end < 0 || stat_fired[k].fine_end > cycle + span) continue;
    if (k >= stat_streamed || stat_settled[k] > cycle) return 0;
  end
  return 1;
endfunction

task automatic stat_wait_clear(longint span, longint cycles, output bit ok);
  longint limit;
  limit = cycle + cycles;
  ok = 0;
  while (cycle < limit && cycle < watchdog - 10) begin
    if (stat_clear_for(span)) begin
      ok = 1;
      return;
    end
    @(posedge clk);
  end
endtask

// A line is running from its first shot until its records have left
function automatic bit stat_line_running();
  return u_laser.shot_in_line != 0 || !sb.idle();
endfunction

// Statistics registers at a settled time, with as many channels as fit
// before the next line can be written
task automatic stat_check_some(string where);
  int order[$];
  int checked;
  bit ok;
  stat_wait_clear(40, 4 * cfg.period, ok);
  if (!ok) begin
    $display("cycle %0d: %s: no settled time for a check", cycle, where);
    stat_mid_skipped++;
    return;
  end
  if (stat_dirty) stat_model_run();
  stat_check_globals(where);
  for (int c = 0; c < NUM_CH; c++) order.push_back(c);
  order.shuffle();
  checked = 0;
  foreach (order[i]) begin
    if (!stat_clear_for(40)) break;
    stat_check_channel(order[i], where);
    checked++;
  end
  if (stat_clear_for(8)) stat_check_irq(where);
  stat_checks++;
  if (checked < NUM_CH) stat_partial_checks++;
  $display("cycle %0d: %s: %0d of %0d channels, PERIODS %0d, ALARM_NORET %08h, ALARM_SAT %08h",
           cycle, where, checked, NUM_CH, stat_periods_model, stat_alarm_model[0],
           stat_alarm_model[1]);
endtask

// Draws
function automatic int stat_draw_period();
  case ($urandom_range(
      0, 9
  ))
    0: return 0;
    1, 2: return 1;
    3, 4, 5: return $urandom_range(2, 4);
    6, 7: return $urandom_range(5, 12);
    8: return 16'hFFFF;
    default: return $urandom_range(13, 65534);
  endcase
endfunction

// A threshold around reach, the largest count that a period of the test can hold
function automatic int stat_draw_thr(int reach);
  case ($urandom_range(
      0, 5
  ))
    0: return 0;
    1: return 1;
    2, 3: return reach >= 2 ? $urandom_range(2, reach) : 1;
    4: return clamp(reach + 1 + $urandom_range(0, 50), 1, 16'hFFFF);
    default: return 16'hFFFF;
  endcase
endfunction

function automatic int stat_reach();
  if (stat_dirty) stat_model_run();
  return (stat_period_model == 0 || stat_period_model > 8) ? 8 : stat_period_model;
endfunction

function automatic int stat_draw_kind();
  case ($urandom_range(
      0, 9
  ))
    0, 1, 2, 3: return STAT_RETURN;
    4, 5, 6: return STAT_DARK;
    default: return STAT_SATURATED;
  endcase
endfunction

function automatic logic [3:0] stat_draw_strobe();
  return $urandom_range(0, 3) == 0 ? 4'($urandom_range(1, 15)) : 4'hF;
endfunction

// Settings
task automatic stat_random_period(string where);
  int value;
  logic [31:0] data;
  logic [3:0] strobe;
  value  = stat_draw_period();
  strobe = stat_draw_strobe();
  data   = 32'(value) | ($urandom_range(0, 1) ? 32'($urandom) & 32'hFFFF_0000 : 0);
  $display("cycle %0d: %s: STAT_PERIOD written %08h, strobes %04b", cycle, where, data, strobe);
  stat_write_period(data, strobe);
endtask

task automatic stat_random_thr(int chan, string where);
  int reach;
  int noret;
  int sat;
  logic [3:0] strobe;
  reach = stat_reach();
  noret = stat_draw_thr(reach);
  sat = stat_draw_thr(reach * ZONES);
  strobe = stat_draw_strobe();
  $display("cycle %0d: %s: CH_ALARM[%0d] written NORET %0d SAT %0d, strobes %04b", cycle, where,
           chan, noret, sat, strobe);
  stat_write_thr(chan, 32'(noret) | (32'(sat) << 16), strobe);
endtask

task automatic stat_random_clear(string where);
  logic [31:0] data;
  logic [3:0] strobe;
  bit sat;
  sat = $urandom_range(0, 1);
  data = $urandom_range(0, 1) ? 32'hFFFF_FFFF : $urandom;
  strobe = stat_draw_strobe();
  $display("cycle %0d: %s: ALARM_%s cleared with %08h, strobes %04b", cycle, where,
           sat ? "SAT" : "NORET", data, strobe);
  stat_clear_alarm(sat, data, strobe);
endtask

function automatic logic [3:0] stat_draw_enable();
  logic [3:0] enable;
  enable = 4'($urandom) & 4'hD;
  if ($urandom_range(0, 4) == 0) enable[IRQ_DONE] = 1'b1;
  return enable;
endfunction

// Per-shot counts of a line from the model, added for the shots from first on
task automatic stat_add_shots(clm_tb_line line, int first);
  string events;
  string out;
  string text;
  int fd;
  longint singles[NUM_CH];
  longint accepts[NUM_CH];
  events = $sformatf("%s/line%0d.evt", sb.dir, line.index);
  out = $sformatf("%s/line%0d.shots", sb.dir, line.index);
  model_run(sb.model_dir, "clm_stat_model.py", {"--shots ", events, " ", out});
  foreach (singles[c]) begin
    singles[c] = 0;
    accepts[c] = 0;
  end
  fd = $fopen(out, "r");
  if (fd == 0) $fatal(1, "cannot open %s", out);
  while ($fgets(
      text, fd
  ) > 0) begin
    int k;
    int c;
    longint passed;
    longint accepted;
    if ($sscanf(text, "shot %d %d %d %d", k, c, passed, accepted) != 4 || c < 0 || c >= NUM_CH)
      $fatal(1, "%s: bad line %s", out, text);
    singles[c] += passed;
    accepts[c] += accepted;
    if (k >= first) begin
      sb.singles_total[c] += passed;
      sb.accepts_total[c] += accepted;
    end
  end
  $fclose(fd);
  foreach (singles[c])
    if (singles[c] != line.singles[c] || accepts[c] != line.accepts[c])
      $fatal(
          1,
          "%s: channel %0d shots sum to %0d singles and %0d accepts, line %0d and %0d",
          out,
          c,
          singles[c],
          accepts[c],
          line.singles[c],
          line.accepts[c]
      );
endtask

// Every hit of the shots fired so far is some way behind cycle at, and the
// next shot cannot fire until after it
function automatic bit stat_counts_quiet(longint at);
  if (pending.num() != 0 || spad_hit != '0) return 0;
  if (stat_last_hit >= 0 && stat_last_hit > at - STAT_CLEAR_GAP) return 0;
  if (u_laser.next_fire() <= at + 2) return 0;
  return 1;
endfunction

// CNT_CLR between two shots, with EN written back as it stands, so that a
// counted run goes on. The counters then hold the shots still to come.
task automatic stat_cnt_clear(string where, int run_end_fires);
  clm_tb_line line;
  longint limit;
  bit quiet;
  int fires;
  int first;
  int enable;
  limit = cycle + 4 * cfg.period;
  quiet = 0;
  while (cycle < limit && cycle < watchdog - 10) begin
    if (stat_counts_quiet(cycle + 4)) begin
      quiet = 1;
      break;
    end
    @(posedge clk);
  end
  if (!quiet) begin
    $display("cycle %0d: %s: no quiet time for CNT_CLR", cycle, where);
    stat_mid_skipped++;
    return;
  end
  fires  = u_laser.fires;
  enable = fires < run_end_fires ? clm_tb_reg("CTRL_EN", 0) : 0;
  line   = null;
  first  = 0;
  if (sb.drive_q.size() != 0 && sb.drive_q[0].next_shot > 0) begin
    line  = sb.drive_q[0];
    first = line.next_shot;
  end
  apb.write(clm_tb_reg("CTRL", 0), enable | clm_tb_reg("CTRL_CNT_CLR", 0));
  if (u_laser.fires != fires || pending.num() != 0 ||
      stat_last_hit > access_cycle - STAT_CLEAR_GAP + 8)
    sb.fail($sformatf(
            "testbench: %s: CNT_CLR in cycle %0d was not clear of the hits (last hit %0d, %0d due, %0d shots)",
            where,
            access_cycle,
            stat_last_hit,
            pending.num(),
            u_laser.fires - fires
            ));
  sb.counters_clear();
  if (line != null) stat_add_shots(line, first);
  stat_cnt_clears++;
  if (line != null) stat_cnt_clears_mid++;
  $display("cycle %0d: %s: CNT_CLR%s", access_cycle, where, line != null ? $sformatf
           (" before shot %0d of line %0d", first, line.index) : "");
endtask

// One action at a random point of a run
task automatic stat_random_action(int kind, string where, int run_end_fires);
  bit ok;
  bit running;
  running = stat_line_running();
  ok = 1;
  if (kind <= 2 || kind == 4) stat_wait_clear(8, 4 * cfg.period, ok);
  if (!ok) begin
    $display("cycle %0d: %s: no settled time for a write", cycle, where);
    stat_mid_skipped++;
    return;
  end
  case (kind)
    0: stat_random_period(where);
    1: stat_random_thr($urandom_range(0, NUM_CH - 1), where);
    2: stat_random_clear(where);
    3: stat_cnt_clear(where, run_end_fires);
    4: begin
      $display("cycle %0d: %s: STAT cleared", cycle, where);
      apb.write(int'(REG_IRQ_STATUS), 32'(1) << IRQ_STAT);
    end
    5: begin
      logic [3:0] enable;
      enable = stat_draw_enable();
      $display("cycle %0d: %s: IRQ_ENABLE written %04b", cycle, where, enable);
      apb.write(int'(REG_IRQ_ENABLE), 32'(enable));
    end
    6: begin
      logic [31:0] data;
      logic [ 3:0] bits;
      bits = 4'($urandom) & 4'h3;
      if (bits != 0) begin
        $display("cycle %0d: %s: IRQ_STATUS written %04b", cycle, where, bits);
        apb.write(int'(REG_IRQ_STATUS), 32'(bits));
      end
      apb.read(int'(REG_IRQ_STATUS), data);
    end
    default: stat_check_some(where);
  endcase
  stat_mid_done++;
  if (running) stat_mid_line++;
endtask

// Configure with the apply kept clear of a slot, because the laser monitor
// takes the new period only when told
task automatic stat_configure();
  stage(cfg);
  while (u_laser.next_slot - cycle < 16) @(posedge clk);
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_UPDATE", 0));
  u_laser.apply(cfg.period, cfg.seed, cfg.dither_en, cfg.kc, cfg.kf, cfg.flash, cfg.row_settle);
endtask

task automatic stat_random_run(int run, int forced);
  int lines;
  int length;
  int first_line;
  int kinds[NUM_CH];
  int actions;
  int act_fire[$];
  int act_delay[$];
  int act_kind[$];
  int act_index;
  int first_fire;
  int run_end_fires;
  int streamed;
  int next_check;
  longint stall;
  string text;

  // Run shape. The first two runs need the forced channel's echoes, so that
  // channel is never masked in them, and the second run keeps KF at 2 or more
  // for its weak channel.
  lines = run == 0 ? $urandom_range(2, 3) : $urandom_range(1, 3);
  cfg.kc = $urandom_range(1, 3);
  cfg.kf = $urandom_range(run == 1 ? 2 : 1, 4);
  cfg.seed = $urandom_range(1, 65535);
  cfg.dither_en = $urandom_range(0, 1);
  length = cfg.kc + cfg.kf;
  foreach (cfg.mask[c]) cfg.mask[c] = $urandom_range(0, 9) == 0 ? 0 : (1 << SPADS) - 1;
  if (run <= 1) cfg.mask[forced] = (1 << SPADS) - 1;
  $display("run %0d: %0d lines, KC %0d KF %0d P %0d SEED %04h DITHER_EN %0d", run, lines, cfg.kc,
           cfg.kf, cfg.period, cfg.seed, cfg.dither_en);
  text = "  masked off:";
  foreach (cfg.mask[c]) if (cfg.mask[c] == 0) text = {text, $sformatf(" %0d", c)};
  $display("%s", text);

  // Settings written while idle. The first run ends a period and raises
  // both alarms on one channel.
  if (run == 0) begin
    int period;
    period = $urandom_range(1, lines);
    $display("  STAT_PERIOD written %0d", period);
    stat_write_period(period);
    for (int c = 0; c < NUM_CH; c++) begin
      if (c == forced) begin
        $display("  CH_ALARM[%0d] written NORET 1 SAT 1", c);
        stat_write_thr(c, 32'h0001_0001);
      end else begin
        stat_random_thr(c, "idle");
      end
    end
  end else begin
    if ($urandom_range(0, 1) == 1) stat_random_period("idle");
    for (int c = 0; c < NUM_CH; c++) if ($urandom_range(0, 2) == 0) stat_random_thr(c, "idle");
    if ($urandom_range(0, 2) == 0) stat_random_clear("idle");
    if ($urandom_range(0, 1) == 1) begin
      logic [3:0] enable;
      enable = stat_draw_enable();
      $display("  IRQ_ENABLE %04b", enable);
      apb.write(int'(REG_IRQ_ENABLE), 32'(enable));
    end
  end

  // Sink
  stall = 0;
  case ($urandom_range(
      0, 9
  ))
    0, 1, 2, 3, 4, 5: begin
      $display("  sink always ready");
      u_sink.set_always();
    end
    6, 7, 8: begin
      int percent;
      percent = $urandom_range(30, 100);
      $display("  sink ready in %0d%% of cycles", percent);
      u_sink.set_random(percent);
    end
    default: begin
      stall = $urandom_range(500, 5000);
      $display("  sink stalled for %0d cycles", stall);
    end
  endcase

  // Lines, each channel keeping its kind or drawing a new one
  foreach (kinds[c]) kinds[c] = stat_draw_kind();
  first_line = stat_fired.size();
  for (int i = 0; i < lines; i++) begin
    scene_clear();
    text = $sformatf(
        "  line %0d, channels returning (R), weak (W), dark (D) and saturated (S):",
        stat_fired.size()
    );
    for (int c = 0; c < NUM_CH; c++) begin
      if (i > 0 && $urandom_range(0, 3) == 0) kinds[c] = stat_draw_kind();
      if (run == 0 && c == forced) kinds[c] = i % 2 == 0 ? STAT_DARK : STAT_SATURATED;
      if (run == 1 && i == 0 && c == forced) kinds[c] = STAT_WEAK;
      stat_scene_channel(c, kinds[c]);
      case (kinds[c])
        STAT_RETURN: text = {text, " R"};
        STAT_WEAK: text = {text, " W"};
        STAT_DARK: text = {text, " D"};
        default: text = {text, " S"};
      endcase
    end
    $display("%s", text);
    sb.make_line(cfg, spad);
    stat_fired.push_back(sb.drive_q[$]);
  end
  stat_ambient_run(first_line);

  // Actions in mid-run, at a shot and a delay. The first run keeps its
  // period and thresholds.
  actions = $urandom_range(0, 5);
  for (int i = 0; i < actions; i++) begin
    act_fire.push_back($urandom_range(0, lines * length - 1));
    act_delay.push_back($urandom_range(0, cfg.period));
    // CNT_CLR is drawn twice as often as the others
    act_kind.push_back(run == 0 ? $urandom_range(2, 8) : $urandom_range(0, 8));
    if (act_kind[i] == 8) act_kind[i] = 3;
  end
  act_fire.sort();
  text = "  actions (shot, delay, kind):";
  foreach (act_fire[i])
    text = {text, $sformatf(" (%0d, %0d, %0d)", act_fire[i], act_delay[i], act_kind[i])};
  $display("%s", text);

  // Run
  cfg.line_count = lines;
  watchdog = cycle + 4 * longint'(lines * length * cfg.period) + stall + 100000;
  stat_configure();
  if (stall > 0) u_sink.set_stall(stall);
  first_fire = u_laser.fires;
  run_end_fires = first_fire + lines * length;
  streamed = stat_streamed;
  next_check = 1;
  act_index = 0;
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
  while ((act_index < actions || stat_streamed < streamed + lines) && cycle < watchdog - 10) begin
    if (act_index < actions && u_laser.fires > first_fire + act_fire[act_index]) begin
      repeat (act_delay[act_index]) @(posedge clk);
      stat_random_action(act_kind[act_index], $sformatf("run %0d action %0d", run, act_index),
                         run_end_fires);
      act_index++;
    end else if (stat_streamed >= streamed + next_check) begin
      stat_check_some($sformatf("run %0d line %0d", run, next_check));
      if ($urandom_range(0, 1) == 1) stat_random_action(4, "after the check", run_end_fires);
      next_check = stat_streamed - streamed + 1;
    end else begin
      @(posedge clk);
    end
  end
  wait_idle();
  u_sink.set_always();

  // Idle checks
  stat_check($sformatf("run %0d idle", run));
  check_counters($sformatf("run %0d idle", run));
  if ($urandom_range(0, 3) == 0) stat_cnt_clear("idle", run_end_fires);
  if ($urandom_range(0, 1) == 1) stat_random_action(4, "idle", run_end_fires);
endtask

task automatic test_stat_random();
  int runs;
  int forced;
  stat_begin(stat_draw_enable() & ~(4'(1) << IRQ_DONE));
  cfg.coinc_n = 1;
  cfg.period = $urandom_range(0, 1) ? $urandom_range(960, 1100) : $urandom_range(1100, 1300);
  runs = $urandom_range(4, 6);
  if (ci_form) runs = 4;
  forced = $urandom_range(0, NUM_CH - 1);
  $display("random statistics: %0d runs, P %0d, channel %0d forced in the first run", runs,
           cfg.period, forced);
  foreach (cfg.t0[c]) $display("  ch %0d: T0 %0d CAL %0d", c, cfg.t0[c], cfg.cal[c]);
  stat_check("after reset");
  for (int run = 0; run < runs; run++) stat_random_run(run, forced);
  check_counters("after the last run");

  $display(
      "statistics run: %0d period ends, alarms raised NORET %0d SAT %0d, %0d crossings of a set alarm",
      stat_period_ends, stat_raised[0], stat_raised[1], stat_recrosses);
  $display(
      "actions: %0d done, %0d while a line ran, %0d skipped; CNT_CLR %0d, %0d in mid-line; %0d partial checks",
      stat_mid_done, stat_mid_line, stat_mid_skipped, stat_cnt_clears, stat_cnt_clears_mid,
      stat_partial_checks);
  if (stat_period_ends == 0) sb.fail("testbench: no statistics period ended");
  if (stat_raised[0] == 0 || stat_raised[1] == 0)
    sb.fail($sformatf("testbench: alarms raised NORET %0d SAT %0d", stat_raised[0], stat_raised[1]
            ));
  stat_scene_report();
  stat_end();
endtask
