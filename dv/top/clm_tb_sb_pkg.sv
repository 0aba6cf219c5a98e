// Lines, the reference model run and the scoreboard
package clm_tb_sb_pkg;
  import clm_pkg::*;
  import clm_tb_cfg_pkg::*;
  import clm_tb_spad_pkg::*;

  // Reference models
  // Each command is started once, at its first request, and answers one
  // request a line for the rest of the test. The answer is OK or the reason
  // of the failure. A model that uses no CPU for model_timeout seconds
  // before it answers, or four times as many seconds of CPU, fails the
  // request.
  import "DPI-C" function string clm_tb_model(
    input string command,
    input string request,
    input int timeout
  );

  int model_timeout = 300;

  // Event files
  import "DPI-C" function int clm_tb_events_open(input string path);
  import "DPI-C" function void clm_tb_events_line(
    input int file,
    input string text
  );
  import "DPI-C" function void clm_tb_events_hit(
    input int file,
    input int chan,
    input int spad,
    input int offset
  );
  import "DPI-C" function int clm_tb_events_close(input int file);

  // One request to a served model, which must succeed
  function automatic void model_run(string model_dir, string script, string request);
    string status;
    status =
        clm_tb_model($sformatf("python3 %s/%s --serve", model_dir, script), request, model_timeout);
    if (status != "OK") $fatal(1, "%s failed on '%s': %s", script, request, status);
  endfunction

  localparam int ZONE_LIMIT = 160;
  localparam int RECORD_LIMIT = 640;

  function automatic string beat_text(logic [BEAT_W-1:0] data);
    beat_t beat;
    logic signed [RANGE_W-1:0] range_value;
    beat = beat_t'(data);
    // Printed through $signed of the field, the range came out with the
    // bits above it in one of the simulators
    range_value = beat.range;
    return $sformatf(
        "%016h (ROW %0d CHAN %0d ECHO %0d VALID %0b SAT %0b RANGE %0d INTEN %0d WIDTH %0d CONF %0d)",
        data,
        beat.row,
        beat.chan,
        beat.echo,
        beat.valid,
        beat.saturated,
        range_value,
        beat.intensity,
        beat.width,
        beat.conf
    );
  endfunction

  class clm_tb_shot;
    int hits[$];
    int row = 0;
  endclass

  class clm_tb_line;
    int index;
    clm_tb_cfg cfg;
    clm_tb_shot shots[$];
    int next_shot = 0;
    int parity = 0;
    longint coarse_end[PIXELS];
    longint row_fine_end[ROWS];
    longint fine_end = -1;
    longint fine_end_so_far = -1;
    // Each pixel's last fine gate end, and the cycles from the gate ends to
    // its zone load and its fine buffer, and from the line's last fine gate
    // end to its last beat
    longint pixel_fine_end[PIXELS];
    longint zone_latency[PIXELS];
    longint fine_latency[PIXELS];
    longint record_latency = -1;
    longint pulses[$];
    longint fires[$];
    // Model result file of each row
    string results[$];
    // Every SPAD fires in every sub-phase, driven without a hit list
    bit solid = 0;

    // Expected results, per pixel p = row * NUM_CH + channel
    int zone_valid[PIXELS];
    int zone_base[PIXELS][ZONES];
    logic [WORD_W-1:0] chist[PIXELS][CH_WORDS];
    int guard[PIXELS][ZONES];
    int fhist[PIXELS][ZONES][ZONE_BINS];
    logic [BEAT_W-1:0] beats[$];
    // The beats as they leave after blooming suppression, and o_tuser
    logic [BEAT_W-1:0] out_beats[$];
    bit out_tuser[$];
    // Line counts of each channel input, every row included
    longint singles[NUM_CH];
    longint accepts[NUM_CH];
    longint pixel_singles[PIXELS];
    longint pixel_accepts[PIXELS];

    function new(int index, clm_tb_cfg cfg);
      this.index = index;
      this.cfg   = cfg.copy();
      foreach (coarse_end[p]) begin
        coarse_end[p] = -1;
        pixel_fine_end[p] = -1;
        zone_latency[p] = -1;
        fine_latency[p] = -1;
      end
      foreach (row_fine_end[r]) row_fine_end[r] = -1;
      foreach (chist[p, w]) chist[p][w] = '0;
      foreach (fhist[p, z, i]) fhist[p][z][i] = 0;
      foreach (guard[p, z]) guard[p][z] = 0;
      foreach (zone_valid[p]) zone_valid[p] = 0;
      foreach (singles[c]) begin
        singles[c] = 0;
        accepts[c] = 0;
      end
      foreach (pixel_singles[p]) begin
        pixel_singles[p] = -1;
        pixel_accepts[p] = -1;
      end
    endfunction

    function void draw(clm_tb_spad_model spad);
      for (int k = 0; k < cfg.shots(); k++) begin
        clm_tb_shot shot;
        int row;
        shot = new();
        row = cfg.shot_row(k);
        shot.row = row;
        for (int c = 0; c < NUM_CH; c++)
        spad.draw(row * NUM_CH + c, cfg.t0[row*NUM_CH+c], k < cfg.coarse_shots(), shot.hits);
        shots.push_back(shot);
      end
    endfunction

    function int hit_count();
      hit_count = 0;
      foreach (shots[k]) hit_count += shots[k].hits.size();
    endfunction

    // One row's shots as a line-mode event file. Returns the bytes written,
    // or -1 if it could not be written whole.
    function int write_events(string path, int row);
      int file;
      file = clm_tb_events_open(path);
      if (file < 0) return -1;
      clm_tb_events_line(file, $sformatf("# line %0d", index));
      clm_tb_events_line(file, $sformatf("cfg num_ch %0d", NUM_CH));
      clm_tb_events_line(file, $sformatf("cfg spads %0d", SPADS));
      clm_tb_events_line(file, $sformatf("cfg win_max %0d", WIN_MAX));
      clm_tb_events_line(file, $sformatf("cfg zones %0d", ZONES));
      clm_tb_events_line(file, $sformatf("cfg kc %0d", cfg.kc));
      clm_tb_events_line(file, $sformatf("cfg kf %0d", cfg.kf));
      clm_tb_events_line(file, $sformatf("cfg period %0d", cfg.period));
      clm_tb_events_line(file, $sformatf("cfg n %0d", cfg.coinc_n));
      clm_tb_events_line(file, $sformatf("cfg window %0d", cfg.window));
      clm_tb_events_line(file, $sformatf("cfg holdoff %0d", cfg.holdoff));
      clm_tb_events_line(file, $sformatf("cfg blank %0d", cfg.blank));
      clm_tb_events_line(file, $sformatf("cfg boxcar %0d", cfg.boxcar));
      clm_tb_events_line(file, $sformatf("cfg cfar_k %0d", cfg.cfar_k));
      clm_tb_events_line(file, $sformatf("cfg min_sep %0d", cfg.min_sep));
      clm_tb_events_line(file, $sformatf("cfg sp_mode %0d", cfg.sp_mode));
      clm_tb_events_line(file, $sformatf("cfg sp_n %0d", cfg.sp_n));
      clm_tb_events_line(file, $sformatf("cfg sp_win %0d", cfg.sp_win));
      clm_tb_events_line(file, $sformatf("cfg bl_mode %0d", cfg.bl_mode));
      clm_tb_events_line(file, $sformatf("cfg bl_radius %0d", cfg.bl_radius));
      clm_tb_events_line(file, $sformatf("cfg bl_shift %0d", cfg.bl_shift));
      clm_tb_events_line(file, $sformatf("cfg bl_tol %0d", cfg.bl_tol));
      clm_tb_events_line(file, $sformatf("cfg bl_src_min %0d", cfg.bl_src_min));
      if (cfg.flash) clm_tb_events_line(file, $sformatf("cfg row %0d", row));
      for (int c = 0; c < NUM_CH; c++) begin
        int p;
        p = row * NUM_CH + c;
        clm_tb_events_line(file, $sformatf(
                           "ch %0d %0h %0d %0d", c, cfg.mask[p], cfg.t0[p], cfg.cal[p]));
      end
      foreach (cfg.walk[i]) clm_tb_events_line(file, $sformatf("walk %0d %0d", i, cfg.walk[i]));
      for (int j = 0; j < cfg.kc + cfg.kf; j++) begin
        clm_tb_shot shot;
        shot = shots[j*cfg.rows()+row];
        clm_tb_events_line(file, $sformatf("shot %0d", j));
        foreach (shot.hits[i])
        clm_tb_events_hit(file, hit_chan(shot.hits[i]), hit_spad(shot.hits[i]), hit_offset(
                          shot.hits[i]));
      end
      return clm_tb_events_close(file);
    endfunction

    // One row's results. Returns an empty string or the reason the file was
    // rejected.
    function string read_expected(string path, int row);
      int fd;
      int beats_read;
      int outs_read;
      string text;
      string kind;
      fd = $fopen(path, "r");
      if (fd == 0) return {"cannot open ", path};
      beats_read = 0;
      outs_read  = 0;
      while ($fgets(
          text, fd
      ) > 0) begin
        int c, z, i, value;
        int b[3];
        logic [63:0] word;
        if (text.len() <= 1) continue;
        if ($sscanf(text, "%s", kind) != 1) continue;
        if (kind == "zone") begin
          if ($sscanf(
                  text, "zone %d %h %d %d %d", c, value, b[0], b[1], b[2]
              ) < 2 + ZONES || c < 0 || c >= NUM_CH)
            return {"bad line: ", text};
          zone_valid[row*NUM_CH+c] = value;
          for (int zz = 0; zz < ZONES; zz++) zone_base[row*NUM_CH+c][zz] = b[zz];
        end else if (kind == "chist") begin
          if ($sscanf(text, "chist %d %d %h", c, i, word) != 3 || c < 0 || c >= NUM_CH)
            return {"bad line: ", text};
          chist[row*NUM_CH+c][i] = word;
        end else if (kind == "guard") begin
          if ($sscanf(text, "guard %d %d %d", c, z, value) != 3 || c < 0 || c >= NUM_CH)
            return {"bad line: ", text};
          guard[row*NUM_CH+c][z] = value;
        end else if (kind == "fhist") begin
          if ($sscanf(text, "fhist %d %d %d %d", c, z, i, value) != 4 || c < 0 || c >= NUM_CH)
            return {"bad line: ", text};
          fhist[row*NUM_CH+c][z][i] = value;
        end else if (kind == "singles" || kind == "accepts") begin
          longint count;
          if ($sscanf(text, "%s %d %d", kind, c, count) != 3 || c < 0 || c >= NUM_CH)
            return {"bad line: ", text};
          if (kind == "singles") pixel_singles[row*NUM_CH+c] = count;
          else pixel_accepts[row*NUM_CH+c] = count;
        end else if (kind == "beat") begin
          if ($sscanf(text, "beat %h", word) != 1) return {"bad line: ", text};
          beats.push_back(word);
          beats_read++;
        end else if (kind == "out") begin
          if ($sscanf(text, "out %h %d", word, value) != 2 || value < 0 || value > 1)
            return {"bad line: ", text};
          out_beats.push_back(word);
          out_tuser.push_back(value[0]);
          outs_read++;
        end else if (kind != "range_float") begin
          return {"unknown line: ", text};
        end
      end
      $fclose(fd);
      if (beats_read != LINE_BEATS)
        return $sformatf("%0d beats, expected %0d", beats_read, LINE_BEATS);
      if (outs_read != LINE_BEATS)
        return $sformatf("%0d out beats, expected %0d", outs_read, LINE_BEATS);
      for (int c = 0; c < NUM_CH; c++) begin
        int p;
        p = row * NUM_CH + c;
        if (pixel_singles[p] < 0 || pixel_accepts[p] < 0)
          return $sformatf("no counts for channel %0d", c);
        singles[c] += pixel_singles[p];
        accepts[c] += pixel_accepts[p];
      end
      return "";
    endfunction

    function int valid_echoes(int pixel);
      valid_echoes = 0;
      for (int z = 0; z < ZONES; z++) begin
        beat_t beat;
        beat = beat_t'(beats[pixel*ZONES+z]);
        if (beat.valid) valid_echoes++;
      end
    endfunction
  endclass

  class clm_tb_sb;
    string dir = "build/toptb/run";
    string model_dir = "dv/model";
    int errors = 0;
    string first_error = "";
    int lines_made = 0;

    clm_tb_line drive_q[$];
    // Per channel, the pixel (line and row) of each zone load and fine buffer to come
    clm_tb_line zone_q[NUM_CH][$];
    int zone_row_q[NUM_CH][$];
    clm_tb_line fine_q[NUM_CH][$];
    int fine_row_q[NUM_CH][$];
    clm_tb_line beat_line_q[$];
    logic [BEAT_W-1:0] beat_q[$];
    bit tuser_q[$];
    int beat_index = 0;
    int started = 0;
    int reserved = 0;
    int returned = 0;

    // Coarse taps and fine reads in progress
    logic [WORD_W-1:0] tap_word[NUM_CH][CH_WORDS];
    int tap_seen[NUM_CH][CH_WORDS];
    int tap_count[NUM_CH];
    int tap_row[NUM_CH];
    clm_tb_line fine_line[NUM_CH];
    int fine_row[NUM_CH];
    bit fine_read_seen[NUM_CH][ZONES][ZONE_BINS];

    // The last shot fired, for the row monitor
    int shot_row = 0;
    longint shot_gate_end = -1;
    int flash_lines_started = 0;

    // Counts and figures
    int zone_loads = 0;
    int fine_checks = 0;
    int beats_seen = 0;
    int lines_done = 0;
    int lines_since_reset = 0;
    int shots = 0;
    longint line_end_cycle = -1;

    // Counter totals of the started lines since the last reset or clear
    longint singles_total[NUM_CH] = '{default: 0};
    longint accepts_total[NUM_CH] = '{default: 0};
    bit ready_always = 1;
    // Cleared where the internal access points are not observed
    bit observe = 1;
    longint zone_latency_max = -1;
    longint record_latency_max = -1;

    function void fail(string text);
      errors++;
      if (first_error == "") first_error = text;
      $error("%s", text);
    endfunction

    function void on_reset();
      drive_q.delete();
      foreach (zone_q[c]) begin
        zone_q[c].delete();
        zone_row_q[c].delete();
        fine_q[c].delete();
        fine_row_q[c].delete();
        fine_line[c] = null;
        tap_count[c] = 0;
        for (int w = 0; w < CH_WORDS; w++) tap_seen[c][w] = 0;
      end
      beat_q.delete();
      tuser_q.delete();
      beat_line_q.delete();
      beat_index = 0;
      started = 0;
      reserved = 0;
      returned = 0;
      lines_since_reset = 0;
      shot_row = 0;
      shot_gate_end = -1;
      flash_lines_started = 0;
      counters_clear();
    endfunction

    function void counters_clear();
      foreach (singles_total[c]) begin
        singles_total[c] = 0;
        accepts_total[c] = 0;
      end
    endfunction

    // Draw a line, run the model on each of its rows and queue it for driving
    function void make_line(clm_tb_cfg cfg, clm_tb_spad_model spad);
      clm_tb_line line;
      line = new(lines_made, cfg);
      line.draw(spad);
      for (int r = 0; r < line.cfg.rows(); r++) begin
        string name;
        string events;
        string expected;
        string reason;
        int bytes;
        name = line.cfg.flash ? $sformatf("%s/line%0d_row%0d", dir, lines_made, r) :
            $sformatf("%s/line%0d", dir, lines_made);
        events = {name, ".evt"};
        expected = {name, ".exp"};
        bytes = line.write_events(events, r);
        if (bytes < 0) $fatal(1, "cannot write %s", events);
        model_run(model_dir, "clm_model.py", $sformatf(
                  "--bytes %s %0d %s %s", events, bytes, events, expected));
        reason = line.read_expected(expected, r);
        if (reason != "") $fatal(1, "%s: %s", expected, reason);
        line.results.push_back(expected);
      end
      $display("line %0d: %s, %0d hits, model done", lines_made, line.cfg.flash ? $sformatf
               ("flash mode, %0d rows", ROWS) : "line mode", line.hit_count());
      lines_made++;
      drive_q.push_back(line);
    endfunction

    // A line with every SPAD firing in every sub-phase, at holdoff 8 and
    // BLANK 0, is too large for event files. Its results follow from the
    // specification: an accept at every gate cycle, so a coarse histogram
    // of KC in every bin, whose only peak is bin 0. The testbench keeps to
    // settings that leave that peak under the threshold, so every zone is
    // invalid and every record reports nothing. The result files are
    // written for the statistics model.
    function void make_solid_line(clm_tb_cfg cfg);
      clm_tb_line line;
      longint rem;
      longint a8;
      longint a8_boxcar;
      longint root;
      longint threshold;
      line = new(lines_made, cfg);
      line.solid = 1;
      if (cfg.holdoff != HOLDOFF_MIN || cfg.blank != 0)
        $fatal(1, "testbench: a solid line needs holdoff %0d and BLANK 0", HOLDOFF_MIN);
      rem = longint'(CH_WORDS - 2 * ZONES) * WORD_BINS * cfg.kc;
      a8 = (rem * (ZONES == 1 ? 22310 : ZONES == 2 ? 22795 : 23302)) >>> 16;
      a8_boxcar = cfg.boxcar * a8;
      root = 0;
      while ((root + 1) * (root + 1) <= a8_boxcar) root++;
      threshold = a8_boxcar + cfg.cfar_k * root;
      if (256 * longint'(cfg.boxcar) * cfg.kc > threshold)
        $fatal(1, "testbench: the solid line's coarse peak is above the threshold");
      for (int r = 0; r < cfg.rows(); r++) begin
        string path;
        int fd;
        path = cfg.flash ? $sformatf("%s/line%0d_row%0d.exp", dir, lines_made, r) :
            $sformatf("%s/line%0d.exp", dir, lines_made);
        fd = $fopen(path, "w");
        if (fd == 0) $fatal(1, "cannot write %s", path);
        for (int c = 0; c < NUM_CH; c++) begin
          int p;
          p = r * NUM_CH + c;
          if (cfg.coinc_n > $countones(cfg.mask[p]))
            $fatal(1, "testbench: pixel %0d of the solid line has fewer SPADs than N", p);
          for (int w = 0; w < CH_WORDS; w++)
          for (int k = 0; k < WORD_BINS; k++) line.chist[p][w][BIN_W*k+:BIN_W] = BIN_W'(cfg.kc);
          line.pixel_singles[p] = longint'(cfg.kc + cfg.kf) * $countones(cfg.mask[p]) * GATE_BINS;
          line.pixel_accepts[p] = longint'(cfg.kc + cfg.kf) * GATE_CYCLES;
          line.singles[c] += line.pixel_singles[p];
          line.accepts[c] += line.pixel_accepts[p];
          $fdisplay(fd, "zone %0d 0%s", c, {ZONES{" 0"}});
          for (int w = 0; w < CH_WORDS; w++)
          $fdisplay(fd, "chist %0d %0d %016h", c, w, line.chist[p][w]);
          for (int z = 0; z < ZONES; z++) $fdisplay(fd, "guard %0d %0d 0", c, z);
          $fdisplay(fd, "singles %0d %0d", c, line.pixel_singles[p]);
          $fdisplay(fd, "accepts %0d %0d", c, line.pixel_accepts[p]);
        end
        for (int c = 0; c < NUM_CH; c++)
        for (int z = 0; z < ZONES; z++) begin
          beat_t beat;
          beat = '0;
          beat.row = ROW_W'(cfg.flash ? r : 0);
          beat.chan = 5'(c);
          beat.echo = 2'(z);
          line.beats.push_back(beat);
          line.out_beats.push_back(beat);
          line.out_tuser.push_back(1'b0);
          $fdisplay(fd, "beat %016h", beat);
          $fdisplay(fd, "out %016h 0", beat);
        end
        $fclose(fd);
        line.results.push_back(path);
      end
      for (int k = 0; k < cfg.shots(); k++) begin
        clm_tb_shot shot;
        shot = new();
        shot.row = cfg.shot_row(k);
        line.shots.push_back(shot);
      end
      $display("line %0d: every SPAD firing, %0d shots, %s", lines_made, cfg.shots(),
               cfg.flash ? "flash mode" : "line mode");
      lines_made++;
      drive_q.push_back(line);
    endfunction

    // A fire of the laser, returns the line, the shot index and its row
    function clm_tb_line take_shot(longint cycle, int phase, output int k, output int row);
      clm_tb_line line;
      longint pulse;
      shots++;
      row = 0;
      if (drive_q.size() == 0) begin
        fail($sformatf("cycle %0d: laser fired with no line queued", cycle));
        k = -1;
        return null;
      end
      line = drive_q[0];
      k = line.next_shot++;
      row = line.cfg.shot_row(k);
      pulse = 8 * cycle + phase;
      line.pulses.push_back(pulse);
      line.fires.push_back(cycle);

      // A line starts only with room for all its records, and the pool is
      // two lines of its mode
      if (k == 0) begin
        int need;
        need = line.cfg.records();
        if (reserved - returned + need > 2 * need)
          fail($sformatf(
               "cycle %0d: line started with %0d records outstanding", cycle, reserved - returned));
        reserved += need;
        line.parity = started % 2;
        started++;
        if (line.cfg.flash) flash_lines_started++;
        for (int c = 0; c < NUM_CH; c++) begin
          singles_total[c] += line.singles[c];
          accepts_total[c] += line.accepts[c];
        end
        if (observe)
          for (int c = 0; c < NUM_CH; c++)
          for (int r = 0; r < line.cfg.rows(); r++) begin
            zone_q[c].push_back(line);
            zone_row_q[c].push_back(r);
            fine_q[c].push_back(line);
            fine_row_q[c].push_back(r);
          end
        foreach (line.out_beats[i]) begin
          beat_q.push_back(line.out_beats[i]);
          tuser_q.push_back(line.out_tuser[i]);
          beat_line_q.push_back(line);
        end
      end

      shot_row = row;
      shot_gate_end = -1;
      for (int c = 0; c < NUM_CH; c++) begin
        longint gate_end;
        int p;
        p = row * NUM_CH + c;
        gate_end = (pulse + line.cfg.t0[p] + GATE_BINS - 1) >> 3;
        if (gate_end > shot_gate_end) shot_gate_end = gate_end;
        // Each row's own last coarse and last fine shot
        if (k >= line.cfg.coarse_shots() - line.cfg.rows() && k < line.cfg.coarse_shots())
          line.coarse_end[p] = gate_end;
        if (k >= line.cfg.shots() - line.cfg.rows()) begin
          line.pixel_fine_end[p] = gate_end;
          if (gate_end > line.row_fine_end[row]) line.row_fine_end[row] = gate_end;
          if (gate_end > line.fine_end_so_far) line.fine_end_so_far = gate_end;
        end
      end

      if (k == line.cfg.shots() - 1) begin
        line.fine_end = line.fine_end_so_far;
        void'(drive_q.pop_front());
      end
      return line;
    endfunction

    // Tap words of one row's last coarse shot, which must all come before
    // that row's zone load and before any tap of the next row
    function void tap(int c, int row, int addr, logic [WORD_W-1:0] data);
      if (addr >= CH_WORDS) begin
        fail($sformatf("channel %0d: tap address %0d", c, addr));
        return;
      end
      if (tap_count[c] != 0 && row != tap_row[c])
        fail($sformatf(
             "channel %0d: tap word %0d of row %0d after %0d words of row %0d with no zone load",
             c,
             addr,
             row,
             tap_count[c],
             tap_row[c]
             ));
      tap_row[c] = row;
      tap_count[c]++;
      tap_word[c][addr] = data;
      tap_seen[c][addr]++;
    endfunction

    function void zone_load(int c, int row, longint cycle, zone_set_t zones);
      clm_tb_line line;
      int expected_row;
      int p;
      int mismatches;
      zone_loads++;
      if (zone_q[c].size() == 0) begin
        fail($sformatf("cycle %0d: channel %0d zone load with no line", cycle, c));
        return;
      end
      line = zone_q[c].pop_front();
      expected_row = zone_row_q[c].pop_front();
      p = expected_row * NUM_CH + c;
      if (row != expected_row)
        fail($sformatf(
             "cycle %0d: line %0d channel %0d: zone load of row %0d, expected row %0d",
             cycle,
             line.index,
             c,
             row,
             expected_row
             ));
      if (tap_count[c] != 0 && tap_row[c] != expected_row)
        fail($sformatf(
             "line %0d channel %0d: taps of row %0d before the zone load of row %0d",
             line.index,
             c,
             tap_row[c],
             expected_row
             ));

      if (line.coarse_end[p] < 0) begin
        fail($sformatf(
             "cycle %0d: channel %0d row %0d zone load before its last coarse shot",
             cycle,
             c,
             expected_row
             ));
      end else begin
        line.zone_latency[p] = cycle - line.coarse_end[p];
        if (line.zone_latency[p] > zone_latency_max) zone_latency_max = line.zone_latency[p];
      end

      for (int z = 0; z < ZONES; z++) begin
        if (zones.valid[z] !== line.zone_valid[p][z])
          fail($sformatf(
               "line %0d row %0d channel %0d zone %0d: valid %0b, model %0b",
               line.index,
               expected_row,
               c,
               z,
               zones.valid[z],
               line.zone_valid[p][z]
               ));
        else if (line.zone_valid[p][z] && zones.base[z] !== BASE_W'(line.zone_base[p][z]))
          fail($sformatf(
               "line %0d row %0d channel %0d zone %0d: base %0d, model %0d",
               line.index,
               expected_row,
               c,
               z,
               $signed(
                   zones.base[z]
               ),
               line.zone_base[p][z]
               ));
      end

      mismatches = 0;
      for (int w = 0; w < CH_WORDS; w++) begin
        if (tap_seen[c][w] != 1) begin
          if (mismatches++ < 4)
            fail($sformatf(
                 "line %0d row %0d channel %0d: coarse word %0d passed the tap %0d times",
                 line.index,
                 expected_row,
                 c,
                 w,
                 tap_seen[c][w]
                 ));
        end else if (tap_word[c][w] !== line.chist[p][w]) begin
          if (mismatches++ < 4)
            fail($sformatf(
                 "line %0d row %0d channel %0d: coarse word %0d is %016h, model %016h",
                 line.index,
                 expected_row,
                 c,
                 w,
                 tap_word[c][w],
                 line.chist[p][w]
                 ));
        end
        tap_seen[c][w] = 0;
      end
      tap_count[c] = 0;
    endfunction

    function void fine_ready(int c, longint cycle, fine_info_t info);
      clm_tb_line line;
      int row;
      int p;
      if (fine_q[c].size() == 0) begin
        fail($sformatf("cycle %0d: channel %0d fine ready with no line", cycle, c));
        return;
      end
      line = fine_q[c].pop_front();
      row = fine_row_q[c].pop_front();
      p = row * NUM_CH + c;
      fine_line[c] = line;
      fine_row[c] = row;
      if (line.pixel_fine_end[p] >= 0) line.fine_latency[p] = cycle - line.pixel_fine_end[p];
      for (int z = 0; z < ZONES; z++)
      for (int i = 0; i < ZONE_BINS; i++) fine_read_seen[c][z][i] = 0;
      if (info.parity !== 1'(line.parity) || info.flash !== 1'(line.cfg.flash) ||
          info.row !== ROW_W'(row))
        fail($sformatf(
             "line %0d channel %0d: fine buffer of flash %0b row %0d parity %0b, expected %0b %0d %0d",
             line.index,
             c,
             info.flash,
             info.row,
             info.parity,
             line.cfg.flash,
             row,
             line.parity
             ));
      for (int z = 0; z < ZONES; z++) begin
        if (info.zones.valid[z] !== line.zone_valid[p][z])
          fail($sformatf(
               "line %0d row %0d channel %0d zone %0d: fine info valid %0b, model %0b",
               line.index,
               row,
               c,
               z,
               info.zones.valid[z],
               line.zone_valid[p][z]
               ));
        if (!line.zone_valid[p][z]) continue;
        if (info.zones.base[z] !== BASE_W'(line.zone_base[p][z]))
          fail($sformatf(
               "line %0d row %0d channel %0d zone %0d: fine info base %0d, model %0d",
               line.index,
               row,
               c,
               z,
               $signed(
                   info.zones.base[z]
               ),
               line.zone_base[p][z]
               ));
        if (info.guard_sum[z] !== BIN_W'(line.guard[p][z]))
          fail($sformatf(
               "line %0d row %0d channel %0d zone %0d: guard sum %0d, model %0d",
               line.index,
               row,
               c,
               z,
               info.guard_sum[z],
               line.guard[p][z]
               ));
      end
    endfunction

    function void fine_read(int c, int zone, int index, logic [LANE_BINS-1:0][BIN_W-1:0] data);
      clm_tb_line line;
      int p;
      line = fine_line[c];
      if (line == null || zone >= ZONES) return;
      p = fine_row[c] * NUM_CH + c;
      if (!line.zone_valid[p][zone]) return;
      for (int k = 0; k < LANE_BINS; k++) begin
        if (index + k >= ZONE_BINS) continue;
        fine_read_seen[c][zone][index+k] = 1;
        if (data[k] !== BIN_W'(line.fhist[p][zone][index+k]))
          fail($sformatf(
               "line %0d row %0d channel %0d zone %0d: fine bin %0d is %0d, model %0d",
               line.index,
               fine_row[c],
               c,
               zone,
               index + k,
               data[k],
               line.fhist[p][zone][index+k]
               ));
      end
    endfunction

    function void fine_done(int c, longint cycle);
      clm_tb_line line;
      int p;
      line = fine_line[c];
      if (line == null) begin
        fail($sformatf("cycle %0d: channel %0d fine done while not ready", cycle, c));
        return;
      end
      p = fine_row[c] * NUM_CH + c;
      for (int z = 0; z < ZONES; z++) begin
        int missing;
        if (!line.zone_valid[p][z]) continue;
        missing = 0;
        for (int i = GUARD_BINS; i < ZONE_BINS; i++) if (!fine_read_seen[c][z][i]) missing++;
        if (missing != 0)
          fail($sformatf(
               "line %0d row %0d channel %0d zone %0d: %0d data bins never read on port A",
               line.index,
               fine_row[c],
               c,
               z,
               missing
               ));
      end
      fine_checks++;
      fine_line[c] = null;
    endfunction

    // Records leave in pixel order: row, channel, echo
    int tuser_marked  = 0;
    // Marked beats of BL_MODE 2 lines, which leave with VALID cleared
    int tuser_cleared = 0;

    function void beat(longint cycle, logic [BEAT_W-1:0] data, logic last, logic tuser);
      clm_tb_line line;
      logic [BEAT_W-1:0] expected;
      bit expected_tuser;
      beat_t seen;
      bit line_end;
      int row;
      int chan;
      int echo;
      beats_seen++;
      if (beat_q.size() == 0) begin
        fail($sformatf("cycle %0d: unexpected beat %s", cycle, beat_text(data)));
        return;
      end
      expected = beat_q.pop_front();
      expected_tuser = tuser_q.pop_front();
      line = beat_line_q.pop_front();
      line_end = beat_index == line.cfg.line_beats() - 1;
      seen = beat_t'(data);
      row = beat_index / LINE_BEATS;
      chan = (beat_index / ZONES) % NUM_CH;
      echo = beat_index % ZONES;
      if (seen.row !== ROW_W'(row) || seen.chan !== 5'(chan) || seen.echo !== 2'(echo))
        fail($sformatf(
             "line %0d beat %0d is %s, expected row %0d channel %0d echo %0d",
             line.index,
             beat_index,
             beat_text(
                 data
             ),
             row,
             chan,
             echo
             ));
      else if (data !== expected)
        fail($sformatf(
             "line %0d beat %0d: %s, model %s",
             line.index,
             beat_index,
             beat_text(
                 data
             ),
             beat_text(
                 expected
             )
             ));
      if (last !== line_end)
        fail($sformatf("line %0d beat %0d: tlast %0b", line.index, beat_index, last));
      if (line.cfg.bl_mode == 0 && tuser !== 1'b0)
        fail($sformatf(
             "line %0d beat %0d: tuser %b in a line ranged with BL_MODE 0",
             line.index,
             beat_index,
             tuser
             ));
      else if (tuser !== expected_tuser)
        fail($sformatf(
             "line %0d beat %0d: tuser %b, model %0b (BL_MODE %0d), beat %s",
             line.index,
             beat_index,
             tuser,
             expected_tuser,
             line.cfg.bl_mode,
             beat_text(
                 data
             )
             ));
      if (tuser === 1'b1) tuser_marked++;
      if (tuser === 1'b1 && line.cfg.bl_mode == 2) tuser_cleared++;
      if (beat_index % ZONES == ZONES - 1) returned++;
      if (line_end) begin
        lines_done++;
        lines_since_reset++;
        line_end_cycle = cycle;
        if (line.fine_end >= 0) line.record_latency = cycle - line.fine_end;
        if (ready_always) begin
          if (line.fine_end < 0)
            fail($sformatf("line %0d: last beat before its last shot", line.index));
          else if (line.record_latency > record_latency_max)
            record_latency_max = line.record_latency;
        end
      end
      beat_index = line_end ? 0 : beat_index + 1;
    endfunction

    function bit idle();
      if (drive_q.size() != 0 || beat_q.size() != 0) return 0;
      foreach (zone_q[c])
      if (zone_q[c].size() != 0 || fine_q[c].size() != 0 || fine_line[c] != null) return 0;
      return 1;
    endfunction

    function void final_check();
      if (drive_q.size() != 0) fail($sformatf("%0d lines never fired", drive_q.size()));
      if (beat_q.size() != 0) fail($sformatf("%0d expected beats never arrived", beat_q.size()));
      if (tuser_q.size() != beat_q.size())
        fail("testbench: tuser queue out of step with the beats");
      foreach (zone_q[c]) begin
        if (zone_q[c].size() != 0)
          fail($sformatf("channel %0d: %0d zone loads missing", c, zone_q[c].size()));
        if (fine_q[c].size() != 0)
          fail($sformatf("channel %0d: %0d fine buffers missing", c, fine_q[c].size()));
        if (fine_line[c] != null) fail($sformatf("channel %0d: fine buffer never done", c));
      end
    endfunction
  endclass

  clm_tb_sb sb = new();

endpackage
