// Timing of spatial coincidence: latency with it on, and neighbours skewed by their time zeros

// Every pixel of a row within SKEW_MAX of the others, so every neighbour is usable
function automatic void sp_close_t0();
  for (int r = 0; r < ROWS; r++) begin
    int base;
    base = $urandom_range(0, 1023 - SPATIAL_SKEW);
    for (int c = 0; c < NUM_CH; c++) cfg.t0[r*NUM_CH+c] = base + $urandom_range(0, SPATIAL_SKEW);
  end
endfunction

// COUNT returns at the same gate bins in every channel of row 0, spaced as
// in add_returns, so that the neighbours confirm them
function automatic void sp_scene_returns(int count, real photons, real sigma,
                                         real ambient = 2.0e-4);
  int gates[$];
  int gate;
  gate = $urandom_range(200, 1500);
  for (int r = 0; r < count; r++) begin
    gates.push_back(gate);
    gate = gate + 8 * (cfg.min_sep + cfg.boxcar) + $urandom_range(64, 4000 / count);
    if (gate > GATE_BINS - 200) break;
  end
  for (int c = 0; c < NUM_CH; c++) begin
    clm_tb_scene sc;
    sc = spad.scene[c];
    sc.ambient = ambient;
    sc.dead_bins = 4;
    sc.crosstalk = 0.02;
    sc.afterpulse = 0.01;
    foreach (gates[i]) sc.add_return(real'(cfg.t0[c] + gates[i]) + uniform() * 2.0, sigma, photons);
  end
endfunction

// The last COUNT lines must carry most of their echoes, or the figure
// would be that of lines with little to range
function automatic void sp_check_echoes(int count);
  int echoes;
  int possible;
  echoes   = 0;
  possible = 0;
  for (int i = dma_lines.size() - count; i < dma_lines.size(); i++) begin
    if (i < 0) continue;
    for (int p = 0; p < dma_lines[i].cfg.records(); p++) echoes += dma_lines[i].valid_echoes(p);
    possible += dma_lines[i].cfg.line_beats();
  end
  $display("SP_MODE %0d: %0d valid echoes of %0d", cfg.sp_mode, echoes, possible);
  if (4 * echoes < 3 * possible)
    sb.fail($sformatf("SP_MODE %0d: only %0d valid echoes of %0d", cfg.sp_mode, echoes, possible));
endfunction

// The same line with SP_MODE 0 and then with the test's SP_MODE, every
// channel on one time zero, dither off and identical hits in every channel,
// so that the neighbours confirm every accept. Zone loads, fine buffers and
// the last record must come exactly SP_DELAY cycles later.
task automatic sp_delay_pass();
  clm_tb_line lines[2];
  int mode;
  int t0;
  int hits[$];
  mode = cfg.sp_mode;
  cfg.dither_en = 0;
  cfg.sp_n = 1;
  t0 = $urandom_range(0, 1023);
  foreach (cfg.t0[p]) cfg.t0[p] = t0;
  foreach (cfg.mask[p]) cfg.mask[p] = (1 << SPADS) - 1;

  // Accepts a holdoff apart at a peak for each zone
  for (int z = 0; z < ZONES; z++) begin
    int gate;
    gate = 400 + z * (GATE_BINS - 800) / ZONES + $urandom_range(0, 200);
    for (int i = 0; i < 4; i++)
    hits.push_back(($urandom_range(0, SPADS - 1) << OFFSET_BITS) | (t0 + gate + 9 * i));
  end
  scene_clear();
  for (int c = 0; c < NUM_CH; c++) begin
    spad.scene[c].fixed_coarse = hits;
    spad.scene[c].fixed_fine   = hits;
  end

  for (int pass = 0; pass < 2; pass++) begin
    cfg.sp_mode = pass ? mode : 0;
    cfg.line_count = 1;
    cfg.clamp_all();
    sb.make_line(cfg, spad);
    lines[pass] = sb.drive_q[sb.drive_q.size()-1];
    configure(cfg);
    apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
    wait_idle();
  end
  cfg.sp_mode = mode;

  $display(
      "delay pass, T0 %0d: last record %0d cycles after the gate end with SP_MODE 0, %0d with %0d",
      t0, lines[0].record_latency, lines[1].record_latency, mode);
  if (lines[1].record_latency - lines[0].record_latency != SPATIAL_DELAY)
    sb.fail($sformatf(
            "last record %0d cycles after the gate end with SP_MODE 0 and %0d with SP_MODE %0d",
            lines[0].record_latency,
            lines[1].record_latency,
            mode
            ));
  for (int c = 0; c < NUM_CH; c++) begin
    if (lines[1].zone_latency[c] - lines[0].zone_latency[c] != SPATIAL_DELAY)
      sb.fail($sformatf(
              "channel %0d: zone load %0d cycles after the gate end with SP_MODE 0 and %0d with SP_MODE %0d",
              c,
              lines[0].zone_latency[c],
              lines[1].zone_latency[c],
              mode
              ));
    if (lines[1].fine_latency[c] - lines[0].fine_latency[c] != SPATIAL_DELAY)
      sb.fail($sformatf(
              "channel %0d: fine buffer %0d cycles after the gate end with SP_MODE 0 and %0d with SP_MODE %0d",
              c,
              lines[0].fine_latency[c],
              lines[1].fine_latency[c],
              mode
              ));
    if (lines[0].valid_echoes(c) != ZONES)
      sb.fail($sformatf("delay pass: channel %0d has %0d valid echoes", c, lines[0].valid_echoes(c)
              ));
  end
endtask

// Sub-phases (d & 7) of COUNT shots from shot FIRST after the seed is loaded
function automatic logic [SUB-1:0] sp_phases(int seed, int first, int count);
  logic [15:0] state;
  sp_phases = '0;
  state = 16'(seed);
  for (int k = 0; k < first + count; k++) begin
    if (k >= first) sp_phases[state[SUB_W-1:0]] = 1'b1;
    state = (state >> 1) ^ (state[0] ? LFSR_TAPS : 16'h0);
  end
endfunction

// A seed whose line has every sub-phase in its coarse shots and in its fine shots
function automatic int sp_cover_seed(int kc, int kf);
  int start;
  start = $urandom_range(1, 65535);
  for (int i = 0; i < 65535; i++) begin
    int seed;
    seed = (start + i - 1) % 65535 + 1;
    if (&sp_phases(seed, 0, kc) && &sp_phases(seed, kc, kf)) return seed;
  end
  return -1;
endfunction

// Time zero steps between neighbours: equal, one under, at and one past SKEW_MAX
localparam int SP_STEPS = 7;
localparam int SP_STEP[SP_STEPS] = '{
    0,
    SPATIAL_SKEW - 1,
    -(SPATIAL_SKEW - 1),
    SPATIAL_SKEW,
    -SPATIAL_SKEW,
    SPATIAL_SKEW + 1,
    -(SPATIAL_SKEW + 1)
};

// A chain of time zeros whose steps take every value, each from both
// sides, and a channel whose neighbours are both SKEW_MAX later and one
// whose neighbours are both SKEW_MAX earlier
function automatic void sp_skew_t0(ref int steps[$]);
  int run  [$];
  int at;
  int low;
  int high;
  int t0;
  steps.delete();
  foreach (SP_STEP[i]) steps.push_back(SP_STEP[i]);
  while (steps.size() < NUM_CH - 4) steps.push_back(SP_STEP[$urandom_range(0, SP_STEPS-1)]);
  steps.shuffle();
  run = '{-SPATIAL_SKEW, SPATIAL_SKEW, -SPATIAL_SKEW};
  at  = $urandom_range(0, steps.size());
  foreach (run[i]) steps.insert(at + i, run[i]);

  t0   = 0;
  low  = 0;
  high = 0;
  foreach (steps[i]) begin
    t0 += steps[i];
    if (t0 < low) low = t0;
    if (t0 > high) high = t0;
  end
  t0 = $urandom_range(0, 1023 - (high - low)) - low;
  cfg.t0[0] = t0;
  foreach (steps[i]) cfg.t0[i+1] = cfg.t0[i] + steps[i];
endfunction

function automatic string sp_list(int values[$]);
  sp_list = "";
  foreach (values[i]) sp_list = {sp_list, i ? " " : "", $sformatf("%0d", values[i])};
endfunction

// Probe offsets of the odd channels against the even ones: each side of
// the confirmation reach, seen from both channels
function automatic void sp_probe_offsets(ref int offsets[$]);
  int reach;
  int flag;
  reach = cfg.sp_win;
  flag = cfg.window - 1;
  offsets = '{
      0,
      reach,
      reach + 1,
      -reach,
      -reach - 1,
      -(reach + flag),
      -(reach + flag + 1),
      reach + flag,
      reach + flag + 1
  };
