// Blooming suppression: retroreflector scenes, directed cases and tests

// Retroreflector scenes
// A retroreflector saturates its pixel with RETRO_PHOTONS, and its stray
// light reaches the pixels one and two channels away at the same range.
// The ghosts get fixed hits instead of drawn photons, one in every coarse
// shot and one in RETRO_GHOST_SHOTS of the KF fine shots, because a drawn
// ghost with one coarse count in KC 8 could lose its zone to an ambient
// count. Eight and six of 16 fine shots are what about 0.7 and 0.5
// photons a shot would detect, and keep each ghost more than twice as
// faint as the saturated source.
localparam real RETRO_PHOTONS = 300.0;
localparam real RETRO_SIGMA = 0.5;
localparam int RETRO_GHOST_SHOTS[2] = '{8, 6};

// Lines of the last bloom_run, in run order
clm_tb_line bloom_lines[$];

// Common settings of the scenes: one SPAD is enough for an accept, so
// that the faint ghosts are seen, and every pixel of a row has the same T0
function automatic void bloom_cfg(int mode, int radius, int shift = 1, int tol = RST_BL_TOL,
                                  int src_min = RST_BL_SRC_MIN);
  int t0;
  cfg.kc = 8;
  cfg.kf = 16;
  cfg.coinc_n = 1;
  cfg.window = 8;
  cfg.holdoff = 8;
  cfg.blank = 0;
  cfg.dither_en = 1;
  cfg.seed = $urandom_range(1, 65535);
  foreach (cfg.walk[i]) cfg.walk[i] = 0;
  t0 = $urandom_range(0, 1023);
  foreach (cfg.t0[p]) begin
    cfg.t0[p]  = t0;
    cfg.cal[p] = 0;
  end
  cfg.bl_mode = mode;
  cfg.bl_radius = radius;
  cfg.bl_shift = shift;
  cfg.bl_tol = tol;
  cfg.bl_src_min = src_min;
endfunction

// A ghost's fine hits are spread evenly over the fine shots, one bin early
// in the first and one bin late in the last
function automatic void bloom_ghost(int pixel, int gate, int shots);
  clm_tb_scene sc;
  sc = spad.scene[pixel];
  sc.fixed_coarse.push_back(cfg.t0[pixel] + gate);
  for (int i = 0; i < shots; i++) begin
    int offset;
    offset = i == 0 ? -1 : i == shots - 1 ? 1 : 0;
    sc.fixed_shot.push_back(1 + i * cfg.kf / shots);
    sc.fixed_shot_hit.push_back(cfg.t0[pixel] + gate + offset);
  end
endfunction

function automatic void bloom_retro(int row, int chan, int gate, int radius);
  spad.scene[row*NUM_CH+chan].add_return(real'(cfg.t0[row*NUM_CH+chan] + gate), RETRO_SIGMA,
                                         RETRO_PHOTONS);
  for (int d = 1; d <= radius && d <= 2; d++)
  for (int side = -1; side <= 1; side += 2) begin
    int c;
    c = chan + side * d;
    if (c >= 0 && c < NUM_CH) bloom_ghost(row * NUM_CH + c, gate, RETRO_GHOST_SHOTS[d-1]);
  end
endfunction

// Make the lines, run them and wait until every record has left
task automatic bloom_run(int count);
  bloom_lines.delete();
  cfg.line_count = count;
  cfg.clamp_all();
  repeat (count) begin
    sb.make_line(cfg, spad);
    bloom_lines.push_back(sb.drive_q[$]);
  end
  configure(cfg);
  apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
  wait_idle();
endtask

// Marked echo slots of a pixel, as the model gives them
function automatic int bloom_marks(clm_tb_line line, int row, int chan);
  bloom_marks = 0;
  for (int z = 0; z < ZONES; z++) if (line.out_tuser[(row*NUM_CH+chan)*ZONES+z]) bloom_marks++;
endfunction

function automatic int bloom_line_marks(clm_tb_line line);
  bloom_line_marks = 0;
  foreach (line.out_tuser[i]) if (line.out_tuser[i]) bloom_line_marks++;
