// Spatial coincidence: the neighbour rule, target scenes and tests

// Neighbour n of pixel (row, chan) is usable when it exists, its T0 is
// within SKEW_MAX of the pixel's and its mask keeps SP_N SPADs
function automatic bit spatial_usable(clm_tb_cfg c, int row, int chan, int n);
  int skew;
  if (n < 0 || n >= NUM_CH) return 0;
  skew = c.t0[row*NUM_CH+n] - c.t0[row*NUM_CH+chan];
  if (skew < -int'(SKEW_MAX) || skew > int'(SKEW_MAX)) return 0;
  return $countones(c.mask[row*NUM_CH+n]) >= c.sp_n;
endfunction

// Confirmations the pixel needs, min(SP_MODE, usable neighbours)
function automatic int spatial_needed(clm_tb_cfg c, int row, int chan);
  int usable;
  usable = int'(spatial_usable(c, row, chan, chan - 1)) +
      int'(spatial_usable(c, row, chan, chan + 1));
  return c.sp_mode < usable ? c.sp_mode : usable;
endfunction

// T0 of one row as a walk whose steps stay within SKEW_MAX, with a step of
// exactly SKEW_MAX now and then and, in far_percent of the steps, a jump
// past it
function automatic void spatial_t0_walk(clm_tb_cfg c, int row, int far_percent);
  int t0;
  t0 = $urandom_range(0, 1023);
  for (int chan = 0; chan < NUM_CH; chan++) begin
    if (chan > 0) begin
      int step;
      if ($urandom_range(0, 99) < far_percent) step = $urandom_range(SKEW_MAX + 1, SKEW_MAX + 200);
      else if ($urandom_range(0, 5) == 0) step = SKEW_MAX;
      else step = $urandom_range(0, SKEW_MAX);
      if ($urandom_range(0, 1)) step = -step;
      if (t0 + step < 0 || t0 + step > 1023) step = -step;
      t0 = t0 + step;
    end
    c.t0[row*NUM_CH+chan] = t0;
  end
endfunction

// Targets of the current scene, each over channels first to first + width
// - 1 of one row at one gate bin. Targets of one row stay at least 300 bins
// apart, far beyond any window and reach.
int spatial_row[$];
int spatial_first[$];
int spatial_width[$];
int spatial_gate[$];
real spatial_sigma[$];
real spatial_photons[$];

function automatic void spatial_targets_clear();
  spatial_row.delete();
  spatial_first.delete();
  spatial_width.delete();
  spatial_gate.delete();
  spatial_sigma.delete();
  spatial_photons.delete();
endfunction