endfunction

// Gate bin of a channel's probe hits in group j. The first and the last
// group put the probes on the first and the last gate bin.
function automatic int sp_probe_gate(int j, int groups, int offset, int c);
  int gate;
  if (j == 0) gate = 0;
  else if (j == groups - 1) gate = GATE_BINS - 1 - offset;
  else gate = 500 * j;
  return gate + (c % 2 ? offset : 0);
endfunction

// A neighbour's two-SPAD probe at bin q sets its flag from q to q + W - 1
function automatic bit sp_probe_confirmed(int j, int groups, int offset, int c);
  int usable;
  int seen;
  int own;
  usable = 0;
  seen = 0;
  own = sp_probe_gate(j, groups, offset, c);
  for (int n = c - 1; n <= c + 1; n += 2) begin
    int q;
    if (n < 0 || n >= NUM_CH) continue;
    if (cfg.t0[n] - cfg.t0[c] > SPATIAL_SKEW || cfg.t0[c] - cfg.t0[n] > SPATIAL_SKEW) continue;
    usable++;
    q = sp_probe_gate(j, groups, offset, n);
    if (q < 0 || q > GATE_BINS - 1) continue;
    if (q <= own + cfg.sp_win && q + cfg.window - 1 >= own - cfg.sp_win) seen++;
  end
  return seen >= (cfg.sp_mode < usable ? cfg.sp_mode : usable);