endfunction

// The scene must give the case the test is about, so the model's marks
// of the pixel are checked against the intent
function automatic void bloom_expect(clm_tb_line line, int row, int chan, bit marked, string what);
  int marks;
  if (chan < 0 || chan >= NUM_CH) return;
  marks = bloom_marks(line, row, chan);
  if ((marks > 0) != marked)
    sb.fail($sformatf(
            "scene: line %0d row %0d channel %0d (%s) has %0d marked echoes in the model, expected %s",
            line.index,
            row,
            chan,
            what,
            marks,
            marked ? "a mark" : "none"
            ));
endfunction

// Ghosts of a retroreflector are marked, the retroreflector is not
function automatic void bloom_expect_retro(clm_tb_line line, int row, int chan, int radius);
  bloom_expect(line, row, chan, 0, "retroreflector");
  for (int d = 1; d <= radius; d++) begin
    bloom_expect(line, row, chan - d, 1, $sformatf("ghost %0d channels below", d));
    bloom_expect(line, row, chan + d, 1, $sformatf("ghost %0d channels above", d));
  end
endfunction

// Retroreflectors in line mode at both edges and mid-row. Retroreflectors
// closer than 2 * radius + 1 channels go to separate lines.
task automatic bloom_retro_lines(int mode, int radius);
  int places[$];
  places = '{0, NUM_CH / 2, NUM_CH - 1};
  while (places.size() > 0) begin
    int taken[$];
    int left [$];
    int gate;
    scene_clear();
    bloom_cfg(mode, radius);
    spad.set_ambient(1.0e-5, 4);
    gate = $urandom_range(500, 5000);
    foreach (places[i]) begin
      bit near;
      bit same;
      near = 0;
      same = 0;
      foreach (taken[j]) begin
        if (places[i] == taken[j]) same = 1;
        else if (places[i] - taken[j] <= 2 * radius && taken[j] - places[i] <= 2 * radius) near = 1;
      end
      if (near) left.push_back(places[i]);
      else if (!same) taken.push_back(places[i]);
    end
    foreach (taken[i]) bloom_retro(0, taken[i], gate, radius);
    $display("BL_MODE %0d BL_RADIUS %0d, retroreflectors on channels %p", mode, radius, taken);
    bloom_run(1);
    foreach (taken[i]) bloom_expect_retro(bloom_lines[0], 0, taken[i], radius);
    places = left;
  end
endtask

task automatic test_bloom_retro_r1();
  bloom_retro_lines(2, 1);
endtask

task automatic test_bloom_retro_r2();
  bloom_retro_lines(1, 2);
endtask

// Deterministic pixels
// A pixel with one SPAD hit at gate bin gate in every coarse shot and in
// the fine shots of the list (counted from 1)
function automatic void bloom_fixed(int pixel, int gate, int shots[$], int offset = 0);
  clm_tb_scene sc;
  sc = spad.scene[pixel];
  sc.fixed_coarse.push_back(cfg.t0[pixel] + gate);
  foreach (shots[i]) begin
    sc.fixed_shot.push_back(shots[i]);
    sc.fixed_shot_hit.push_back(cfg.t0[pixel] + gate + offset);
  end
endfunction

function automatic void bloom_fixed_cfg();
  cfg.kc = 2;
  cfg.kf = 8;
  cfg.coinc_n = 1;
  cfg.window = 8;
  cfg.holdoff = 8;
  cfg.blank = 0;
  cfg.boxcar = 2;
  cfg.cfar_k = 'h30;
  cfg.min_sep = 16;
  cfg.dither_en = 1;
  cfg.seed = $urandom_range(1, 65535);
  foreach (cfg.walk[i]) cfg.walk[i] = 0;
endfunction

function automatic int bloom_range(clm_tb_line line, int pixel);
  beat_t beat;
  beat = beat_t'(line.beats[pixel*ZONES]);
  if (!beat.valid) sb.fail($sformatf("scene: pixel %0d has no valid echo 0", pixel));
  return int'($signed(beat.range));
endfunction