function automatic void spatial_target(clm_tb_cfg c, int row, int first, int width, int gate,
                                       real sigma, real photons);
  spatial_row.push_back(row);
  spatial_first.push_back(first);
  spatial_width.push_back(width);
  spatial_gate.push_back(gate);
  spatial_sigma.push_back(sigma);
  spatial_photons.push_back(photons);
  spad.add_target(c, row, first, width, real'(gate), sigma, photons);
endfunction

// Index of the target that lights pixel (row, chan), or -1
function automatic int spatial_target_of(int row, int chan);
  foreach (spatial_row[i])
  if (spatial_row[i] == row && chan >= spatial_first[i] && chan < spatial_first[i] + spatial_width[i])
    return i;
  return -1;
endfunction

// One row tiled with targets of one channel and of two to five channels in
// turn, each at its own range
function automatic void spatial_tile(clm_tb_cfg c, int row, real sigma, real photons);
  int chan;
  int count;
  int widths [$];
  bit single;
  // A narrow array starts with a single so that it has one
  single = NUM_CH < 8 ? 1 : $urandom_range(0, 1);
  chan   = 0;
  while (chan < NUM_CH) begin
    int width;
    width = single ? 1 : $urandom_range(2, 5);
    if (chan + width > NUM_CH) width = NUM_CH - chan;
    widths.push_back(width);
    chan += width;
    single = !single;
  end
  count = widths.size();
  chan  = 0;
  foreach (widths[i]) begin
    int gate;
    gate = 300 + i * ((5600 - 300) / count) + $urandom_range(0, 40);
    spatial_target(c, row, chan, widths[i], gate, sigma, photons);
    chan += widths[i];
  end
endfunction

// Lit usable neighbours of the pixel whose masks hold at least half the
// SPADs and SP_N, so that the target sets their flag in most shots
function automatic int spatial_lit_neighbours(clm_tb_cfg c, int row, int chan);
  int target;
  target = spatial_target_of(row, chan);
  spatial_lit_neighbours = 0;
  if (target < 0) return 0;
  for (int n = chan - 1; n <= chan + 1; n += 2)
  if (spatial_usable(
          c, row, chan, n
      ) && spatial_target_of(
          row, n
      ) == target && $countones(
          c.mask[row*NUM_CH+n]
      ) >= SPADS / 2)
    spatial_lit_neighbours++;
endfunction

// A lit pixel that its lit neighbours can confirm: its own mask holds N and
// half the SPADs, and enough lit neighbours hold half the SPADs
function automatic bit spatial_expect_lit(clm_tb_cfg c, int row, int chan);
  int p;
  p = row * NUM_CH + chan;
  if (spatial_target_of(row, chan) < 0) return 0;
  if ($countones(c.mask[p]) < c.coinc_n || $countones(c.mask[p]) < SPADS / 2) return 0;
  return spatial_lit_neighbours(c, row, chan) >= spatial_needed(c, row, chan);
endfunction

// A pixel that can have no accept in a row without ambient: every usable
// neighbour that could confirm it is lit by another target or not at all,
// and at least one confirmation is needed
function automatic bit spatial_expect_none(clm_tb_cfg c, int row, int chan);
  int target;
  int lit;
  target = spatial_target_of(row, chan);
  lit = 0;
  for (int n = chan - 1; n <= chan + 1; n += 2)
  if (spatial_usable(c, row, chan, n) && target >= 0 && spatial_target_of(row, n) == target) lit++;
  return spatial_needed(c, row, chan) > lit;
endfunction

// ACCEPTS of each channel over the last line, read from the block
longint spatial_accepts_before[NUM_CH];
longint spatial_accepts[NUM_CH];

task automatic spatial_accepts_mark();
  for (int chan = 0; chan < NUM_CH; chan++) begin
    logic [31:0] data;
    apb.read(clm_tb_reg("CH_ACCEPTS", chan), data);
    spatial_accepts_before[chan] = data;
  end
endtask

task automatic spatial_accepts_line();
  for (int chan = 0; chan < NUM_CH; chan++) begin
    logic [31:0] data;
    apb.read(clm_tb_reg("CH_ACCEPTS", chan), data);
    spatial_accepts[chan] = longint'(data) - spatial_accepts_before[chan];
    spatial_accepts_before[chan] = data;
  end
endtask

// One line on cfg and the current scene, against the model. The line is
// kept in spatial_line and its ACCEPTS in spatial_accepts.
clm_tb_line spatial_line;

task automatic spatial_run(string title);
  $display("%s: %s mode, SP_MODE %0d SP_N %0d SP_WIN %0d, N %0d WINDOW %0d HOLDOFF %0d", title,
           cfg.flash ? "flash" : "line", cfg.sp_mode, cfg.sp_n, cfg.sp_win, cfg.coinc_n,
           cfg.window, cfg.holdoff);
  run_lines(1, 0);
  spatial_line = sb.drive_q[sb.drive_q.size()-1];
  wait_idle();
  if (cfg.flash) flash_wait_row_zero();
  spatial_accepts_line();
endtask

// The settings of the line and its neighbours, one pixel a line
function automatic void spatial_print(clm_tb_cfg c);
  for (int row = 0; row < c.rows(); row++)
  for (int chan = 0; chan < NUM_CH; chan++) begin
    int p;
    int target;
    p = row * NUM_CH + chan;
    target = spatial_target_of(row, chan);
    $display("  row %0d ch %0d: MASK %0h T0 %0d, needs %0d, %s", row, chan, c.mask[p], c.t0[p],
             spatial_needed(c, row, chan), target < 0 ? "no target" : $sformatf
             ("target %0d (channels %0d to %0d) at gate %0d", target, spatial_first[target],
              spatial_first[target] + spatial_width[target] - 1, spatial_gate[target]));
  end
endfunction

// Witness of an accept. When the passed hits of a pixel in one shot give a
// gate bin g with a hit of the pixel's own, N SPADs with a hit from
// g - W + 1 to g and the confirmations the pixel needs, the detector
// accepts in that shot at a bin from g - W - holdoff + 2 to g: at g itself,
// or earlier, where an accept blocks g or has spent the hits that g lacks.
// Other hits of the shot cannot change this, so the check is exact.

// SPADs of a hit list with a hit from lo to hi
function automatic int spatial_spads(int hit_bins[$], int hit_spads[$], int lo, int hi);
  int seen;
  seen = 0;
  foreach (hit_bins[i]) if (hit_bins[i] >= lo && hit_bins[i] <= hi) seen |= 1 << hit_spads[i];
  return $countones(seen);
endfunction

// First witness from lo to hi in shot k of pixel (row, chan), or -1
function automatic int spatial_witness(clm_tb_line line, int k, int row, int chan, int lo, int hi);
  clm_tb_cfg c;
  int reach;
  int need;
  int hit_bins[3][$];
  int hit_spads[3][$];
  c = line.cfg;
  reach = c.window + c.sp_win;
  need = spatial_needed(c, row, chan);
  spatial_witness = -1;

  // Passed hits near the range, of the pixel and of each neighbour
  foreach (line.shots[k].hits[i]) begin
    int hit;
    int n;
    int side;
    int p;
    int bin;
    hit  = line.shots[k].hits[i];
    n    = hit_chan(hit);
    side = n == chan ? 0 : n == chan - 1 ? 1 : n == chan + 1 ? 2 : -1;
    if (side < 0) continue;
    p   = row * NUM_CH + n;
    bin = hit_offset(hit) - c.t0[p];
    if (bin < lo - reach || bin > hi + reach || bin < 0 || bin >= GATE_BINS || bin < c.blank)
      continue;
    if (((c.mask[p] >> hit_spad(hit)) & 1) == 0) continue;
    hit_bins[side].push_back(bin);
    hit_spads[side].push_back(hit_spad(hit));
  end

  for (int i = 0; i < hit_bins[0].size(); i++) begin
    int g;
    int confirmed;
    g = hit_bins[0][i];
    if (g < lo || g > hi || (spatial_witness >= 0 && g >= spatial_witness)) continue;
    if (spatial_spads(hit_bins[0], hit_spads[0], g - c.window + 1, g) < c.coinc_n) continue;
    confirmed = 0;
    for (int side = 1; side <= 2; side++) begin
      if (!spatial_usable(c, row, chan, side == 1 ? chan - 1 : chan + 1)) continue;
      for (int q = g - c.sp_win; q <= g + c.sp_win; q++)
      if (q >= 0 && q < GATE_BINS && spatial_spads(
              hit_bins[side], hit_spads[side], q - c.window + 1, q
          ) >= c.sp_n) begin
        confirmed++;
        break;
      end
    end
    if (confirmed >= need) spatial_witness = g;
  end
endfunction

// Standard normal distribution, to within 2e-7
function automatic real spatial_normal(real x);
  real t;
  real tail;
  t = 1.0 / (1.0 + 0.3275911 * (x < 0 ? -x : x) / $sqrt(2.0));
  tail = 0.5 * t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (-1.453152027 +
      t * 1.061405429)))) * $exp(-x * x / 2.0);
  return x < 0 ? tail : 1.0 - tail;