endfunction

function automatic int sp_coarse_bin(clm_tb_line line, int p, int bin);
  return int'(line.chist[p][bin/WORD_BINS][BIN_W*(bin%WORD_BINS)+:BIN_W]);
endfunction

task automatic test_spatial_skew();
  int settings[4][3];
  int kc;
  int kf;
  settings = '{'{1, 8, SP_WIN_MAX}, '{2, WIN_MAX, SP_WIN_MAX}, '{1, WIN_MAX, 0}, '{2, 8, -1}};
  kc = 10;
  kf = 10;
  if (SKEW_MAX != SPATIAL_SKEW || SP_DELAY != SPATIAL_DELAY)
    sb.fail($sformatf("package SKEW_MAX %0d and SP_DELAY %0d", SKEW_MAX, SP_DELAY));
  if (NUM_CH < SP_STEPS + 4) begin
    sb.fail($sformatf("top_spatial_skew needs %0d channels for its steps", SP_STEPS + 4));
    return;
  end
  dma_irq_setup();
  foreach (settings[pass]) begin
    int steps[$];
    int offsets[$];
    int groups;
    int agree;
    int probes;
    int rejected;
    logic [SUB-1:0] coarse_phases;
    logic [SUB-1:0] fine_phases;
    clm_tb_line line;
    string where;

    cfg_random_channels();
    cfg.kc = kc;
    cfg.kf = kf;
    cfg.period = PERIOD_MIN;
    cfg.coinc_n = 2;
    cfg.holdoff = 8;
    cfg.blank = 0;
    cfg.sp_mode = settings[pass][0];
    cfg.window = settings[pass][1];
    cfg.sp_win = settings[pass][2] < 0 ? $urandom_range(0, SP_WIN_MAX) : settings[pass][2];
    cfg.sp_n = 2;
    foreach (cfg.mask[p]) cfg.mask[p] = (1 << SPADS) - 1;
    sp_skew_t0(steps);
    cfg.seed = sp_cover_seed(kc, kf);
    if (cfg.seed < 0) begin
      sb.fail("testbench: no seed gives every sub-phase");
      return;
    end
    cfg.clamp_all();
    where = $sformatf(
        "SP_MODE %0d, WINDOW %0d, SP_WIN %0d, SEED %04h",
        cfg.sp_mode,
        cfg.window,
        cfg.sp_win,
        cfg.seed
    );
    $display("%s, time zero steps %s", where, sp_list(steps));

    // Two-SPAD probes in every channel, the odd channels shifted against
    // the even ones, a return that every channel sees and a little ambient
    sp_probe_offsets(offsets);
    groups = offsets.size() + 2;
    offsets.shuffle();
    offsets.push_front(cfg.sp_win);
    offsets.push_back(cfg.sp_win);
    scene_clear();
    for (int c = 0; c < NUM_CH; c++) begin
      clm_tb_scene sc;
      sc = spad.scene[c];
      sc.ambient = 2.0e-4;
      sc.dead_bins = 4;
      sc.add_return(real'(cfg.t0[c] + 4700), 1.0, 8.0);
      for (int j = 0; j < groups; j++) begin
        int first;
        int second;
        int t;
        t = cfg.t0[c] + sp_probe_gate(j, groups, offsets[j], c);
        first = $urandom_range(0, SPADS - 1);
        second = (first + $urandom_range(1, SPADS - 1)) % SPADS;
        sc.fixed_coarse.push_back((first << OFFSET_BITS) | t);
        sc.fixed_coarse.push_back((second << OFFSET_BITS) | t);
      end
      sc.fixed_fine = sc.fixed_coarse;
    end

    u_mem.set_ready(100, 100, 1, 4);
    dma_arm(dma_random_base(), '1);
    run_lines(1);
    dma_finish(where);

    // Every sub-phase on the coarse shots and on the fine shots
    line = dma_lines[dma_lines.size()-1];
    coarse_phases = '0;
    fine_phases = '0;
    foreach (line.pulses[k])
    if (k < kc) coarse_phases[line.pulses[k][SUB_W-1:0]] = 1'b1;
    else fine_phases[line.pulses[k][SUB_W-1:0]] = 1'b1;
    $display("%s: sub-phases %08b on the coarse shots and %08b on the fine shots", where,
             coarse_phases, fine_phases);
    if (!(&coarse_phases) || !(&fine_phases) || line.pulses.size() != kc + kf)
      sb.fail($sformatf(
              "%s: sub-phases %08b on the coarse shots and %08b on the fine shots",
              where,
              coarse_phases,
              fine_phases
              ));

    // The model must confirm and reject probes as built
    agree = 0;
    probes = 0;
    rejected = 0;
    for (int j = 0; j < groups; j++)
    for (int c = 0; c < NUM_CH; c++) begin
      int gate;
      bit expected;
      bit seen;
      gate = sp_probe_gate(j, groups, offsets[j], c);
      if (gate < 0 || gate > GATE_BINS - 1) continue;
      expected = sp_probe_confirmed(j, groups, offsets[j], c);
      seen = sp_coarse_bin(line, c, gate >> 3) >= kc;
      probes++;
      if (!expected) rejected++;
      if (seen == expected) agree++;
      else
        $display(
            "%s: probe %0d of channel %0d at gate bin %0d, built %s, coarse bin %0d",
            where,
            j,
            c,
            gate,
            expected ? "to be confirmed" : "to be rejected",
            sp_coarse_bin(
                line, c, gate >> 3
            )
        );
    end
    $display("%s: %0d probes, %0d built to be rejected, %0d as built in the model", where, probes,
             rejected, agree);
    if (rejected == 0 || rejected == probes || 10 * agree < 9 * probes)
      sb.fail($sformatf(
              "%s: the model took %0d of %0d probes as built, %0d built to be rejected",
              where,
              agree,
              probes,
              rejected
              ));
  end
endtask

// Counter latency with spatial coincidence on

// Gate cycles of each channel's burst, the cycle of the burst that the
// clear is aimed at, and the delays searched. Time zeros spread the bursts
// over 13 cycles, so every delay searched puts the last lost hit inside
// every channel's burst.
localparam int COUNT_BURST = 192;
localparam int COUNT_AIM = 128;
localparam int COUNT_DELAY_MIN = -32;
localparam int COUNT_DELAY_MAX = 100;

// Cycles from a hit to its count, found from the counts a clear let through
longint count_singles_delay[NUM_CH];
longint count_accepts_delay[NUM_CH];

// Channel c fires one SPAD at gate bin first + 8i for i = 0 .. COUNT_BURST - 1
// in both shots, so it counts one single and one accept a cycle. The counts
// after a clear in cycle at are the hits counted after it, and the cycle of
// the last hit lost gives the delay. Returns -1 unless exactly one delay
// fits the count.
function automatic longint count_delay(clm_tb_line line, int c, int first, longint at,
                                       longint count);
  longint found;
  found = -1;
  for (longint delay = COUNT_DELAY_MIN; delay <= COUNT_DELAY_MAX; delay++) begin
    longint expected;
    expected = 0;
    foreach (line.fires[s])
    for (int i = 0; i < COUNT_BURST; i++)
    if (line.fires[s] + ((line.cfg.t0[c] + first + 8 * i) >> 3) + delay > at) expected++;
    if (expected == count) begin
      if (found >= 0) return -1;
      found = delay;
    end
  end
  return found;
endfunction

// One line of KC = KF = 1 with the bursts, a CNT_CLR aimed into the first
// shot's burst, and the delays of SINGLES and ACCEPTS of every channel
task automatic count_delay_line(int first, int base);
  clm_tb_line line;
  longint at;
  int fires;
  cfg.line_count = 1;
  cfg.clamp_all();
  fires = u_laser.fires;
  run_lines(1, 0);
  line = sb.drive_q[sb.drive_q.size()-1];
  while (u_laser.fires == fires && cycle < watchdog - 10) @(posedge clk);
  at = u_laser.last_fire_cycle + ((base + first) >> 3) + COUNT_AIM + $urandom_range(0, 3);
  meet_write_at(at, clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_CNT_CLR", 0), 4'hF);
  wait_idle();
  for (int c = 0; c < NUM_CH; c++) begin
    logic [31:0] singles;
    logic [31:0] accepts;
    if (line.singles[c] != 2 * COUNT_BURST || line.accepts[c] != 2 * COUNT_BURST)
      sb.fail($sformatf(
              "testbench: SP_MODE %0d: channel %0d has %0d singles and %0d accepts in the model",
              cfg.sp_mode,
              c,
              line.singles[c],
              line.accepts[c]
              ));
    apb.read(clm_tb_reg("CH_SINGLES", c), singles);
    apb.read(clm_tb_reg("CH_ACCEPTS", c), accepts);
    sb.singles_total[c] = singles;
    sb.accepts_total[c] = accepts;
    count_singles_delay[c] = count_delay(line, c, first, at, singles);
    count_accepts_delay[c] = count_delay(line, c, first, at, accepts);
    if (count_singles_delay[c] < 0 || count_accepts_delay[c] < 0)
      sb.fail($sformatf(
              "SP_MODE %0d: channel %0d SINGLES %0d and ACCEPTS %0d after CNT_CLR in cycle %0d fit no single delay",
              cfg.sp_mode,
              c,
              singles,
              accepts,
              at
              ));
  end
  $display(
      "SP_MODE %0d, CNT_CLR in cycle %0d: channel 0 counts SINGLES %0d and ACCEPTS %0d cycles after the hit",
      cfg.sp_mode, at, count_singles_delay[0], count_accepts_delay[0]);
endtask

// The same bursts with SP_MODE 0, 1 and 2: every channel must count its
// singles and its accepts exactly SP_DELAY cycles later with spatial
// coincidence on. Time zeros stay within SKEW_MAX of each other, except on
// one channel, which leaves its neighbours without a usable neighbour on
// that side and has none itself.
task automatic test_spatial_count_delay();
  longint singles_off[NUM_CH];
  longint accepts_off[NUM_CH];
  int first;
  int base;
  int far;
  cfg_random_channels();
  cfg.dither_en = 0;
  cfg.kc = 1;
  cfg.kf = 1;
  cfg.coinc_n = 1;
  cfg.window = 8;
  cfg.holdoff = HOLDOFF_MIN;
  cfg.blank = 0;
  cfg.sp_n = 1;
  cfg.sp_win = $urandom_range(0, SP_WIN_MAX);
  base = $urandom_range(0, 1023 - 2 * SPATIAL_SKEW - 31);
  far = NUM_CH >= 3 ? $urandom_range(0, NUM_CH - 1) : -1;
  foreach (cfg.mask[p]) cfg.mask[p] = (1 << SPADS) - 1;
  for (int c = 0; c < NUM_CH; c++)
    cfg.t0[c] = c == far ? base + 2 * SPATIAL_SKEW + 1 + $urandom_range(0, 30) :
        base + $urandom_range(0, SPATIAL_SKEW);
  first = $urandom_range(800, 3000);
  scene_clear();
  for (int c = 0; c < NUM_CH; c++)
    for (int i = 0; i < COUNT_BURST; i++) begin
      int hit;
      hit = ($urandom_range(0, SPADS - 1) << OFFSET_BITS) | (cfg.t0[c] + first + 8 * i);
      spad.scene[c].fixed_coarse.push_back(hit);
      spad.scene[c].fixed_fine.push_back(hit);
    end
  $display("bursts at gate bin %0d, T0 %0d and up, channel %0d far, SP_WIN %0d", first, base, far,
           cfg.sp_win);

  cfg.sp_mode = 0;
  count_delay_line(first, base);
  singles_off = count_singles_delay;
  accepts_off = count_accepts_delay;
  for (int mode = 1; mode <= 2; mode++) begin
    cfg.sp_mode = mode;
    count_delay_line(first, base);
    for (int c = 0; c < NUM_CH; c++) begin
      if (count_singles_delay[c] - singles_off[c] != SPATIAL_DELAY)
        sb.fail($sformatf(
                "channel %0d counts SINGLES %0d cycles after the hit with SP_MODE 0 and %0d with SP_MODE %0d",
                c,
                singles_off[c],
                count_singles_delay[c],
                mode
                ));
      if (count_accepts_delay[c] - accepts_off[c] != SPATIAL_DELAY)
        sb.fail($sformatf(
                "channel %0d counts ACCEPTS %0d cycles after the hit with SP_MODE 0 and %0d with SP_MODE %0d",
                c,
                accepts_off[c],
                count_accepts_delay[c],
                mode
                ));
    end
  end
endtask
