// Zone decision testbench, the tap is driven as the coarse histogram would, row by row
module tb_clm_peak;
  import clm_pkg::*;

  localparam int unsigned BUDGET = 160;
  localparam int unsigned TAP_LATENCY = 3;
  localparam int unsigned LOAD_TIMEOUT = 400;
  localparam int unsigned WATCHDOG = 4_000_000;
  // In flash mode the next row's first tap word can follow a row's last one
  // after 40 cycles: about 32 cycles between the gates, 16 from a gate's start
  // to its first tap word, less the 9 from a gate's end to its last
  localparam int unsigned ROW_TAP_GAP = 40;
  localparam int unsigned MAX_CASES = 400;

  logic                      clk;
  logic                      rst_n;
  cfg_t                      cfg;
  logic                      tap_valid;
  logic      [CH_ADDR_W-1:0] tap_addr;
  logic      [    ROW_W-1:0] tap_row;
  logic      [   WORD_W-1:0] tap_data;
  logic                      zone_load;
  logic      [    ROW_W-1:0] zone_row;
  zone_set_t                 zones;
  logic      [    AMB_W-1:0] ambient;

  clm_peak u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_tap_valid(tap_valid),
      .i_tap_addr (tap_addr),
      .i_tap_row  (tap_row),
      .i_tap_data (tap_data),
      .o_zone_load(zone_load),
      .o_zone_row (zone_row),
      .o_zones    (zones),
      .o_ambient  (ambient)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Watchdog
  int unsigned cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // Zones must hold between loads
  zone_set_t               held;
  logic        [AMB_W-1:0] held_ambient;
  logic                    held_valid;
  int unsigned             errors;

  // A fault that fails a check in every cycle would fill the disk
  localparam int ERROR_LIMIT = 10;

  always @(errors)
    if (errors >= ERROR_LIMIT)
      $fatal(1, "TEST FAILED: stopped after %0d errors", errors);

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (zone_load) begin
      held         <= zones;
      held_ambient <= ambient;
      held_valid   <= 1'b1;
    end else if (held_valid && (zones !== held || ambient !== held_ambient)) begin
      $error("zones changed without a load");
      errors <= errors + 1;
    end
  end

  string                    dir;
  string                    path;
  string                    tok;
  int                       fd;
  int                       count;
  int                       n;
  int unsigned              worst;
  int unsigned              loads;
  int unsigned              row_loads;

  // Every case of the file, read before the run
  string                    case_name [MAX_CASES];
  int                       case_box  [MAX_CASES];
  int                       case_k    [MAX_CASES];
  int                       case_sep  [MAX_CASES];
  int                       case_valid[MAX_CASES];
  int                       case_a8   [MAX_CASES];
  int                       case_base [MAX_CASES] [   ZONES];
  logic        [WORD_W-1:0] case_words[MAX_CASES] [CH_WORDS];

  task automatic read_cases();
    n = $fscanf(fd, "%s %d", tok, count);
    if (n != 2 || tok != "count" || count > MAX_CASES) begin
      $fatal(1, "TEST FAILED: bad header in %s", path);
    end
    for (int c = 0; c < count; c++) begin
      n = $fscanf(
          fd,
          "%s %s %d %d %d %d %d",
          tok,
          case_name[c],
          case_box[c],
          case_k[c],
          case_sep[c],
          case_valid[c],
          case_a8[c]
      );
      if (n != 7 || tok != "case") begin
        $fatal(1, "TEST FAILED: bad case line %0d", c);
      end
      for (int z = 0; z < ZONES; z++) begin
        if ($fscanf(fd, "%d", case_base[c][z]) != 1) begin
          $fatal(1, "TEST FAILED: bad base in case %0d", c);
        end
      end
      for (int w = 0; w < CH_WORDS; w++) begin
        if ($fscanf(fd, "%h", case_words[c][w]) != 1) begin
          $fatal(1, "TEST FAILED: bad word in case %0d", c);
        end
      end
    end
  endtask

  task automatic set_cfg(int c);
    cfg.boxcar  <= 3'(case_box[c]);
    cfg.cfar_k  <= 8'(case_k[c]);
    cfg.min_sep <= 6'(case_sep[c]);
  endtask

  // One tapped word per eight cycles, as the last coarse shot writes them
  task automatic drive_tap(int c, int row, output int unsigned last_beat);
    for (int w = 0; w < CH_WORDS; w++) begin
      tap_valid <= 1'b1;
      tap_addr  <= CH_ADDR_W'(w);
      tap_row   <= ROW_W'(row);
      tap_data  <= case_words[c][w];
      @(posedge clk);
      tap_valid <= 1'b0;
      if (w == CH_WORDS - 1) begin
        last_beat = cycle - TAP_LATENCY;
      end else begin
        repeat (7) @(posedge clk);
      end
    end
  endtask

  function automatic void check_result(int c, int row, int unsigned last_beat);
    $display("MEASURE zone_decision %0d %0d", cycle - last_beat, BUDGET);
    loads++;
    if (cycle - last_beat > BUDGET) begin
      $error("case %0d (%s): decision took %0d cycles", c, case_name[c], cycle - last_beat);
      errors++;
    end
    if (cycle - last_beat > worst) begin
      worst = cycle - last_beat;
    end
    if (zone_row !== ROW_W'(row)) begin
      $error("case %0d (%s): zone set loaded for row %0d, expected %0d", c, case_name[c], zone_row,
             row);
      errors++;
    end
    if (zones.valid !== ZONES'(case_valid[c])) begin
      $error("case %0d (%s): valid %b, expected %b", c, case_name[c], zones.valid,
             ZONES'(case_valid[c]));
      errors++;
    end
    for (int z = 0; z < ZONES; z++) begin
      if (case_valid[c][z] && ($signed(zones.base[z]) != case_base[c][z])) begin
        $error("case %0d (%s): zone %0d base %0d, expected %0d", c, case_name[c], z,
               $signed(zones.base[z]), case_base[c][z]);
        errors++;
      end
    end
    if (ambient !== AMB_W'(case_a8[c])) begin
      $error("case %0d (%s): ambient %0d, expected %0d", c, case_name[c], ambient, case_a8[c]);
      errors++;
    end
  endfunction

  // Line mode: one case per line, row 0, settled settings
  task automatic run_line(int c);
    int unsigned last_beat;
    int unsigned waited;
    set_cfg(c);
    repeat (4) @(posedge clk);
    drive_tap(c, 0, last_beat);
    waited = 0;
    while (!zone_load && waited < LOAD_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (!zone_load) begin
      $fatal(1, "TEST FAILED: no zone load in case %0d (%s)", c, case_name[c]);
    end
    check_result(c, 0, last_beat);
    @(posedge clk);
  endtask

  // Flash mode: ROWS cases as the rows of one line, each row's tap
  // ROW_TAP_GAP cycles after the last word of the row before. The settings
  // change right after each load, as only the test needs.
  task automatic run_flash(int c0);
    int unsigned last_beat;
    int unsigned waited;
    bit          seen;
    set_cfg(c0);
    repeat (4) @(posedge clk);
    for (int r = 0; r < ROWS; r++) begin
      int c;
      c = (c0 + r) % count;
      drive_tap(c, r, last_beat);
      waited = 0;
      seen   = 1'b0;
      while (waited < ((r == ROWS - 1) ? LOAD_TIMEOUT : ROW_TAP_GAP - 1) && !seen) begin
        @(posedge clk);
        waited++;
        if (zone_load) begin
          seen = 1'b1;
          check_result(c, r, last_beat);
          row_loads++;
          if (r + 1 < ROWS) begin
            set_cfg((c + 1) % count);
          end
        end
      end
      if (!seen) begin
        $error("case %0d (%s): row %0d not loaded %0d cycles after its last tap word", c,
               case_name[c], r, waited);
        errors++;
      end
      // The next row's word 0 goes out ROW_TAP_GAP cycles after the last word
      while (waited < ROW_TAP_GAP - 1) begin
        @(posedge clk);
        waited++;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  initial begin
    cycle     = 0;
    errors    = 0;
    worst     = 0;
    loads     = 0;
    row_loads = 0;
    rst_n     = 1'b0;
    cfg       = '0;
    tap_valid = 1'b0;
    tap_addr  = '0;
    tap_row   = '0;
    tap_data  = '0;

    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "TEST FAILED: no +dir");
    end
    path = {dir, "/cases.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "TEST FAILED: cannot open %s", path);
    end
    read_cases();
    $fclose(fd);

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    for (int c = 0; c < count; c++) begin
      run_line(c);
    end

    // Every case again as a row of a flash line, at the closest row spacing
    if (ROWS > 1) begin
      for (int c = 0; c < count; c += ROWS) begin
        run_flash(c);
      end
      if (row_loads < count) begin
        $error("%0d row decisions checked for %0d cases", row_loads, count);
        errors++;
      end
    end

    $display("cases %0d, loads %0d, worst decision %0d cycles", count, loads, worst);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