endfunction

// Chance that fewer than least of the pixel's enabled SPADs see a photon of
// target t from first to last bins after the target's gate bin. A photon
// lands on a SPAD drawn at random, so each SPAD is hit independently.
function automatic real spatial_short(clm_tb_cfg c, int p, int t, int first, int last, int least);
  real sigma;
  real hit;
  int  enabled;
  sigma = spatial_sigma[t];
  hit = spatial_photons[t] *
      (spatial_normal((last + 0.5) / sigma) - spatial_normal((first - 0.5) / sigma));
  hit = 1.0 - $exp(-hit / SPADS);
  enabled = $countones(c.mask[p]);
  spatial_short = 0.0;
  for (int j = 0; j < least && j <= enabled; j++) begin
    real term;
    term = 1.0;
    for (int i = 0; i < j; i++) term = term * (enabled - i) / (i + 1) * hit;
    spatial_short += term * $pow(1.0 - hit, enabled - j);
  end
endfunction

// Bound on the chance that a shot of a lit pixel has no witness. With G
// the target's gate bin and a window of 8 bins or more, there is one at
// the pixel's last hit from G - 4 to G + 3 if the pixel has N SPADs hit
// there, one of them from G - 1 on, and every lit usable neighbour has
// SP_N SPADs hit from G - 4 to G - 1. A dead time of d bins can drop a
// photon only after a kept count less than d bins earlier, so each span
// starts d - 1 bins later.
function automatic real spatial_miss_bound(clm_tb_cfg c, int row, int chan);
  int t;
  int late;
  int p;
  t = spatial_target_of(row, chan);
  p = row * NUM_CH + chan;
  late = (spad.scene[p].dead_bins > 1 ? spad.scene[p].dead_bins : 1) - 1;
  for (int n = chan - 1; n <= chan + 1; n += 2)
  if (n >= 0 && n < NUM_CH && spad.scene[row*NUM_CH+n].dead_bins - 1 > late)
    late = spad.scene[row*NUM_CH+n].dead_bins - 1;
  if (t < 0 || c.window < 8 || late > 3) return 1.0;
  spatial_miss_bound = spatial_short(c, p, t, late - 4, 3, c.coinc_n) +
      spatial_short(c, p, t, late - 1, 3, 1);
  for (int n = chan - 1; n <= chan + 1; n += 2)
  if (spatial_usable(
          c, row, chan, n
      ) && spatial_target_of(
          row, n
      ) == t && $countones(
          c.mask[row*NUM_CH+n]
      ) >= SPADS / 2)
    spatial_miss_bound += spatial_short(c, row * NUM_CH + n, t, late - 4, -1, c.sp_n);
  if (spatial_miss_bound > 1.0) spatial_miss_bound = 1.0;
endfunction

// Exact check of one pixel: each of its shots with a witness near its
// target has an accept of its own near the witness, in the model's coarse
// histogram and accept count and, where given, in the block's ACCEPTS.
// Returns the shots with a witness.
function automatic int spatial_check_pixel(string title, clm_tb_line line, int row, int chan,
                                           longint accepts);
  clm_tb_cfg c;
  int p;
  int gate;
  int coarse;
  int coarse_sum;
  bit [GATE_CYCLES-1:0] near;
  c = line.cfg;
  p = row * NUM_CH + chan;
  gate = spatial_gate[spatial_target_of(row, chan)];
  spatial_check_pixel = 0;
  coarse = 0;
  near = '0;
  for (int k = 0; k < c.shots(); k++) begin
    int g;
    if (c.shot_row(k) != row) continue;
    g = spatial_witness(line, k, row, chan, gate - 32, gate + 32);
    if (g < 0) continue;
    spatial_check_pixel++;
    if (k < c.coarse_shots()) begin
      coarse++;
      for (int bin = g - c.window - c.holdoff + 2; bin <= g; bin++)
      if (bin >= 0) near[bin>>3] = 1'b1;
    end
  end
  coarse_sum = 0;
  for (int bin = 0; bin < GATE_CYCLES; bin++)
  if (near[bin]) coarse_sum += int'(line.chist[p][bin/WORD_BINS][BIN_W*(bin%WORD_BINS)+:BIN_W]);
  if (coarse_sum < coarse || line.pixel_accepts[p] < spatial_check_pixel ||
      (accepts >= 0 && accepts < spatial_check_pixel))
    sb.fail($sformatf(
            "%s: row %0d channel %0d has a witness in %0d shots (%0d coarse) but %0d accepts near them in the coarse histogram, %0d in the model and %0d in ACCEPTS",
            title,
            row,
            chan,
            spatial_check_pixel,
            coarse,
            coarse_sum,
            line.pixel_accepts[p],
            accepts
            ));
endfunction