// Ghosts at exactly BL_TOL from the source and one range fraction past
// it. A first model run with CH_CAL 0 gives the ranges, and CH_CAL of each
// ghost then places its calibrated range. Groups of three channels repeat
// along the row, and every other group turns the sides round.
task automatic test_bloom_tolerance();
  int tols[3] = '{0, 4, 100};
  for (int pass = 0; pass < 3; pass++) begin
    int groups;
    int gate;
    int t0;
    int first  [$];
    int second [$];
    scene_clear();
    bloom_fixed_cfg();
    cfg.bl_mode = pass == 1 ? 2 : 1;
    cfg.bl_radius = 1;
    cfg.bl_shift = 2;
    cfg.bl_tol = tols[pass];
    cfg.bl_src_min = RST_BL_SRC_MIN;
    gate = $urandom_range(500, 5000);
    t0 = $urandom_range(0, 1023);
    foreach (cfg.t0[p]) begin
      cfg.t0[p]  = t0;
      cfg.cal[p] = 0;
    end
    groups = 0;
    for (int c = 1; c + 1 < NUM_CH; c += 4) begin
      // saturated source, ghosts with two hits in neighbouring bins
      bloom_fixed(c, gate, '{1, 2, 3, 4, 5, 6, 7, 8});
      bloom_fixed(c - 1, gate, '{2});
      bloom_fixed(c - 1, gate, '{5}, 1);
      bloom_fixed(c + 1, gate, '{3}, 1);
      bloom_fixed(c + 1, gate, '{7}, 2);
      cfg.cal[c] = int'($urandom_range(0, 4000)) - 2000;
      groups++;
    end
    if (groups == 0) $fatal(1, "testbench: the build has too few channels for a group");

    // Ranges with the ghosts uncalibrated, from the model alone
    cfg.line_count = 1;
    cfg.clamp_all();
    sb.make_line(cfg, spad);
    begin
      clm_tb_line probe;
      probe = sb.drive_q.pop_back();
      for (int c = 1; c + 1 < NUM_CH; c += 4) begin
        int source;
        int sign;
        source = bloom_range(probe, c);
        sign = ((c / 4) % 2) ? -1 : 1;
        cfg.cal[c-1] = source + sign * 256 * cfg.bl_tol - bloom_range(probe, c - 1);
        cfg.cal[c+1] = source - sign * (256 * cfg.bl_tol + 1) - bloom_range(probe, c + 1);
        first.push_back(c - 1);
        second.push_back(c + 1);
      end
    end
    foreach (cfg.cal[p])
    if (cfg.cal[p] < -32768 || cfg.cal[p] > 32767)
      $fatal(1, "testbench: CH_CAL %0d of pixel %0d is out of range", cfg.cal[p], p);
    $display("BL_TOL %0d, %0d groups", cfg.bl_tol, groups);
    bloom_run(1);
    foreach (first[i]) begin
      int source;
      source = bloom_range(bloom_lines[0], first[i] + 1);
      if (bloom_range(
              bloom_lines[0], first[i]
          ) - source != 256 * cfg.bl_tol * (((first[i] / 4) % 2) ? -1 : 1))
        sb.fail($sformatf("testbench: ghost %0d is not placed at the tolerance", first[i]));
      bloom_expect(bloom_lines[0], 0, first[i], 1, "at the tolerance");
      bloom_expect(bloom_lines[0], 0, second[i], 0, "one fraction past the tolerance");
      bloom_expect(bloom_lines[0], 0, first[i] + 1, 0, "source");
    end
  end
endtask

// Generated cases: case name, then per pixel its intensity, SAT, range,
// intended mark, ambient hits and fine offsets
typedef struct {
  int inten;
  int sat;
  int range;
  int marked;
  int ambient;
  int offsets[$];
} bloom_pixel_t;

string bloom_cases_dir = "dv/tests/cases";
localparam int BLOOM_CASE_GATE = 2004;
localparam int BLOOM_CASE_AMBIENT = -36;
localparam int BLOOM_CASE_KF = 16;
localparam int BLOOM_CASE_NONE = -99;

function automatic void bloom_case(string name, output int shift, output int src_min,
                                   output bloom_pixel_t pixels[$]);
  int fd;
  string text;
  bit found;
  void'($value$plusargs("cases=%s", bloom_cases_dir));
  fd = $fopen({bloom_cases_dir, "/bloom_cases.txt"}, "r");
  if (fd == 0) $fatal(1, "cannot open %s/bloom_cases.txt", bloom_cases_dir);
  found = 0;
  pixels.delete();
  while ($fgets(
      text, fd
  ) > 0) begin
    string kind;
    string case_name;
    int count;
    if ($sscanf(text, "%s", kind) != 1 || kind == "#") continue;
    if (kind == "case") begin
      if (found) break;
      if ($sscanf(text, "case %s %d %d %d", case_name, shift, src_min, count) != 4)
        $fatal(1, "bad case line: %s", text);
      found = case_name == name;
    end else if (kind == "pixel" && found) begin
      bloom_pixel_t pixel;
      for (int k = 0; k < BLOOM_CASE_KF; k++) pixel.offsets.push_back(BLOOM_CASE_NONE);
      if ($sscanf(
              text,
              "pixel %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              pixel.inten,
              pixel.sat,
              pixel.range,
              pixel.marked,
              pixel.ambient,
              pixel.offsets[0],
              pixel.offsets[1],
              pixel.offsets[2],
              pixel.offsets[3],
              pixel.offsets[4],
              pixel.offsets[5],
              pixel.offsets[6],
              pixel.offsets[7],
              pixel.offsets[8],
              pixel.offsets[9],
              pixel.offsets[10],
              pixel.offsets[11],
              pixel.offsets[12],
              pixel.offsets[13],
              pixel.offsets[14],
              pixel.offsets[15]
          ) != 5 + BLOOM_CASE_KF)
        $fatal(1, "bad pixel line: %s", text);
      pixels.push_back(pixel);
    end
  end
  $fclose(fd);
  if (pixels.size() == 0) $fatal(1, "no case %s in %s", name, bloom_cases_dir);
endfunction

// One case pixel on the given pixel, T0 and CAL 0
function automatic void bloom_case_pixel(int pixel, bloom_pixel_t case_pixel);
  clm_tb_scene sc;
  sc = spad.scene[pixel];
  cfg.t0[pixel] = 0;
  cfg.cal[pixel] = 0;
  sc.fixed_coarse.push_back(BLOOM_CASE_GATE);
  for (int k = 0; k < case_pixel.ambient; k++) begin
    sc.fixed_shot.push_back(k + 1);
    sc.fixed_shot_hit.push_back(BLOOM_CASE_GATE + BLOOM_CASE_AMBIENT);
  end
  foreach (case_pixel.offsets[k]) begin
    if (case_pixel.offsets[k] == BLOOM_CASE_NONE) continue;
    sc.fixed_shot.push_back(k + 1);
    sc.fixed_shot_hit.push_back(BLOOM_CASE_GATE + case_pixel.offsets[k]);
  end
endfunction

function automatic void bloom_case_cfg(int mode, int shift, int src_min);
  bloom_fixed_cfg();
  cfg.kc = 2;
  cfg.kf = BLOOM_CASE_KF;
  cfg.bl_mode = mode;
  cfg.bl_radius = 1;
  cfg.bl_shift = shift;
  cfg.bl_tol = RST_BL_TOL;
  cfg.bl_src_min = src_min;
endfunction

// The model must give each case pixel the intensity the case file states
function automatic void bloom_case_check(clm_tb_line line, int pixel, bloom_pixel_t case_pixel);
  beat_t beat;
  beat = beat_t'(line.beats[pixel*ZONES]);
  if (!beat.valid || int'(beat.intensity) != case_pixel.inten || int'(beat.saturated) != case_pixel.sat
      || int'($signed(
          beat.range
      )) != case_pixel.range)
    sb.fail($sformatf(
            "scene: pixel %0d is %s, the case file gives INTEN %0d SAT %0d RANGE %0d",
            pixel,
            beat_text(
                line.beats[pixel*ZONES]
            ),
            case_pixel.inten,
            case_pixel.sat,
            case_pixel.range
            ));
endfunction

// A source, a pixel exactly 2^BL_SHIFT times fainter (not marked) and one
// a count fainter still (marked), for BL_SHIFT 1 and 2. BL_SRC_MIN is the
// source's intensity, so the source is one by equality.
task automatic test_bloom_ratio();
  string names[2] = '{"ratio1", "ratio2"};
  for (int pass = 0; pass < 2; pass++) begin
    int shift;
    int src_min;
    bloom_pixel_t pixels[$];
    bloom_case(names[pass], shift, src_min, pixels);
    scene_clear();
    bloom_case_cfg(pass + 1, shift, src_min);
    for (int c = 1; c + 1 < NUM_CH; c += 4) begin
      bloom_case_pixel(c, pixels[0]);
      bloom_case_pixel(c - 1, pixels[1]);
      bloom_case_pixel(c + 1, pixels[2]);
    end
    $display("case %s: BL_SHIFT %0d, intensities %0d, %0d and %0d", names[pass], shift,
             pixels[0].inten, pixels[1].inten, pixels[2].inten);
    bloom_run(1);
    for (int c = 1; c + 1 < NUM_CH; c += 4) begin
      bloom_case_check(bloom_lines[0], c, pixels[0]);
      bloom_case_check(bloom_lines[0], c - 1, pixels[1]);
      bloom_case_check(bloom_lines[0], c + 1, pixels[2]);
      bloom_expect(bloom_lines[0], 0, c, 0, "source");
      bloom_expect(bloom_lines[0], 0, c - 1, 0, "exactly 2^BL_SHIFT times fainter");
      bloom_expect(bloom_lines[0], 0, c + 1, 1, "one count fainter still");
    end
  end
endtask

// The chain of the specification on channels 8 to 11 (0 to 3 in a narrow
// build): 8 saturated, 9 and 10 sources, 11 not, each more than twice as
// faint as the one before, in BL_MODE 1 and 2, with the sink stalling
task automatic test_bloom_chain();
  int shift;
  int src_min;
  int first;
  bloom_pixel_t pixels[$];
  bloom_case("chain", shift, src_min, pixels);
  first = NUM_CH >= 12 ? 8 : 0;
  // A sink that stalls often holds marked beats
  u_sink.set_random(40);
  for (int mode = 1; mode <= 2; mode++) begin
    scene_clear();
    bloom_case_cfg(mode, shift, src_min);
    foreach (pixels[i]) bloom_case_pixel(first + i, pixels[i]);
    $display("chain on channels %0d to %0d, BL_MODE %0d BL_SRC_MIN %0d", first, first + 3, mode,
             src_min);
    bloom_run(1);
    foreach (pixels[i]) begin
      bloom_case_check(bloom_lines[0], first + i, pixels[i]);
      bloom_expect(bloom_lines[0], 0, first + i, pixels[i].marked, $sformatf("chain pixel %0d", i));
    end
    if (bloom_line_marks(bloom_lines[0]) != 3)
      sb.fail($sformatf("scene: %0d marks in the chain line", bloom_line_marks(bloom_lines[0])));
  end
endtask

// Both lanes delivering echoes of neighbouring pixels in the same cycle,
// one a source of the other, and one lane delivering alone. Bright and
// faint pixels alternate, so every pair of neighbours holds a source and
// its ghost. Passes move the readiness of the channels with T0 until both
// cases are seen. A lane alone must be taken with its own result, which
// lanes in step cannot show.
int bloom_lane_pairs = 0;
int bloom_lane_both = 0;
int bloom_lane_alone = 0;
bit bloom_lane_watch = 0;

function automatic bit bloom_marks_res(lane_res_t victim, lane_res_t source);
  int difference;
  if (!victim.valid || !source.valid) return 0;
  if (!source.saturated && int'(source.intensity) < cfg.bl_src_min) return 0;
  difference = int'($signed(victim.range)) - int'($signed(source.range));
  if (difference > 256 * cfg.bl_tol || difference < -256 * cfg.bl_tol) return 0;
  return (longint'(victim.intensity) << cfg.bl_shift) < longint'(source.intensity);
endfunction

`ifndef CLM_TB_PORTS_ONLY
always @(negedge clk) begin
  if (rst_n === 1'b1 && bloom_lane_watch && (u_dut.res_valid[0] ^ u_dut.res_valid[1]) === 1'b1)
    bloom_lane_alone++;
  if (rst_n === 1'b1 && bloom_lane_watch && u_dut.res_valid[0] === 1'b1 &&
      u_dut.res_valid[1] === 1'b1) begin
    lane_res_t first;
    lane_res_t second;
    int distance;
    first  = u_dut.res[0];
    second = u_dut.res[1];
    bloom_lane_both++;
    distance = int'(first.chan) - int'(second.chan);
    if (first.row == second.row && first.flash == second.flash && (distance == 1 || distance == -1)
        && (bloom_marks_res(
            first, second
        ) || bloom_marks_res(
            second, first
        )))
      bloom_lane_pairs++;
  end
end
`endif

task automatic test_bloom_lanes();
  for (int pass = 0; pass < 4 && (bloom_lane_pairs == 0 || bloom_lane_alone == 0); pass++) begin
    int gate;
    scene_clear();
    bloom_fixed_cfg();
    cfg.bl_mode = 1;
    cfg.bl_radius = 1;
    cfg.bl_shift = 2;
    cfg.bl_tol = RST_BL_TOL;
    cfg.bl_src_min = RST_BL_SRC_MIN;
    for (int c = 0; c < NUM_CH; c++) begin
      cfg.cal[c] = 0;
      case (pass)
        0: cfg.t0[c] = 100;
        // late lower half but for its top channel, to meet the upper half
        1: cfg.t0[c] = c < NUM_CH / 2 - 1 ? 1023 : 0;
        2: cfg.t0[c] = c >= NUM_CH / 2 + 1 ? 1023 : 0;
        default: cfg.t0[c] = $urandom_range(0, 1023);
      endcase
    end
    gate = $urandom_range(500, 5000);
    for (int c = 0; c < NUM_CH; c++)
    if (c % 2) bloom_fixed(c, gate, '{3, 6});
    else bloom_fixed(c, gate, '{1, 2, 3, 4, 5, 6, 7, 8});
    bloom_lane_watch = 1;
    bloom_run(1);
    bloom_lane_watch = 0;
    for (int c = 1; c < NUM_CH; c += 2) bloom_expect(bloom_lines[0], 0, c, 1, "faint neighbour");
    $display(
        "pass %0d: both lanes delivered in %0d cycles so far, %0d of them neighbours with a source",
        pass, bloom_lane_both, bloom_lane_pairs);
    $display("pass %0d: one lane alone delivered in %0d cycles so far", pass, bloom_lane_alone);
  end
  if (bloom_lane_pairs == 0)
    sb.fail("the lanes never delivered neighbouring pixels, one a source of the other, together");
  if (bloom_lane_alone == 0) sb.fail("no lane ever delivered alone");
endtask

// Flash mode with fixed hits: a saturated source on one row, ghosts with
// one hit in four fine shots within the radius on the same row, and the
// same faint pixels on the same channels of every other row, which have no
// source and stay unmarked
task automatic test_bloom_flash();
  int modes[2] = '{1, 2};
  int radii[2] = '{1, 2};
  for (int pass = 0; pass < 2; pass++) begin
    int chan;
    int lit_row;
    int gate;
    scene_clear();
    bloom_fixed_cfg();
    cfg.kc = 1;
    cfg.kf = 4;
    cfg.flash = 1;
    cfg.bl_mode = modes[pass];
    cfg.bl_radius = radii[pass];
    cfg.bl_shift = 2;
    cfg.bl_tol = RST_BL_TOL;
    cfg.bl_src_min = RST_BL_SRC_MIN;
    foreach (cfg.t0[p]) begin
      cfg.t0[p]  = $urandom_range(0, 1023);
      cfg.cal[p] = 0;
    end
    lit_row = pass == 0 ? ROWS - 1 : ROWS / 2;
    chan = pass == 0 ? NUM_CH / 2 : 0;
    gate = $urandom_range(500, 5000);
    bloom_fixed(lit_row * NUM_CH + chan, gate, '{1, 2, 3, 4});
    for (int r = 0; r < ROWS; r++)
    for (int d = -radii[pass]; d <= radii[pass]; d++)
    if (d != 0 && chan + d >= 0 && chan + d < NUM_CH)
      bloom_fixed(r * NUM_CH + chan + d, gate, '{2 + (r + d + 4) % 3});
    $display("flash, BL_MODE %0d BL_RADIUS %0d, source on row %0d channel %0d", modes[pass],
             radii[pass], lit_row, chan);
    bloom_run(1);
    bloom_expect_retro(bloom_lines[0], lit_row, chan, radii[pass]);
    for (int r = 0; r < ROWS; r++)
    if (r != lit_row)
      for (int c = 0; c < NUM_CH; c++) bloom_expect(bloom_lines[0], r, c, 0, "other row");
  end
endtask

// Two retroreflectors side by side, neither marked, with their ghosts
// marked. A retroreflector next to a real target of 60 % of its photons at
// the same range, which is not marked. Both go into one line where the row
// has room.
task automatic test_bloom_neighbours();
  int pair;
  int single;
  int gate;
  pair   = NUM_CH >= 12 ? 3 : 1;
  single = NUM_CH >= 12 ? NUM_CH - 5 : 1;
  for (int pass = 0; pass < (NUM_CH >= 12 ? 1 : 2); pass++) begin
    scene_clear();
    bloom_cfg(pass + 1, 1);
    spad.set_ambient(1.0e-5, 4);
    gate = $urandom_range(500, 5000);
    if (pass == 0) begin
      bloom_retro(0, pair, gate, 1);
      bloom_retro(0, pair + 1, gate, 1);
    end
    if (pass == 1 || NUM_CH >= 12) begin
      bloom_retro(0, single, gate, 1);
      spad.scene[single+1].add_return(real'(cfg.t0[single+1] + gate), RETRO_SIGMA + 0.3,
                                      0.6 * RETRO_PHOTONS);
    end
    bloom_run(1);
    if (pass == 0) begin
      bloom_expect(bloom_lines[0], 0, pair, 0, "first retroreflector");
      bloom_expect(bloom_lines[0], 0, pair + 1, 0, "second retroreflector");
      bloom_expect(bloom_lines[0], 0, pair - 1, 1, "ghost below the pair");
      bloom_expect(bloom_lines[0], 0, pair + 2, 1, "ghost above the pair");
    end
    if (pass == 1 || NUM_CH >= 12) begin
      bloom_expect(bloom_lines[0], 0, single, 0, "retroreflector");
      bloom_expect(bloom_lines[0], 0, single + 1, 0, "real target");
      bloom_expect(bloom_lines[0], 0, single - 1, 1, "ghost below");
    end
  end
endtask

// An isolated retroreflector with nothing around it, at BL_MODE 2 and the
// widest settings. Without ambient no other pixel has an echo, because
// with BL_SRC_MIN 0 every valid echo would be a source. In a one-channel
// build no channel has a neighbour, so nothing is ever marked.
task automatic test_bloom_single();
  scene_clear();
  bloom_cfg(2, 2, 1, 255, 0);
  spad.scene[0].add_return(real'(cfg.t0[0] + $urandom_range(500, 5000)), RETRO_SIGMA,
                           RETRO_PHOTONS);
  spad.scene[0].add_return(real'(cfg.t0[0] + 5800), 1.0, 1.0);
  bloom_run(1);
  if (bloom_line_marks(bloom_lines[0]) != 0)
    sb.fail($sformatf("scene: line %0d has marks in the model", bloom_lines[0].index));
  if (bloom_lines[0].valid_echoes(0) == 0) sb.fail("scene: the retroreflector gave no echo");
endtask
