// Lines, the reference model run and the scoreboard
package clm_tb_sb_pkg;
  import clm_pkg::*;
  import clm_tb_cfg_pkg::*;
  import clm_tb_spad_pkg::*;

  localparam int ZONE_LIMIT = 160;
  localparam int RECORD_LIMIT = 640;

  class clm_tb_shot;
    int hits[$];
  endclass

  class clm_tb_line;
    int index;
    clm_tb_cfg cfg;
    clm_tb_shot shots[$];
    int next_shot = 0;
    int parity = 0;
    longint coarse_end[NUM_CH];
    longint fine_end = -1;

    // Expected results
    int zone_valid[NUM_CH];
    int zone_base[NUM_CH][ZONES];
    logic [WORD_W-1:0] chist[NUM_CH][CH_WORDS];
    int guard[NUM_CH][ZONES];
    int fhist[NUM_CH][ZONES][ZONE_BINS];
    logic [BEAT_W-1:0] beats[$];
    longint singles[NUM_CH];
    longint accepts[NUM_CH];

    function new(int index, clm_tb_cfg cfg);
      this.index = index;
      this.cfg   = cfg.copy();
      foreach (coarse_end[c]) coarse_end[c] = -1;
      foreach (chist[c, w]) chist[c][w] = '0;
      foreach (fhist[c, z, i]) fhist[c][z][i] = 0;
      foreach (guard[c, z]) guard[c][z] = 0;
      foreach (singles[c]) begin
        singles[c] = -1;
        accepts[c] = -1;
      end
    endfunction

    function void draw(clm_tb_spad_model spad);
      for (int k = 0; k < cfg.kc + cfg.kf; k++) begin
        clm_tb_shot shot;
        shot = new();
        for (int c = 0; c < NUM_CH; c++) spad.draw(c, cfg.t0[c], k < cfg.kc, shot.hits);
        shots.push_back(shot);
      end
    endfunction

    function int hit_count();
      hit_count = 0;
      foreach (shots[k]) hit_count += shots[k].hits.size();
    endfunction

    function bit write_events(string path);
      int fd;
      fd = $fopen(path, "w");
      if (fd == 0) return 0;
      $fdisplay(fd, "# line %0d", index);
      $fdisplay(fd, "cfg num_ch %0d", NUM_CH);
      $fdisplay(fd, "cfg spads %0d", SPADS);
      $fdisplay(fd, "cfg win_max %0d", WIN_MAX);
      $fdisplay(fd, "cfg zones %0d", ZONES);
      $fdisplay(fd, "cfg kc %0d", cfg.kc);
      $fdisplay(fd, "cfg kf %0d", cfg.kf);
      $fdisplay(fd, "cfg period %0d", cfg.period);
      $fdisplay(fd, "cfg n %0d", cfg.coinc_n);
      $fdisplay(fd, "cfg window %0d", cfg.window);
      $fdisplay(fd, "cfg holdoff %0d", cfg.holdoff);
      $fdisplay(fd, "cfg blank %0d", cfg.blank);
      $fdisplay(fd, "cfg boxcar %0d", cfg.boxcar);
      $fdisplay(fd, "cfg cfar_k %0d", cfg.cfar_k);
      $fdisplay(fd, "cfg min_sep %0d", cfg.min_sep);
      for (int c = 0; c < NUM_CH; c++)
      $fdisplay(fd, "ch %0d %0h %0d %0d", c, cfg.mask[c], cfg.t0[c], cfg.cal[c]);
      foreach (cfg.walk[i]) $fdisplay(fd, "walk %0d %0d", i, cfg.walk[i]);
      foreach (shots[k]) begin
        $fdisplay(fd, "shot %0d", k);
        foreach (shots[k].hits[i])
        $fdisplay(
            fd,
            "hit %0d %0d %0d",
            hit_chan(
                shots[k].hits[i]
            ),
            hit_spad(
                shots[k].hits[i]
            ),
            hit_offset(
                shots[k].hits[i]
            )
        );
      end
      $fclose(fd);
      return 1;
    endfunction

    // Returns an empty string or the reason the file was rejected
    function string read_expected(string path);
      int fd;
      string text;
      string kind;
      int lines;
      fd = $fopen(path, "r");
      if (fd == 0) return {"cannot open ", path};
      lines = 0;
      while ($fgets(
          text, fd
      ) > 0) begin
        int c, z, i, value;
        int b[3];
        logic [63:0] word;
        if (text.len() <= 1) continue;
        if ($sscanf(text, "%s", kind) != 1) continue;
        lines++;
        if (kind == "zone") begin
          if ($sscanf(text, "zone %d %h %d %d %d", c, value, b[0], b[1], b[2]) < 2 + ZONES)
            return {"bad line: ", text};
          zone_valid[c] = value;
          for (int zz = 0; zz < ZONES; zz++) zone_base[c][zz] = b[zz];
        end else if (kind == "chist") begin
          if ($sscanf(text, "chist %d %d %h", c, i, word) != 3) return {"bad line: ", text};
          chist[c][i] = word;
        end else if (kind == "guard") begin
          if ($sscanf(text, "guard %d %d %d", c, z, value) != 3) return {"bad line: ", text};
          guard[c][z] = value;
        end else if (kind == "fhist") begin
          if ($sscanf(text, "fhist %d %d %d %d", c, z, i, value) != 4) return {"bad line: ", text};
          fhist[c][z][i] = value;
        end else if (kind == "singles" || kind == "accepts") begin
          longint count;
          if ($sscanf(text, "%s %d %d", kind, c, count) != 3 || c < 0 || c >= NUM_CH)
            return {"bad line: ", text};
          if (kind == "singles") singles[c] = count;
          else accepts[c] = count;
        end else if (kind == "beat") begin
          if ($sscanf(text, "beat %h", word) != 1) return {"bad line: ", text};
          beats.push_back(word);
        end else if (kind != "range_float") begin
          return {"unknown line: ", text};
        end
      end
      $fclose(fd);
      if (beats.size() != LINE_BEATS)
        return $sformatf("%0d beats, expected %0d", beats.size(), LINE_BEATS);
      foreach (singles[c])
      if (singles[c] < 0 || accepts[c] < 0) return $sformatf("no counts for channel %0d", c);
      return "";
    endfunction

    function int valid_echoes(int chan);
      valid_echoes = 0;
      for (int z = 0; z < ZONES; z++) if (beats[chan*ZONES+z][56]) valid_echoes++;
    endfunction
  endclass

  class clm_tb_sb;
    string dir = "build/toptb/run";
    int errors = 0;
    string first_error = "";
    int lines_made = 0;

    clm_tb_line drive_q[$];
    clm_tb_line zone_q[NUM_CH][$];
    clm_tb_line fine_q[NUM_CH][$];
    clm_tb_line beat_line_q[$];
    logic [BEAT_W-1:0] beat_q[$];
    int beat_index = 0;
    int started = 0;
    int reserved = 0;
    int returned = 0;

    // Coarse taps and fine reads in progress
    logic [WORD_W-1:0] tap_word[NUM_CH][CH_WORDS];
    int tap_seen[NUM_CH][CH_WORDS];
    clm_tb_line fine_line[NUM_CH];
    bit fine_read_seen[NUM_CH][ZONES][ZONE_BINS];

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
        fine_q[c].delete();
        fine_line[c] = null;
        for (int w = 0; w < CH_WORDS; w++) tap_seen[c][w] = 0;
      end
      beat_q.delete();
      beat_line_q.delete();
      beat_index = 0;
      started = 0;
      reserved = 0;
      returned = 0;
      lines_since_reset = 0;
      counters_clear();
    endfunction

    function void counters_clear();
      foreach (singles_total[c]) begin
        singles_total[c] = 0;
        accepts_total[c] = 0;
      end
    endfunction

    // Draw a line, run the model on it and queue it for driving
    function void make_line(clm_tb_cfg cfg, clm_tb_spad_model spad);
      clm_tb_line line;
      string events;
      string expected;
      string reason;
      int status;
      line = new(lines_made, cfg);
      line.draw(spad);
      events   = $sformatf("%s/line%0d.evt", dir, lines_made);
      expected = $sformatf("%s/line%0d.exp", dir, lines_made);
      if (!line.write_events(events)) $fatal(1, "cannot write %s", events);
      status = $system($sformatf("python3 dv/model/clm_model.py %s %s", events, expected));
      if (status != 0) $fatal(1, "reference model failed on %s", events);
      reason = line.read_expected(expected);
      if (reason != "") $fatal(1, "%s: %s", expected, reason);
      $display("line %0d: %0d hits, model done", lines_made, line.hit_count());
      lines_made++;
      drive_q.push_back(line);
    endfunction

    // A fire of the laser, returns the line and the shot index
    function clm_tb_line take_shot(longint cycle, int phase, output int k);
      clm_tb_line line;
      longint pulse;
      shots++;
      if (drive_q.size() == 0) begin
        fail($sformatf("cycle %0d: laser fired with no line queued", cycle));
        k = -1;
        return null;
      end
      line = drive_q[0];
      k = line.next_shot++;
      pulse = 8 * cycle + phase;

      if (k == 0) begin
        if (reserved - returned + NUM_CH > 2 * NUM_CH)
          fail($sformatf(
               "cycle %0d: line started with %0d records outstanding", cycle, reserved - returned));
        reserved += NUM_CH;
        line.parity = started % 2;
        started++;
        for (int c = 0; c < NUM_CH; c++) begin
          singles_total[c] += line.singles[c];
          accepts_total[c] += line.accepts[c];
        end
        if (observe)
          for (int c = 0; c < NUM_CH; c++) begin
            zone_q[c].push_back(line);
            fine_q[c].push_back(line);
          end
        foreach (line.beats[i]) begin
          beat_q.push_back(line.beats[i]);
          beat_line_q.push_back(line);
        end
      end

      if (k == line.cfg.kc - 1)
        for (int c = 0; c < NUM_CH; c++)
        line.coarse_end[c] = (pulse + line.cfg.t0[c] + GATE_BINS - 1) >> 3;

      if (k == line.cfg.kc + line.cfg.kf - 1) begin
        for (int c = 0; c < NUM_CH; c++) begin
          longint gate_end;
          gate_end = (pulse + line.cfg.t0[c] + GATE_BINS - 1) >> 3;
          if (gate_end > line.fine_end) line.fine_end = gate_end;
        end
        void'(drive_q.pop_front());
      end
      return line;
    endfunction

    function void tap(int c, int addr, logic [WORD_W-1:0] data);
      if (addr >= CH_WORDS) begin
        fail($sformatf("channel %0d: tap address %0d", c, addr));
        return;
      end
      tap_word[c][addr] = data;
      tap_seen[c][addr]++;
    endfunction

    function void zone_load(int c, longint cycle, zone_set_t zones);
      clm_tb_line line;
      int mismatches;
      zone_loads++;
      if (zone_q[c].size() == 0) begin
        fail($sformatf("cycle %0d: channel %0d zone load with no line", cycle, c));
        return;
      end
      line = zone_q[c].pop_front();

      if (line.coarse_end[c] < 0) begin
        fail($sformatf("cycle %0d: channel %0d zone load before the last coarse shot", cycle, c));
      end else if (cycle - line.coarse_end[c] > zone_latency_max) begin
        zone_latency_max = cycle - line.coarse_end[c];
      end

      for (int z = 0; z < ZONES; z++) begin
        if (zones.valid[z] !== line.zone_valid[c][z])
          fail($sformatf(
               "line %0d channel %0d zone %0d: valid %0b, model %0b",
               line.index,
               c,
               z,
               zones.valid[z],
               line.zone_valid[c][z]
               ));
        else if (line.zone_valid[c][z] && zones.base[z] !== BASE_W'(line.zone_base[c][z]))
          fail($sformatf(
               "line %0d channel %0d zone %0d: base %0d, model %0d",
               line.index,
               c,
               z,
               $signed(
                   zones.base[z]
               ),
               line.zone_base[c][z]
               ));
      end

      mismatches = 0;
      for (int w = 0; w < CH_WORDS; w++) begin
        if (tap_seen[c][w] != 1) begin
          if (mismatches++ < 4)
            fail($sformatf(
                 "line %0d channel %0d: coarse word %0d passed the tap %0d times",
                 line.index,
                 c,
                 w,
                 tap_seen[c][w]
                 ));
        end else if (tap_word[c][w] !== line.chist[c][w]) begin
          if (mismatches++ < 4)
            fail($sformatf(
                 "line %0d channel %0d: coarse word %0d is %016h, model %016h",
                 line.index,
                 c,
                 w,
                 tap_word[c][w],
                 line.chist[c][w]
                 ));
        end
        tap_seen[c][w] = 0;
      end
    endfunction

    function void fine_ready(int c, longint cycle, fine_info_t info);
      clm_tb_line line;
      if (fine_q[c].size() == 0) begin
        fail($sformatf("cycle %0d: channel %0d fine ready with no line", cycle, c));
        return;
      end
      line = fine_q[c].pop_front();
      fine_line[c] = line;
      for (int z = 0; z < ZONES; z++)
      for (int i = 0; i < ZONE_BINS; i++) fine_read_seen[c][z][i] = 0;
      if (info.parity !== 1'(line.parity))
        fail($sformatf(
             "line %0d channel %0d: fine parity %0b, expected %0d",
             line.index,
             c,
             info.parity,
             line.parity
             ));
      for (int z = 0; z < ZONES; z++) begin
        if (info.zones.valid[z] !== line.zone_valid[c][z])
          fail($sformatf(
               "line %0d channel %0d zone %0d: fine info valid %0b, model %0b",
               line.index,
               c,
               z,
               info.zones.valid[z],
               line.zone_valid[c][z]
               ));
        if (!line.zone_valid[c][z]) continue;
        if (info.zones.base[z] !== BASE_W'(line.zone_base[c][z]))
          fail($sformatf(
               "line %0d channel %0d zone %0d: fine info base %0d, model %0d",
               line.index,
               c,
               z,
               $signed(
                   info.zones.base[z]
               ),
               line.zone_base[c][z]
               ));
        if (info.guard_sum[z] !== BIN_W'(line.guard[c][z]))
          fail($sformatf(
               "line %0d channel %0d zone %0d: guard sum %0d, model %0d",
               line.index,
               c,
               z,
               info.guard_sum[z],
               line.guard[c][z]
               ));
      end
    endfunction

    function void fine_read(int c, int zone, int index, logic [LANE_BINS-1:0][BIN_W-1:0] data);
      clm_tb_line line;
      line = fine_line[c];
      if (line == null || zone >= ZONES) return;
      if (!line.zone_valid[c][zone]) return;
      for (int k = 0; k < LANE_BINS; k++) begin
        if (index + k >= ZONE_BINS) continue;
        fine_read_seen[c][zone][index+k] = 1;
        if (data[k] !== BIN_W'(line.fhist[c][zone][index+k]))
          fail($sformatf(
               "line %0d channel %0d zone %0d: fine bin %0d is %0d, model %0d",
               line.index,
               c,
               zone,
               index + k,
               data[k],
               line.fhist[c][zone][index+k]
               ));
      end
    endfunction

    function void fine_done(int c, longint cycle);
      clm_tb_line line;
      line = fine_line[c];
      if (line == null) begin
        fail($sformatf("cycle %0d: channel %0d fine done while not ready", cycle, c));
        return;
      end
      for (int z = 0; z < ZONES; z++) begin
        int missing;
        if (!line.zone_valid[c][z]) continue;
        missing = 0;
        for (int i = GUARD_BINS; i < ZONE_BINS; i++) if (!fine_read_seen[c][z][i]) missing++;
        if (missing != 0)
          fail($sformatf(
               "line %0d channel %0d zone %0d: %0d data bins never read on port A",
               line.index,
               c,
               z,
               missing
               ));
      end
      fine_checks++;
      fine_line[c] = null;
    endfunction

    function void beat(longint cycle, logic [BEAT_W-1:0] data, logic last);
      clm_tb_line line;
      logic [BEAT_W-1:0] expected;
      bit line_end;
      beats_seen++;
      if (beat_q.size() == 0) begin
        fail($sformatf("cycle %0d: unexpected beat %016h", cycle, data));
        return;
      end
      expected = beat_q.pop_front();
      line = beat_line_q.pop_front();
      line_end = beat_index == LINE_BEATS - 1;
      if (data !== expected)
        fail($sformatf(
             "line %0d beat %0d: %016h, model %016h", line.index, beat_index, data, expected));
      if (last !== line_end)
        fail($sformatf("line %0d beat %0d: tlast %0b", line.index, beat_index, last));
      if (beat_index % ZONES == ZONES - 1) returned++;
      if (line_end) begin
        lines_done++;
        lines_since_reset++;
        line_end_cycle = cycle;
        if (ready_always) begin
          if (line.fine_end < 0)
            fail($sformatf("line %0d: last beat before its last shot", line.index));
          else if (cycle - line.fine_end > record_latency_max)
            record_latency_max = cycle - line.fine_end;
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