// Every lit pixel with enough lit neighbours passes the exact check. The
// scene must also give one of them a witness in some shot, which fails by
// chance at most with the smallest of their bounds. That check is made
// only where the bound is below 1e-6, and the bound is printed.
function automatic int spatial_check_lit(string title, clm_tb_cfg c, clm_tb_line line);
  int  witnessed;
  int  echoes;
  real bound;
  spatial_check_lit = 0;
  witnessed = 0;
  echoes = 0;
  bound = 1.0;
  for (int row = 0; row < c.rows(); row++)
  for (int chan = 0; chan < NUM_CH; chan++) begin
    real miss;
    if (!spatial_expect_lit(c, row, chan)) continue;
    spatial_check_lit++;
    if (spatial_check_pixel(title, line, row, chan, c.flash ? -1 : spatial_accepts[chan]) > 0)
      witnessed++;
    if (line.valid_echoes(row * NUM_CH + chan) > 0) echoes++;
    miss = $pow(spatial_miss_bound(c, row, chan), c.kc + c.kf);
    if (miss < bound) bound = miss;
  end
  $display(
      "%s: %0d lit pixels with enough lit neighbours, %0d with a witness, %0d with a valid echo, none witnessed by chance below %.1e",
      title, spatial_check_lit, witnessed, echoes, bound);
  if (spatial_check_lit > 0 && bound < 1.0e-6 && witnessed == 0)
    sb.fail($sformatf("%s: no lit pixel has a witness in any shot", title));
endfunction

// Line-mode settings with every neighbour usable
function automatic void spatial_line_channels();
  cfg_random_channels();
  cfg.flash = 0;
  cfg.kc = 2;
  cfg.kf = 3;
  cfg.coinc_n = 2;
  cfg.window = 8;
  cfg.holdoff = 8;
  cfg.blank = 0;
  foreach (cfg.mask[p]) cfg.mask[p] = (1 << SPADS) - 1;
  spatial_t0_walk(cfg, 0, 0);
endfunction

// The same hits with spatial coincidence off, then on: fewer accepts on
// single-channel targets whose neighbours are usable, and exactly the same
// accepts and records on pixels that have no usable neighbour
task automatic spatial_compare(string title, clm_tb_line off_line, longint off_accepts[NUM_CH],
                               clm_tb_line on_line, ref int compared);
  longint off_sum;
  longint on_sum;
  int singles;
  off_sum = 0;
  on_sum  = 0;
  singles = 0;
  for (int chan = 0; chan < NUM_CH; chan++) begin
    int target;
    target = spatial_target_of(0, chan);
    if (spatial_needed(cfg, 0, chan) == 0) begin
      compared++;
      if (spatial_accepts[chan] != off_accepts[chan])
        sb.fail($sformatf(
                "%s: channel %0d has no usable neighbour, ACCEPTS %0d with SP_MODE %0d, %0d with it off",
                title,
                chan,
                spatial_accepts[chan],
                cfg.sp_mode,
                off_accepts[chan]
                ));
      for (int z = 0; z < ZONES; z++)
      if (on_line.beats[chan*ZONES+z] !== off_line.beats[chan*ZONES+z])
        sb.fail($sformatf(
                "%s: channel %0d has no usable neighbour, echo %0d differs with SP_MODE %0d",
                title,
                chan,
                z,
                cfg.sp_mode
                ));
    end else if (target >= 0 && spatial_width[target] == 1) begin
      singles++;
      off_sum += off_accepts[chan];
      on_sum += spatial_accepts[chan];
    end
  end
  $display("%s: single-channel targets on %0d channels, ACCEPTS %0d with SP_MODE %0d, %0d off",
           title, singles, on_sum, cfg.sp_mode, off_sum);
  if (singles > 0) begin
    compared++;
    if (on_sum >= off_sum)
      sb.fail($sformatf(
              "%s: spatial coincidence removed no accept of single-channel targets (%0d on, %0d off)",
              title,
              on_sum,
              off_sum
              ));
  end
endtask

// Single- and multi-channel targets under ambient from dark to strong,
// SP_MODE 1 and 2 with SP_WIN from 0 to 8 and several SP_N, and the same
// hits run with spatial coincidence off and on
task automatic test_spatial_line();
  longint off_accepts[NUM_CH];
  clm_tb_line off_line;
  int echoes;
  int nones;
  int compared;
  real ambient[2];
  echoes = 0;
  nones = 0;
  compared = 0;
  spatial_accepts_mark();

  // Dark, both neighbours needed at the exact bin: a pixel without enough
  // lit neighbours has no accept at all
  spatial_line_channels();
  scene_clear();
  spatial_targets_clear();
  spatial_tile(cfg, 0, 2.0, 15.0);
  cfg.sp_mode = 2;
  cfg.sp_n = 2;
  cfg.sp_win = 0;
  cfg.clamp_all();
  spatial_print(cfg);
  spatial_run("dark");
  echoes += spatial_check_lit("dark", cfg, spatial_line);
  for (int chan = 0; chan < NUM_CH; chan++)
    if (spatial_expect_none(cfg, 0, chan)) begin
      nones++;
      if (spatial_accepts[chan] != 0)
        sb.fail($sformatf(
                "dark: channel %0d has %0d accepts without the confirmations it needs",
                chan,
                spatial_accepts[chan]
                ));
    end

  // Faint ambient, one neighbour within 8 bins, random N and SP_N
  spatial_line_channels();
  cfg.coinc_n = $urandom_range(1, 3);
  scene_clear();
  spatial_targets_clear();
  spad.set_ambient(1.0e-4, 4);
  spatial_tile(cfg, 0, 2.0, 15.0);
  cfg.sp_mode = 1;
  cfg.sp_n = $urandom_range(1, 3);
  cfg.sp_win = SP_WIN_MAX;
  cfg.clamp_all();
  spatial_print(cfg);
  spatial_run("faint");
  echoes += spatial_check_lit("faint", cfg, spatial_line);

  // Moderate and strong ambient, each scene's hits driven with SP_MODE 0
  // and again with spatial coincidence on. The strong scene needs a higher
  // SP_N, or every neighbour flag would be set by ambient alone.
  ambient = '{2.0e-3, 2.0e-2};
  for (int level = 0; level < 2; level++) begin
    string title;
    title = level == 0 ? "moderate" : "strong";
    spatial_line_channels();
    scene_clear();
    spatial_targets_clear();
    spad.set_ambient(ambient[level], 4);
    spatial_tile(cfg, 0, 2.0, level == 0 ? 15.0 : 20.0);
    cfg.sp_mode = 0;
    cfg.sp_n = level == 0 ? 2 : 6;
    cfg.sp_win = $urandom_range(0, SP_WIN_MAX);
    cfg.clamp_all();
    spatial_print(cfg);
    spad.tape_start();
    spatial_run({title, ", off"});
    off_line = spatial_line;
    off_accepts = spatial_accepts;
    for (int mode = 1; mode <= 2; mode++) begin
      string pass;
      if (level == 1 && mode == 1) continue;
      spad.tape_rewind();
      cfg.sp_mode = mode;
      cfg.sp_win  = mode == 1 ? $urandom_range(1, SP_WIN_MAX - 1) : 4;
      if (level == 1) cfg.sp_win = $urandom_range(0, SP_WIN_MAX);
      pass = $sformatf("%s, SP_MODE %0d", title, mode);
      spatial_run(pass);
      if (!spad.tape_done()) sb.fail({pass, ": testbench: the hits were not replayed whole"});
      spatial_compare(pass, off_line, off_accepts, spatial_line, compared);
      if (level == 0) echoes += spatial_check_lit(pass, cfg, spatial_line);
    end
    spad.tape_stop();
  end

  check_counters("after the spatial lines");
  $display("lit pixels checked %0d, pixels checked for no accept %0d, on and off compared %0d",
           echoes, nones, compared);
  if (NUM_CH > 1 && (echoes == 0 || nones == 0))
    sb.fail("no lit pixel or no unconfirmed pixel was checked");
  if (compared == 0) sb.fail("no comparison of spatial coincidence on and off");
