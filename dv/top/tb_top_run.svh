// Counted runs restarted by EN written 0 and then 1

// How a run of the restart test ends
typedef enum int {
  RESTART_NONE,   // it clears EN itself
  RESTART_LINE,   // EN toggled in the given line of the run
  RESTART_DELAY,  // 1 written while the last shot waits out its dither delay
  RESTART_AT      // 1 written in the access phase of F plus the given offset
} restart_kind_e;

// Tap mask of the dither generator, kept apart from the package's constant
// so that a wrong constant cannot move the expectation
localparam logic [15:0] RESTART_TAPS = 16'hB400;

// Dither of shot k after an apply of seed
function automatic int restart_dither(int seed, int k);
  logic [15:0] state;
  state = 16'(seed);
  repeat (k) state = (state >> 1) ^ (state[0] ? RESTART_TAPS : 16'h0);
  return int'(state[7:0]);
endfunction

// A toggle in line i lets that line complete, and the new run follows it
function automatic int restart_lines(int count, restart_kind_e kind, int arg);
  return kind == RESTART_LINE ? arg + 1 : count;
endfunction

function automatic bit restart_follows(restart_kind_e kind, int arg);
  return kind == RESTART_LINE || kind == RESTART_DELAY || (kind == RESTART_AT && arg < 0);
endfunction

// A seed that delays the last shot of a run toggled in its dither delay by
// 32 fine bins or more, and that of a run toggled around its fire by 16 or
// more, so that F - 1 comes after the slot
function automatic int restart_seed(int count, int length, restart_kind_e kinds[$], int args[$]);
  for (int tries = 0; tries < 10000; tries++) begin
    int seed;
    int shots;
    bit good;
    seed  = $urandom_range(1, 65535);
    shots = 0;
    good  = 1;
    foreach (kinds[r]) begin
      shots += restart_lines(count, kinds[r], args[r]) * length;
      if (kinds[r] == RESTART_DELAY && restart_dither(seed, shots - 1) < 32) good = 0;
      if (kinds[r] == RESTART_AT && restart_dither(seed, shots - 1) < 16) good = 0;
    end
    if (good) return seed;
  end
  $fatal(1, "testbench: no seed fits the restart plan");
  return 1;
endfunction

// Shots of the sequence that fired in or before last_cycle
function automatic int restart_fired(int base, longint last_cycle);
  int fired;
  fired = meet_fires.size() - base;
  while (fired > 0 && meet_fires[base+fired-1] > last_cycle) fired--;
  return fired;
endfunction

// A CTRL read whose setup phase starts on the rising edge it is called on,
// so that polled reads come every second cycle
task automatic restart_read(output logic [31:0] data, output longint when);
  logic err;
  apb.transfer(0, clm_tb_reg("CTRL", 0), '0, '0, data, err, 1);
  when = access_cycle;
  if (err !== 1'b0) sb.fail("CTRL read: PSLVERR");
endtask

// CTRL polled until EN reads 0, a read is wrong, or stop shots have fired.
// EN must read 1 until the second cycle after shot last fires, and 0 from
// then on.
task automatic restart_poll(int base, int last, int stop, output bit cleared, output bit failed,
                            output longint zero_when);
  logic [31:0] data;
  longint when;
  longint limit;
  limit  = cycle + longint'(last + 4 - (meet_fires.size() - base)) * cfg.period;
  failed = 0;
  do begin
    bit expected;
    int fired;
    restart_read(data, when);
    fired = restart_fired(base, when - 2);
    expected = fired <= last;
    if (data !== 32'(expected)) begin
      sb.fail($sformatf(
              "CTRL read in cycle %0d reads %08h, expected EN %0b (%0d of %0d shots fired by cycle %0d)",
              when,
              data,
              expected,
              fired,
              last + 1,
              when - 2
              ));
      failed = 1;
    end
  end while (!failed && data[0] === 1'b1 && meet_fires.size() - base < stop && cycle < limit);
  cleared   = data[0] !== 1'b1;
  zero_when = when;
  if (!failed && !cleared && meet_fires.size() - base < stop) begin
    sb.fail($sformatf("EN still reads 1 in cycle %0d", when));
    failed = 1;
  end
endtask

function automatic void restart_cleared(string where, int base, longint when);
  if (meet_fires.size() - base > 0)
    $display(
        "%s: %0d shots, EN read 0 in cycle %0d, %0d cycles after the last shot",
        where,
        meet_fires.size() - base,
        when,
        when - meet_fires[meet_fires.size()-1]
    );
endfunction

// End of a run that is not restarted. A run that stopped short or went on
// is reset, so that the next case starts clean.
task automatic restart_end(string where, int base, int total, output bit ok);
  int fired;
  wait_quiet(2);
  fired = meet_fires.size() - base;
  ok = fired == total;
  if (!ok) begin
    sb.fail($sformatf("%s: %0d shots fired, expected %0d", where, fired, total));
    hold_reset(4);
    return;
  end
  wait_idle();
  apb.check(clm_tb_reg("CTRL", 0), 0);
  check_status(where, 0, 0);
endtask

// Slots from the fire cycles and the dither of each shot. Shots follow in
// consecutive slots, but where the test started a run after an end.
task automatic restart_slots(string where, int base, int seed, int starts[$], int shots[$],
                             longint fires[$]);
  foreach (shots[i])
    if (meet_fires[base+shots[i]] != fires[i])
      sb.fail($sformatf(
              "testbench: %s: shot %0d fired in cycle %0d, predicted %0d",
              where,
              shots[i],
              meet_fires[base+shots[i]],
              fires[i]
              ));
  for (int k = 1; base + k < meet_fires.size(); k++) begin
    longint previous;
    longint slot;
    bit started;
    previous = meet_fires[base+k-1] - (restart_dither(seed, k - 1) >> 3);
    slot = meet_fires[base+k] - (restart_dither(seed, k) >> 3);
    started = 0;
    foreach (starts[i]) if (starts[i] == k) started = 1;
    if (started ? (slot - previous) % cfg.period != 0 : slot - previous != cfg.period)
      sb.fail($sformatf(
              "%s: shot %0d in slot %0d, %0d cycles after the slot of the shot before",
              where,
              k,
              slot,
              slot - previous
              ));
  end
endtask

// Runs of the plan from one apply, up to an end that fails. Returns how
// many runs of the plan it has dealt with. A run whose own toggle was never
// reached is tried again from a new apply.
task automatic restart_part(int count, restart_kind_e kinds[$], int args[$], output int done);
  int enable;
  int ctrl;
  int length;
  int base;
  int shots;
  int total;
  int made;
  bit chained;
  int starts[$];
  int predicted_shot[$];
  longint predicted_fire[$];
  string title;
  enable = clm_tb_reg("CTRL_EN", 0);
  ctrl   = clm_tb_reg("CTRL", 0);
  length = cfg.kc + cfg.kf;
  total  = 0;
  foreach (kinds[r]) total += restart_lines(count, kinds[r], args[r]) * length;
  cfg.seed = restart_seed(count, length, kinds, args);
  watchdog = cycle + longint'(total + 4 * kinds.size() + 4) * cfg.period + 20000;
  title = $sformatf("LINE_COUNT %0d KC %0d KF %0d SEED %04h", count, cfg.kc, cfg.kf, cfg.seed);
  $display("%s: %0d runs, %0d shots", title, kinds.size(), total);

  base = meet_fires.size();
  run_lines(count, 0);
  made = count;
  shots = 0;
  chained = 1;
  done = 0;
  foreach (kinds[r]) begin
    string where;
    int first;
    int last;
    int stop;
    bit cleared;
    bit failed;
    bit ok;
    longint zero_when;
    where = $sformatf("%s, run %0d", title, r);
    first = shots;
    shots += restart_lines(count, kinds[r], args[r]) * length;
    last = shots - 1;
    done = r > 0 ? r : 1;

    // A run after an end
    if (!chained) begin
      while (made < shots / length) begin
        sb.make_line(cfg, spad);
        made++;
      end
      starts.push_back(first);
      apb.write(ctrl, enable);
    end

    // Polled up to the toggle
    case (kinds[r])
      RESTART_NONE: stop = shots + 1;
      RESTART_LINE: stop = first + args[r] * length + $urandom_range(1, length - 1);
      default: stop = shots - 1;
    endcase
    restart_poll(base, last, stop, cleared, failed, zero_when);
    if (kinds[r] == RESTART_NONE || cleared || failed) begin
      if (kinds[r] == RESTART_NONE) done = r + 1;
      restart_cleared(where, base, zero_when);
      restart_end(where, base, shots, ok);
      if (!ok) return;
      chained = 0;
      continue;
    end

    // Lines of the new run, queued before it can start
    chained = restart_follows(kinds[r], args[r]);
    if (chained) begin
      int upto;
      upto = shots / length +
          (r + 1 < kinds.size() ? restart_lines(count, kinds[r+1], args[r+1]) : count);
      while (made < upto) begin
        sb.make_line(cfg, spad);
        made++;
      end
    end

    // EN written 0 and then 1
    if (kinds[r] == RESTART_LINE) begin
      repeat ($urandom_range(0, cfg.period / 2)) @(posedge clk);
      apb.write(ctrl, 0);
      apb.write(ctrl, enable);
      $display("%s: EN written 0 and 1 in line %0d after %0d shots of the run, 1 in cycle %0d",
               where, args[r], meet_fires.size() - base - first, access_cycle);
    end else begin
      longint slot;
      longint fire;
      longint at;
      int dither;
      dither = restart_dither(cfg.seed, shots - 1);
      slot   = meet_fires[base+shots-2] - (restart_dither(cfg.seed, shots - 2) >> 3) + cfg.period;
      fire   = slot + (dither >> 3);
      apb.write(ctrl, 0);
      if (kinds[r] == RESTART_DELAY) at = slot + $urandom_range(1, int'(fire - slot) - 2);
      else at = fire + args[r];
      meet_write_at(at, ctrl, enable, 4'hF);
      predicted_shot.push_back(shots - 1);
      predicted_fire.push_back(fire);
      $display(
          "%s: last shot in slot %0d with dither %0d fires in cycle F = %0d, 1 written in F %s %0d",
          where, slot, dither, fire, at < fire ? "-" : "+", at < fire ? fire - at : at - fire);
    end
    done = r + 1;

    // A 1 that is lost: EN reads 0 from F + 2 and no line follows
    if (!chained) begin
      restart_poll(base, last, shots + 1, cleared, failed, zero_when);
      restart_cleared(where, base, zero_when);
      restart_end(where, base, shots, ok);
      if (!ok) return;
    end
  end
  restart_slots(title, base, cfg.seed, starts, predicted_shot, predicted_fire);
endtask

// EN written 0 and then 1 in a counted run, and the run that follows. With
// LINE_COUNT 1 the toggle comes in the line, in the last shot's dither
// delay, and with the 1 in F - 1, F and F + 1 around the last fire, then a
// run without a toggle. With 2 and 3 it comes in an earlier line, in the
// last line and in the dither delay.
task automatic test_line_count_restart();
  restart_kind_e kinds[$];
  int args[$];
  int done;
  cfg_random_channels();
  scene_returns(2, 10.0, 2.5);
  for (int count = 1; count <= 3; count++) begin
    cfg.kc = count == 1 ? 2 : 1;
    cfg.kf = 1;
    case (count)
      1: begin
        kinds = '{RESTART_LINE, RESTART_DELAY, RESTART_AT, RESTART_AT, RESTART_AT, RESTART_NONE};
        args  = '{0, 0, -1, 0, 1, 0};
      end
      2: begin
        kinds = '{RESTART_LINE, RESTART_LINE, RESTART_DELAY, RESTART_NONE};
        args  = '{0, 1, 0, 0};
      end
      default: begin
        kinds = '{RESTART_LINE, RESTART_LINE, RESTART_DELAY, RESTART_NONE};
        args  = '{1, 2, 0, 0};
      end
    endcase
    while (kinds.size() > 0) begin
      restart_part(count, kinds, args, done);
      repeat (done) begin
        void'(kinds.pop_front());
        void'(args.pop_front());
      end
    end
  end
endtask
