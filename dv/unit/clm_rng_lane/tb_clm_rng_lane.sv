// Ranging lanes against the fixed-point and double-precision models
module tb_clm_rng_lane;
  import clm_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;
  localparam int unsigned STAGGER_MAX = 300;
  localparam int unsigned LINE_TIMEOUT = 20_000;
  // Flash lines after the vector lines, with the last vector line's settings
  // and a histogram and calibration of its own for each pixel
  localparam int unsigned FLASH_LINES = (ROWS > 1) ? 4 : 0;
  // Below this many counted flash pixels the flash figure is only printed
  localparam int FLASH_MIN = 200;

  logic                                               clk;
  logic                                               rst_n;
  int                                                 cycle;

  cfg_t                                               cfg;
  walk_t                                              walk;
  ch_cfg_t    [  ROWS-1:0][    NUM_CH-1:0]            pix_cfg;
  logic       [NUM_CH-1:0]                            ready;
  logic       [NUM_CH-1:0]                            ready_set;
  fine_info_t [NUM_CH-1:0]                            info;
  logic       [NUM_CH-1:0]                            done;
  logic       [NUM_CH-1:0][    ZONE_W-1:0]            rd_zone;
  logic       [NUM_CH-1:0][ZONE_IDX_W-1:0]            rd_idx_a;
  logic       [NUM_CH-1:0][ZONE_IDX_W-1:0]            rd_idx_b;
  logic       [NUM_CH-1:0][ LANE_BINS-1:0][BIN_W-1:0] rd_bins_a;
  logic       [NUM_CH-1:0][ LANE_BINS-1:0][BIN_W-1:0] rd_bins_b;
  logic       [ LANES-1:0]                            res_valid;
  lane_res_t  [ LANES-1:0]                            res;
  logic                                               busy;

  clm_rng u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_walk     (walk),
      .i_pix_cfg  (pix_cfg),
      .i_ready    (ready),
      .i_info     (info),
      .o_done     (done),
      .o_rd_zone  (rd_zone),
      .o_rd_idx_a (rd_idx_a),
      .o_rd_idx_b (rd_idx_b),
      .i_rd_bins_a(rd_bins_a),
      .i_rd_bins_b(rd_bins_b),
      .o_res_valid(res_valid),
      .o_res      (res)
  );

  // Lane activity, from the issue state and the zones in flight of each stage A
  logic [LANES-1:0] lane_busy;

  for (genvar l = 0; l < LANES; l++) begin : g_busy
    if (l < NUM_CH) begin : g_used
      assign lane_busy[l] = u_dut.g_lane[l].g_used.u_lane.u_stage_a.run_r ||
          (u_dut.g_lane[l].g_used.u_lane.u_stage_a.inflight_r != '0);
    end else begin : g_empty
      assign lane_busy[l] = 1'b0;
    end
  end

  assign busy = |lane_busy;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  // Behavioural fine histograms: registered reads, release on done. In a
  // flash line each channel holds one buffer per row and presents the
  // oldest ready one, and the next one shows in the cycle after a release.
  logic       [BIN_W-1:0] hist          [  ROWS] [NUM_CH] [    ZONES] [ZONE_BINS];
  bit                     seen          [NUM_CH] [ ZONES] [ZONE_BINS];
  int                     done_count    [NUM_CH];
  int                     row_done_count[NUM_CH] [  ROWS];
  fine_info_t             line_info     [  ROWS] [NUM_CH];
  bit                     flash_line;
  logic       [ ROWS-1:0] row_set       [NUM_CH];
  logic       [ ROWS-1:0] row_pend      [NUM_CH];
  int                     row_shown     [NUM_CH];

  function automatic logic [BIN_W-1:0] bin_at(int row, int ch, int zone, int idx);
    if (zone >= ZONES || idx >= ZONE_BINS) return '0;
    return hist[row][ch][zone][idx];
  endfunction

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      int row;
      // The row shown in the cycle of the read, before any release below
      row = flash_line ? row_shown[c] : 0;
      for (int j = 0; j < LANE_BINS; j++) begin
        rd_bins_a[c][j] <= bin_at(row, c, int'(rd_zone[c]), int'(rd_idx_a[c]) + j);
        rd_bins_b[c][j] <= bin_at(row, c, int'(rd_zone[c]), int'(rd_idx_b[c]) + j);
        if (ready[c] && rd_zone[c] < ZONES && int'(rd_idx_a[c]) + j < ZONE_BINS) begin
          seen[c][rd_zone[c]][int'(rd_idx_a[c])+j] = 1'b1;
        end
      end
      if (!rst_n) begin
        ready[c] <= 1'b0;
        info[c]  <= '0;
      end else if (!flash_line) begin
        info[c] <= line_info[0][c];
        if (ready_set[c]) begin
          ready[c] <= 1'b1;
        end else if (done[c]) begin
          ready[c] <= 1'b0;
        end
      end else begin
        logic [ROWS-1:0] pend;
        pend = row_pend[c];
        if (done[c] && ready[c]) begin
          pend[row_shown[c]] = 1'b0;
          row_done_count[c][row_shown[c]]++;
        end
        pend = pend | row_set[c];
        row_pend[c] = pend;
        ready[c] <= (pend != '0);
        for (int r = ROWS - 1; r >= 0; r--) begin
          if (pend[r]) row_shown[c] = r;
        end
        info[c]       <= line_info[row_shown[c]][c];
        info[c].flash <= 1'b1;
        info[c].row   <= ROW_W'(row_shown[c]);
      end
      if (rst_n && done[c]) begin
        done_count[c] = done_count[c] + 1;
        if (!ready[c]) $error("done for channel %0d without a ready buffer", c);
      end
    end
  end

  // Expected echoes of the current line, by row (row 0 in line mode)
  int exp_valid[ROWS][NUM_CH][ZONES];
  int exp_sat[ROWS][NUM_CH][ZONES];
  int exp_range[ROWS][NUM_CH][ZONES];
  int exp_inten[ROWS][NUM_CH][ZONES];
  int exp_width[ROWS][NUM_CH][ZONES];
  int exp_conf[ROWS][NUM_CH][ZONES];
  int exp_counted[ROWS][NUM_CH][ZONES];
  int exp_fvalid[ROWS][NUM_CH][ZONES];
  int exp_float[ROWS][NUM_CH][ZONES];
  int exp_tag[ROWS][NUM_CH][ZONES];
  int zone_base[ROWS][NUM_CH][ZONES];
  bit zone_valid[ROWS][NUM_CH][ZONES];
  bit line_parity;
  bit line_stagger;
  int line_rows;
  int line_start;
  int line_last_res;

  int lane_ch[LANES];
  int lane_row[LANES];
  int lane_zone[LANES];
  int lane_last_cycle[LANES];
  int lane_last_ch[LANES];
  int lane_last_row[LANES];
  bit lane_last_valid[LANES];
  int received;

  int errors;

  // A fault that fails a check in every cycle would fill the disk
  localparam int ERROR_LIMIT = 10;

  always @(errors)
    if (errors >= ERROR_LIMIT)
      $fatal(1, "TEST FAILED: stopped after %0d errors", errors);

  int counted;
  int hits;
  int flash_counted;
  int flash_hits;
  int review_seen;
  int spacing_min;
  int spacing_max;
  int switch_max;
  int latency_max;

  function automatic int sext(logic [RANGE_W-1:0] value);
    return int'(signed'({{(32 - RANGE_W) {value[RANGE_W-1]}}, value}));
  endfunction

  task automatic check_result(int lane, lane_res_t r);
    int ch;
    int z;
    int row;
    int diff;
    int range_value;
    int range_expected;
    ch  = lane_ch[lane];
    z   = lane_zone[lane];
    row = lane_row[lane];
    if (row >= line_rows) begin
      $error("lane %0d: result beyond the last row", lane);
      errors++;
      return;
    end
    if (int'(r.chan) != ch || int'(r.echo) != z || r.parity != line_parity ||
        int'(r.row) != row || r.flash != flash_line) begin
      $error(
          "lane %0d: got row %0d chan %0d echo %0d parity %0d flash %0d, expected %0d %0d %0d %0d %0d",
          lane, r.row, r.chan, r.echo, r.parity, r.flash, row, ch, z, line_parity, flash_line);
      errors++;
    end
    range_value = sext(r.range);
    range_expected = exp_range[row][ch][z];
    if (int'(r.valid) != exp_valid[row][ch][z] || int'(r.saturated) != exp_sat[row][ch][z] ||
        range_value != range_expected || int'(r.intensity) != exp_inten[row][ch][z] ||
        int'(r.width) != exp_width[row][ch][z] || int'(r.conf) != exp_conf[row][ch][z]) begin
      $error(
          "row %0d ch %0d zone %0d: got valid %0d sat %0d range %0d inten %0d width %0d conf %0d, model %0d %0d %0d %0d %0d %0d",
          row, ch, z, r.valid, r.saturated, range_value, r.intensity, r.width, r.conf,
          exp_valid[row][ch][z], exp_sat[row][ch][z], range_expected, exp_inten[row][ch][z],
          exp_width[row][ch][z], exp_conf[row][ch][z]);
      errors++;
    end

    // Accuracy against the double-precision model
    if (exp_counted[row][ch][z] != 0) begin
      counted++;
      if (flash_line) flash_counted++;
      diff = range_value * 16 - exp_float[row][ch][z];
      if (r.valid && exp_fvalid[row][ch][z] != 0 && diff <= 256 && diff >= -256) begin
        hits++;
        if (flash_line) flash_hits++;
      end else begin
        $display(
            "MISS flash %0d row %0d ch %0d zone %0d base %0d: range %0d/256, double model %0d/4096 (valid %0d)",
            flash_line, row, ch, z, zone_base[row][ch][z], range_value, exp_float[row][ch][z],
            exp_fvalid[row][ch][z]);
      end
    end

    // Review case: the range stays within two bins of data bin 32
    if (exp_tag[row][ch][z] == 1) begin
      review_seen++;
      diff = range_value - ((zone_base[row][ch][z] + GUARD_BINS + 32) <<< RANGE_FRAC);
      if (!r.valid || diff > 512 || diff < -512) begin
        $error("review case: range %0d/256 not near data bin 32 of base %0d", range_value,
               zone_base[row][ch][z]);
        errors++;
      end
    end

    // Zone rate
    if (zone_valid[row][ch][z] && lane_last_valid[lane]) begin
      diff = cycle - lane_last_cycle[lane];
      if (lane_last_ch[lane] == ch && lane_last_row[lane] == row) begin
        if (diff < spacing_min) spacing_min = diff;
        if (diff > spacing_max) spacing_max = diff;
      end else if (!line_stagger && diff > switch_max) begin
        switch_max = diff;
      end
    end
    lane_last_valid[lane] = zone_valid[row][ch][z];
    lane_last_cycle[lane] = cycle;
    lane_last_ch[lane]    = ch;
    lane_last_row[lane]   = row;

    if (z == ZONES - 1) begin
      lane_ch[lane]   = ch + LANES;
      lane_zone[lane] = 0;
      if (lane_ch[lane] >= NUM_CH) begin
        lane_ch[lane]  = lane;
        lane_row[lane] = row + 1;
      end
    end else begin
      lane_zone[lane] = z + 1;
    end
    received++;
    line_last_res = cycle;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (res_valid[l]) check_result(l, res[l]);
      end
    end
  end

  // Stimulus
  int fd;
  int num_lines;
  int n;
  int file_ch;
  int file_zones;
  int lat_limit;
  int stagger_at[NUM_CH];
  logic [NUM_CH-1:0] stagger_ready;
  int unsigned cal_draw;
  string path;
  string dir;

  function automatic int read_int();
    int value;
    int got;
    got = $fscanf(fd, "%d", value);
    if (got != 1) $fatal(1, "TEST FAILED: vector file ended early");
    return value;
  endfunction

  task automatic read_expected(int row, int c, int z);
    exp_valid[row][c][z]   = read_int();
    exp_sat[row][c][z]     = read_int();
    exp_range[row][c][z]   = read_int();
    exp_inten[row][c][z]   = read_int();
    exp_width[row][c][z]   = read_int();
    exp_conf[row][c][z]    = read_int();
    exp_counted[row][c][z] = read_int();
    exp_fvalid[row][c][z]  = read_int();
    exp_float[row][c][z]   = read_int();
    exp_tag[row][c][z]     = read_int();
  endtask

  task automatic read_channel(int row, int c);
    int valid_bits;
    pix_cfg[row][c].cal = CAL_W'(read_int());
    valid_bits = read_int();
    line_info[row][c].parity = line_parity;
    line_info[row][c].zones.valid = ZONES'(valid_bits);
    for (int z = 0; z < ZONES; z++) begin
      zone_valid[row][c][z] = valid_bits[z];
      zone_base[row][c][z] = read_int();
      line_info[row][c].zones.base[z] = BASE_W'(zone_base[row][c][z]);
      line_info[row][c].guard_sum[z] = BIN_W'(read_int());
      read_expected(row, c, z);
      n = read_int();
      for (int i = 0; i < ZONE_BINS; i++) begin
        hist[row][c][z][i] = BIN_W'(read_int());
        seen[c][z][i] = 1'b0;
      end
    end
  endtask

  initial begin
    errors = 0;
    counted = 0;
    hits = 0;
    flash_counted = 0;
    flash_hits = 0;
    review_seen = 0;
    spacing_min = 1 << 30;
    spacing_max = 0;
    switch_max = 0;
    latency_max = 0;
    line_parity = 1'b0;
    line_rows = 1;
    flash_line = 1'b0;
    cycle = 0;
    rst_n = 1'b0;
    ready_set = '0;
    cfg = '0;
    walk = '0;
    pix_cfg = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < ROWS; r++) line_info[r][c] = '0;
      row_set[c]   = '0;
      row_pend[c]  = '0;
      row_shown[c] = 0;
    end
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("lat_limit=%d", lat_limit)) lat_limit = 600;
    path = {dir, "/vectors.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
    file_ch    = read_int();
    file_zones = read_int();
    num_lines  = read_int();
    if (file_ch != NUM_CH || file_zones != ZONES) begin
      $fatal(1, "TEST FAILED: vectors for %0d channels and %0d zones", file_ch, file_zones);
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int line = 0; line < num_lines; line++) begin
      cfg.kf       = 8'(read_int());
      cfg.holdoff  = 6'(read_int());
      cfg.blank    = FINE_W'(read_int());
      line_stagger = read_int() != 0;
      for (int i = 0; i < WALK_ENTRIES; i++) walk[i] = WALK_W'(read_int());
      for (int c = 0; c < NUM_CH; c++) begin
        read_channel(0, c);
        // The draw goes through a variable, because Verilator 5.052 calls
        // $urandom again for each 32-bit word of a packed field that straddles
        // words, which it does once this loop over channels is unrolled
        for (int r = 1; r < ROWS; r++) begin
          cal_draw = $urandom();
          pix_cfg[r][c].cal = CAL_W'(cal_draw);
        end
        done_count[c] = 0;
      end
      for (int l = 0; l < LANES; l++) begin
        lane_ch[l] = l;
        lane_row[l] = 0;
        lane_zone[l] = 0;
        lane_last_valid[l] = 1'b0;
      end
      received = 0;

      // All channels at once, or each after its own delay
      @(posedge clk);
      line_start = cycle;
      if (!line_stagger) begin
        ready_set <= '1;
        @(posedge clk);
        ready_set <= '0;
      end else begin
        for (int c = 0; c < NUM_CH; c++) stagger_at[c] = $urandom_range(STAGGER_MAX);
        // The word is built first and written once, because Verilator 5.052
        // keeps only the last of several nonblocking writes to bits of a
        // packed vector made in a loop that it does not unroll
        for (int t = 0; t <= STAGGER_MAX; t++) begin
          for (int c = 0; c < NUM_CH; c++) stagger_ready[c] = (stagger_at[c] == t);
          ready_set <= stagger_ready;
          @(posedge clk);
        end
        ready_set <= '0;
      end

      while (received < NUM_CH * ZONES || busy || ready != '0) begin
        @(posedge clk);
        if (cycle - line_start > LINE_TIMEOUT) begin
          $fatal(1, "TEST FAILED: line %0d stuck with %0d results", line, received);
        end
      end

      // Ready was set one cycle after line_start
      if (!line_stagger && line_last_res - line_start - 1 > latency_max) begin
        latency_max = line_last_res - line_start - 1;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (done_count[c] != 1) begin
          $error("line %0d channel %0d released %0d times", line, c, done_count[c]);
          errors++;
        end
        for (int z = 0; z < ZONES; z++) begin
          for (int i = GUARD_BINS; i < ZONE_BINS; i++) begin
            if (zone_valid[0][c][z] && !seen[c][z][i]) begin
              $error("line %0d channel %0d zone %0d: bin %0d never read on port A", line, c, z, i);
              errors++;
            end
          end
        end
      end
      line_parity = !line_parity;
      repeat (3) @(posedge clk);
    end

    // Flash lines. Rows 0 and 1 of every channel are ready at once, so two
    // rows wait together, and the later rows follow one by one at random
    // times, some while the lanes still serve the earlier rows.
    if (read_int() != FLASH_LINES || read_int() != ROWS) begin
      $fatal(1, "TEST FAILED: vectors for another number of flash lines or rows");
    end
    for (int line = 0; line < FLASH_LINES; line++) begin
      int released;
      flash_line   = 1'b1;
      line_rows    = ROWS;
      line_stagger = 1'b1;
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < NUM_CH; c++) begin
          read_channel(r, c);
          row_done_count[c][r] = 0;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        lane_ch[l] = l;
        lane_row[l] = 0;
        lane_zone[l] = 0;
        lane_last_valid[l] = 1'b0;
      end
      received = 0;
      @(posedge clk);
      line_start = cycle;
      for (int c = 0; c < NUM_CH; c++) row_set[c] <= (ROWS > 1) ? ROWS'(3) : ROWS'(1);
      @(posedge clk);
      for (int c = 0; c < NUM_CH; c++) row_set[c] <= '0;
      released = 2;
      while (released < ROWS) begin
        repeat ($urandom_range(line[0] ? 20 : 200, line[0] ? 400 : 2000)) @(posedge clk);
        for (int c = 0; c < NUM_CH; c++) row_set[c][released] <= 1'b1;
        @(posedge clk);
        for (int c = 0; c < NUM_CH; c++) row_set[c] <= '0;
        released++;
      end
      while (received < PIXELS * ZONES || busy || ready != '0) begin
        @(posedge clk);
        if (cycle - line_start > LINE_TIMEOUT * ROWS) begin
          $fatal(1, "TEST FAILED: flash line %0d stuck with %0d results", line, received);
        end
      end
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < ROWS; r++) begin
          if (row_done_count[c][r] != 1) begin
            $error("flash line %0d pixel row %0d channel %0d released %0d times", line, r, c,
                   row_done_count[c][r]);
            errors++;
          end
        end
      end
      line_parity = !line_parity;
      repeat (3) @(posedge clk);
    end
    flash_line = 1'b0;

    $display("accuracy: %0d of %0d ranges within 1/16 fine bin of the double-precision model",
             hits, counted);
    $display(
        "flash accuracy: %0d of %0d flash-mode ranges within 1/16 fine bin, line mode %0d of %0d",
        flash_hits, flash_counted, hits - flash_hits, counted - flash_counted);
    $display("zone spacing in a channel: %0d to %0d cycles, across channels at most %0d",
             spacing_min, spacing_max, switch_max);
    $display("latency from ready to the last result: at most %0d cycles", latency_max);
    $display("flash lines: %0d of %0d pixels each", FLASH_LINES, PIXELS);
    if (counted - flash_counted < 2000) begin
      $error("only %0d synthetic pixels in line mode", counted - flash_counted);
      errors++;
    end
    if (hits * 100 < counted * 99) begin
      $error("accuracy below 99 percent");
      errors++;
    end
    if (flash_counted < FLASH_MIN) begin
      $display("flash accuracy not tested: %0d flash-mode pixels, fewer than %0d", flash_counted,
               FLASH_MIN);
    end else if (flash_hits * 100 < flash_counted * 99) begin
      $error("flash-mode accuracy below 99 percent");
      errors++;
    end
    if (review_seen != 1) begin
      $error("review case seen %0d times", review_seen);
      errors++;
    end
    if (ZONES > 1 && (spacing_min != 16 || spacing_max != 16)) begin
      $error("zones of a channel are not 16 cycles apart");
      errors++;
    end
    if (switch_max > 17) begin
      $error("channel change takes %0d cycles", switch_max);
      errors++;
    end
    if (latency_max > lat_limit) begin
      $error("latency %0d above %0d", latency_max, lat_limit);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