endtask

// A channel masked to one SPAD, and channels with SP_N - 1 and SP_N SPADs,
// under a target across the whole row. Neither of the first two is usable,
// so its neighbours fall back to their other neighbour and keep their accepts.
int spatial_masked[3];

function automatic void spatial_mask_place(clm_tb_cfg c, int row);
  int chan;
  int counts[3];
  counts = '{1, c.sp_n - 1, c.sp_n};
  chan   = 2 + $urandom_range(0, 1);
  foreach (spatial_masked[i]) begin
    int p;
    int mask;
    spatial_masked[i] = chan;
    p = row * NUM_CH + chan;
    mask = 0;
    while ($countones(mask) < counts[i]) mask |= 1 << $urandom_range(0, SPADS - 1);
    c.mask[p] = mask;
    chan += 3 + $urandom_range(0, 1);
  end
endfunction

task automatic test_spatial_mask();
  int checked;
  checked = 0;
  if (NUM_CH < 14) begin
    sb.fail($sformatf("top_spatial_mask needs 14 channels or more, the build has %0d", NUM_CH));
    return;
  end
  spatial_accepts_mark();
  for (int pass = 0; pass < 5; pass++) begin
    int row;
    string title;
    cfg_random_channels();
    cfg.flash = pass >= 2 && pass < 4;
    cfg.kc = 2;
    cfg.kf = 2;
    cfg.coinc_n = 2;
    cfg.window = 8;
    cfg.holdoff = 8;
    cfg.blank = 0;
    cfg.sp_mode = pass % 2 + 1;
    cfg.sp_n = pass == 4 ? 3 : 2;
    cfg.sp_win = $urandom_range(2, SP_WIN_MAX);
    foreach (cfg.t0[p]) cfg.t0[p] = 0;
    foreach (cfg.mask[p]) cfg.mask[p] = (1 << SPADS) - 1;
    cfg.clamp_all();

    // In flash mode the masks sit on the last row, so they differ by row
    row = cfg.flash ? cfg.rows() - 1 : 0;
    spatial_mask_place(cfg, row);
    scene_clear();
    spatial_targets_clear();
    spad.set_ambient(1.0e-4, 4);
    for (int r = 0; r < cfg.rows(); r++)
    spatial_target(cfg, r, 0, NUM_CH, $urandom_range(500, 5000), 2.0, 40.0);
    title = $sformatf("pass %0d, masked row %0d", pass, row);
    spatial_print(cfg);
    spatial_run(title);

    // The neighbours of the unusable channels keep their accepts
    for (int i = 0; i < 2; i++)
    for (int n = spatial_masked[i] - 1; n <= spatial_masked[i] + 1; n += 2) begin
      int  p;
      int  shots;
      real miss;
      p = row * NUM_CH + n;
      checked++;
      if (spatial_usable(cfg, row, n, spatial_masked[i]))
        sb.fail($sformatf(
                "%s: testbench: channel %0d is usable with mask %0h",
                title,
                spatial_masked[i],
                cfg.mask[row*NUM_CH+spatial_masked[i]]
                ));
      shots = spatial_check_pixel(title, spatial_line, row, n, cfg.flash ? -1 : spatial_accepts[n]);
      miss = $pow(spatial_miss_bound(cfg, row, n), cfg.kc + cfg.kf);
      $display(
          "%s: row %0d channel %0d, next to channel %0d, witness in %0d shots, %0d valid echoes, no witness by chance below %.1e",
          title, row, n, spatial_masked[i], shots, spatial_line.valid_echoes(p), miss);
      if (shots == 0 && miss < 1.0e-6)
        sb.fail($sformatf(
                "%s: row %0d channel %0d, next to channel %0d with %0d SPADs, has no witness",
                title,
                row,
                n,
                spatial_masked[i],
                $countones(
                    cfg.mask[row*NUM_CH+spatial_masked[i]]
                )
                ));
    end
    void'(spatial_check_lit(title, cfg, spatial_line));
  end
  check_counters("after the masked lines");
  $display("neighbours of unusable channels checked: %0d", checked);
endtask

// The specification's example of a confirmed bin without a hit of the
// channel's own, and the edges of the reach: channel c fires two SPADs at
// gate bins 1000 and 1002, and its neighbour c + 1 fires SP_N SPADs at one
// bin. Each pass gives the neighbour bin and the accepts expected on c in
// every shot.
task automatic test_spatial_own_hit();
  int chan;
  int t0;
  int neighbour_bin[6];
  int sp_mode[6];
  int sp_win[6];
  bit accepted[6];
  if (NUM_CH < 2) begin
    sb.fail("top_spatial_own_hit needs a neighbour, the build has one channel");
    return;
  end
  chan = NUM_CH > 2 ? $urandom_range(1, NUM_CH - 2) : 0;
  t0 = $urandom_range(0, 1023);
  cfg.window = 32;
  cfg.clamp_all();
  // Bin 1002 confirmed by a flag from 1010 (its reach, +8) or a flag that
  // ends at 994 (-8), not from 1011 or ending at 993
  neighbour_bin = '{1020, 1020, 1010, 1011, 995 - cfg.window, 994 - cfg.window};
  sp_mode = '{0, 1, 1, 1, 1, 1};
  sp_win = '{0, 0, 8, 8, 8, 8};
  accepted = '{1, 0, 1, 0, 1, 0};
  $display("channel %0d, neighbour %0d, T0 %0d, WINDOW %0d", chan, chan + 1, t0, cfg.window);
  spatial_accepts_mark();
  for (int pass = 0; pass < 6; pass++) begin
    string title;
    int expected;
    cfg.dither_en = $urandom_range(0, 1);
    cfg.seed = $urandom_range(1, 65535);
    cfg.kc = 1;
    cfg.kf = 1;
    cfg.coinc_n = 2;
    cfg.window = 32;
    cfg.holdoff = 8;
    cfg.blank = 0;
    cfg.sp_mode = sp_mode[pass];
    cfg.sp_n = 2;
    cfg.sp_win = sp_win[pass];
    foreach (cfg.t0[p]) cfg.t0[p] = t0;
    foreach (cfg.mask[p]) cfg.mask[p] = (1 << SPADS) - 1;
    cfg.clamp_all();
    scene_clear();
    for (int s = 0; s < 2; s++) begin
      int own;
      int other;
      own   = (s << OFFSET_BITS) | (t0 + 1000 + 2 * s);
      other = (s << OFFSET_BITS) | (t0 + neighbour_bin[pass]);
      spad.scene[chan].fixed_coarse.push_back(own);
      spad.scene[chan].fixed_fine.push_back(own);
      spad.scene[chan+1].fixed_coarse.push_back(other);
      spad.scene[chan+1].fixed_fine.push_back(other);
    end
    title = $sformatf(
        "pass %0d: SP_MODE %0d SP_WIN %0d, neighbour at %0d",
        pass,
        cfg.sp_mode,
        cfg.sp_win,
        neighbour_bin[pass]
    );
    spatial_run(title);

    // An accept at 1002 in every shot, or none at all
    expected = accepted[pass] ? cfg.kc + cfg.kf : 0;
    if (spatial_accepts[chan] != expected)
      sb.fail(
          $sformatf(
          "%s: channel %0d ACCEPTS %0d, expected %0d", title, chan, spatial_accepts[chan], expected
          ));
    for (int bin = 1000 >> 3; bin <= (1020 + 31) >> 3; bin++) begin
      int count;
      count = int'(spatial_line.chist[chan][bin/WORD_BINS][BIN_W*(bin%WORD_BINS)+:BIN_W]);
      if (count != (accepted[pass] && bin == 1002 >> 3 ? cfg.kc : 0))
        sb.fail($sformatf(
                "%s: model's coarse bin %0d of channel %0d holds %0d", title, bin, chan, count));
    end
  end
  check_counters("after the own-hit lines");
endtask

// Returns on the edge channels only, then on the edge channels and their
// one neighbour, in both modes, without ambient. An edge channel needs its
// one neighbour when it is usable, and none once that neighbour's T0 is
// past SKEW_MAX.
task automatic test_spatial_edge();
  int edges[2];
  int checked;
  checked = 0;
  edges   = '{0, NUM_CH - 1};
  spatial_accepts_mark();
  for (int pass = 0; pass < 5; pass++) begin
    bit with_neighbour;
    bit far;
    string title;
    with_neighbour = pass < 4 && pass % 2 == 1;
    far = pass == 4;
    spatial_line_channels();
    cfg.sp_mode = pass < 4 ? pass / 2 + 1 : 2;
    cfg.sp_n = $urandom_range(1, 3);
    cfg.sp_win = $urandom_range(0, SP_WIN_MAX);
    // Channel 1 just past the skew, channel NUM_CH - 2 just within it
    if (far && NUM_CH >= 4) begin
      cfg.t0[0] = $urandom_range(0, 1023 - SKEW_MAX - 1);
      cfg.t0[1] = cfg.t0[0] + SKEW_MAX + 1;
      cfg.t0[NUM_CH-1] = $urandom_range(SKEW_MAX, 1023);
      cfg.t0[NUM_CH-2] = cfg.t0[NUM_CH-1] - SKEW_MAX;
    end
    cfg.clamp_all();
    scene_clear();
    spatial_targets_clear();
    if (with_neighbour && NUM_CH >= 4) begin
      spatial_target(cfg, 0, 0, 2, $urandom_range(300, 2500), 2.0, 15.0);
      spatial_target(cfg, 0, NUM_CH - 2, 2, $urandom_range(3000, 5500), 2.0, 15.0);
    end else begin
      spatial_target(cfg, 0, 0, 1, $urandom_range(300, 2500), 2.0, 15.0);
      if (NUM_CH > 1) spatial_target(cfg, 0, NUM_CH - 1, 1, $urandom_range(3000, 5500), 2.0, 15.0);
    end
    title = $sformatf(
        "pass %0d: SP_MODE %0d, %s",
        pass,
        cfg.sp_mode,
        with_neighbour ?
                      "edges and neighbours" : far ? "edges, channel 1 past the skew" :
                      "edges alone"
    );
    spatial_print(cfg);
    spatial_run(title);
    foreach (edges[i]) begin
      int chan;
      chan = edges[i];
      checked++;
      if (spatial_needed(cfg, 0, chan) > 0 && !with_neighbour) begin
        if (spatial_accepts[chan] != 0)
          sb.fail($sformatf(
                  "%s: edge channel %0d has %0d accepts with no lit neighbour",
                  title,
                  chan,
                  spatial_accepts[chan]
                  ));
      end else begin
        int  shots;
        real miss;
        shots = spatial_check_pixel(title, spatial_line, 0, chan, spatial_accepts[chan]);
        miss  = $pow(spatial_miss_bound(cfg, 0, chan), cfg.kc + cfg.kf);
        $display(
            "%s: edge channel %0d needs %0d confirmations, witness in %0d shots, %0d accepts, %0d valid echoes, no witness by chance below %.1e",
            title, chan, spatial_needed(cfg, 0, chan), shots, spatial_accepts[chan],
            spatial_line.valid_echoes(chan), miss);
        if (shots == 0 && miss < 1.0e-6)
          sb.fail($sformatf("%s: edge channel %0d has no witness in any shot", title, chan));
      end
    end
    // With both modes a lit pair's inner channel needs its other neighbour in mode 2
    for (int chan = 1; chan < NUM_CH - 1; chan++)
    if (spatial_expect_none(cfg, 0, chan) && spatial_accepts[chan] != 0)
      sb.fail($sformatf(
              "%s: channel %0d has %0d accepts without the confirmations it needs",
              title,
              chan,
              spatial_accepts[chan]
              ));
  end
  check_counters("after the edge lines");
  $display("edge channels checked: %0d", checked);
endtask

// Flash mode: every row with its own T0 walk and masks, and a target over
// neighbouring pixels of each row. On the last row, which has no ambient,
// one pixel inside the first row's target is lit alone at that target's
// range, with usable neighbours. Rows never confirm each other, so that
// pixel has no accept near the range.
task automatic test_spatial_flash();
  int checked;
  int alone_checked;
  checked = 0;
  alone_checked = 0;
  spatial_accepts_mark();
  for (int pass = 0; pass < 2; pass++) begin
    int alone;
    int last;
    int gate;
    int width;
    int first;
    flash_channels();
    cfg.kc = 2;
    cfg.kf = 2;
    cfg.coinc_n = $urandom_range(1, 2);
    cfg.window = 8;
    cfg.holdoff = 8;
    cfg.blank = 0;
    cfg.sp_mode = pass + 1;
    cfg.sp_n = $urandom_range(1, 3);
    cfg.sp_win = $urandom_range(0, SP_WIN_MAX);
    for (int row = 0; row < ROWS; row++) begin
      spatial_t0_walk(cfg, row, 10);
      for (int chan = 0; chan < NUM_CH; chan++) begin
        int p;
        p = row * NUM_CH + chan;
        // Mostly every SPAD or about half, sometimes fewer than SP_N
        cfg.mask[p] = (1 << SPADS) - 1;
        if ($urandom_range(0, 5) == 0) cfg.mask[p] = 1 << $urandom_range(0, SPADS - 1);
        else if ($urandom_range(0, 2) == 0)
          while ($countones(
              cfg.mask[p]
          ) > (SPADS + 1) / 2)
          cfg.mask[p] &= ~(1 << $urandom_range(0, SPADS - 1));
      end
    end
    cfg.clamp_all();
    last  = cfg.rows() - 1;
    width = NUM_CH < 5 ? NUM_CH : $urandom_range(3, 5);
    first = $urandom_range(0, NUM_CH - width);
    gate  = $urandom_range(500, 2500);
    alone = last > 0 && NUM_CH >= 3 ? first + 1 : -1;
    if (alone >= 0)
      for (int chan = alone - 1; chan <= alone + 1; chan++) begin
        cfg.mask[last*NUM_CH+chan] = (1 << SPADS) - 1;
        cfg.t0[last*NUM_CH+chan]   = cfg.t0[last*NUM_CH+alone];
      end
    scene_clear();
    spatial_targets_clear();
    for (int row = 0; row < cfg.rows(); row++) begin
      for (int chan = 0; chan < NUM_CH; chan++)
      spad.scene[row*NUM_CH+chan].ambient = row == last && last > 0 ? 0.0 : 2.0e-4;
      if (row > 0) begin
        width = NUM_CH < 5 ? NUM_CH : $urandom_range(3, 5);
        first = $urandom_range(0, NUM_CH - width);
      end
      spatial_target(cfg, row, first, width, row == 0 ? gate : $urandom_range(3000, 5500), 2.0,
                     20.0);
    end
    if (alone >= 0)
      spad.scene[last*NUM_CH+alone].add_return(real'(cfg.t0[last*NUM_CH+alone] + gate), 2.0, 20.0);
    spatial_print(cfg);
    spatial_run($sformatf("flash pass %0d", pass));
    checked += spatial_check_lit("flash", cfg, spatial_line);

    // No accept near the first row's range on the pixel lit alone
    if (alone >= 0) begin
      int p;
      p = last * NUM_CH + alone;
      alone_checked++;
      for (int bin = (gate - 40) >> 3; bin <= (gate + 40) >> 3; bin++) begin
        int count;
        count = int'(spatial_line.chist[p][bin/WORD_BINS][BIN_W*(bin%WORD_BINS)+:BIN_W]);
        if (count != 0)
          sb.fail($sformatf(
                  "flash pass %0d: row %0d channel %0d, lit alone, has %0d accepts in coarse bin %0d in the model",
                  pass,
                  last,
                  alone,
                  count,
                  bin
                  ));
      end
    end
  end
  check_counters("after the flash lines");
  $display("lit pixels checked %0d, pixels lit alone checked %0d", checked, alone_checked);
  if (checked == 0) sb.fail("no lit pixel was checked");
  if (ROWS > 1 && NUM_CH >= 3 && alone_checked == 0) sb.fail("no pixel lit alone was checked");
endtask

// Random runs with single- and multi-channel targets on top of the random
// scenes of the flash tests, each run changing SP_MODE at an apply in
// mid-run. The first run goes from SP_MODE 0 to spatial coincidence on,
// the second back to 0, and a third, if drawn, changes at random.
function automatic void spatial_draw(clm_tb_cfg c, int period, int mode);
  flash_draw(c, period);
  c.sp_mode = mode;
  c.sp_n = $urandom_range(0, 1) ? $urandom_range(1, 3) : $urandom_range(1, SPADS);
  c.sp_win = $urandom_range(0, SP_WIN_MAX);
  for (int row = 0; row < ROWS; row++) spatial_t0_walk(c, row, $urandom_range(0, 30));
  c.clamp_all();
endfunction

task automatic spatial_random_make(clm_tb_cfg c, int count, ref clm_tb_line made[$]);
  clm_tb_cfg keep;
  keep = cfg;
  cfg  = c;
  for (int i = 0; i < count; i++) begin
    flash_random_scene(c, i == 0, 0);
    spatial_targets_clear();
    for (int row = 0; row < c.rows(); row++)
    if ($urandom_range(0, 3) != 0)
      spatial_tile(c, row, log_uniform(0.5, 4.0), log_uniform(3.0, 40.0));
    sb.make_line(c, spad);
    made.push_back(sb.drive_q[$]);
  end
  cfg = keep;
endtask

task automatic test_spatial_random();
  int runs;
  int period;
  int lines[3];
  int flash_lines;
  int changes;
  clm_tb_line made[$];
  runs = $urandom_range(2, 3);
  if (ci_form) runs = 2;
  period = $urandom_range(PERIOD_MIN, 1100);
  lines = '{0, 0, 0};
  flash_lines = 0;
  changes = 0;
  for (int run = 0; run < runs; run++) begin
    clm_tb_cfg first;
    clm_tb_cfg second;
    int first_lines;
    int first_mode;
    int second_mode;
    case (run)
      0: begin
        first_mode  = 0;
        second_mode = $urandom_range(1, 2);
      end
      1: begin
        first_mode  = $urandom_range(1, 2);
        second_mode = 0;
      end
      default: begin
        first_mode  = $urandom_range(0, 2);
        second_mode = (first_mode + $urandom_range(1, 2)) % 3;
      end
    endcase
    first = new();
    spatial_draw(first, period, first_mode);
    second = new();
    spatial_draw(second, period, second_mode);
    // One run in each mode at least, the last in flash mode
    if (run == runs - 1 && flash_lines == 0) first.flash = ROWS > 1;
    first.kc = $urandom_range(1, first.flash ? 2 : 4);
    first.kf = $urandom_range(1, first.flash ? 3 : 4);
    first.clamp_all();
    first_lines = $urandom_range(1, 2);

    made.delete();
    cfg = first;
    spatial_random_make(first, first_lines, made);
    cfg = second;
    spatial_random_make(second, 1, made);
    cfg = first;
    foreach (made[i]) begin
      lines[made[i].cfg.sp_mode]++;
      if (made[i].cfg.flash) flash_lines++;
    end
    $display(
        "run %0d: %0d lines in %s mode at SP_MODE %0d SP_N %0d SP_WIN %0d, then one in %s mode at SP_MODE %0d SP_N %0d SP_WIN %0d",
        run, first_lines, first.flash ? "flash" : "line", first.sp_mode, first.sp_n, first.sp_win,
        second.flash ? "flash" : "line", second.sp_mode, second.sp_n, second.sp_win);
    case ($urandom_range(
        0, 3
    ))
      0, 1: u_sink.set_always();
      default: begin
        int percent;
        percent = $urandom_range(10, 100);
        $display("  sink ready in %0d%% of cycles", percent);
        u_sink.set_random(percent);
      end
    endcase
    watchdog = cycle + 8 * longint'(first_lines * first.shots() + second.shots()) * period + 200000;
    switch_start(first, first_lines, second, 1);
    switch_update(first, second);
    wait_idle();
    flash_wait_row_zero();
    if (made[made.size()-1].cfg.sp_mode != made[0].cfg.sp_mode) changes++;
    cfg = second;
    u_sink.set_always();
  end
  wait_quiet(3);
  check_status("after the random spatial runs", 0, 0);
  check_counters("after the random spatial runs");
  check_staged(cfg);
  $display(
      "lines at SP_MODE 0, 1 and 2: %0d %0d %0d, flash lines %0d, SP_MODE changes at an apply %0d",
      lines[0], lines[1], lines[2], flash_lines, changes);
  if (lines[0] == 0 || lines[1] + lines[2] == 0)
    sb.fail("SP_MODE 0 or spatial coincidence never ran");
  if (changes != runs) sb.fail($sformatf("SP_MODE changed at %0d applies of %0d", changes, runs));
  if (ROWS > 1 && flash_lines == 0) sb.fail("no flash line");
endtask
