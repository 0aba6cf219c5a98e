// Fine histogram: overlapping zones, guard sums, clear per line or row, hand-over order, read ports
module tb_clm_fhist;
  import clm_pkg::*;

  localparam int unsigned WATCHDOG = 200_000;
  localparam int unsigned LINES = 4;
  localparam int unsigned SHOTS = 4;
  localparam int unsigned GAP = 20;
  localparam int unsigned BUFS = (ROWS > 2) ? ROWS : 2;

  logic                                   clk;
  logic                                   rst_n;
  int                                     cycle;
  cfg_t                                   cfg;
  event_t                                 ev;
  logic                                   zone_load;
  logic       [     ROW_W-1:0]            zone_row;
  zone_set_t                              zones;
  logic                                   ready;
  fine_info_t                             info;
  logic                                   done;
  logic       [    ZONE_W-1:0]            rd_zone;
  logic       [ZONE_IDX_W-1:0]            rd_idx_a;
  logic       [ZONE_IDX_W-1:0]            rd_idx_b;
  logic       [ LANE_BINS-1:0][BIN_W-1:0] bins_a;
  logic       [ LANE_BINS-1:0][BIN_W-1:0] bins_b;

  clm_fhist u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_event    (ev),
      .i_zone_load(zone_load),
      .i_zone_row (zone_row),
      .i_zones    (zones),
      .o_ready    (ready),
      .o_info     (info),
      .i_done     (done),
      .i_rd_zone  (rd_zone),
      .i_rd_idx_a (rd_idx_a),
      .i_rd_idx_b (rd_idx_b),
      .o_rd_bins_a(bins_a),
      .o_rd_bins_b(bins_b)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  // Expected histograms, indexed by buffer: the line parity, or the row in flash mode
  int        exp_h        [BUFS] [ZONES] [ZONE_BINS];
  int        exp_guard    [BUFS] [ZONES];
  zone_set_t exp_zones    [BUFS];
  int        errors;
  int        reads;
  int        rows_checked;

  // A fault that fails a check in every cycle would fill the disk
  localparam int ERROR_LIMIT = 10;

  always @(errors)
    if (errors >= ERROR_LIMIT)
      $fatal(1, "TEST FAILED: stopped after %0d errors", errors);

  task automatic count_accept(int parity, int g);
    int off;
    for (int z = 0; z < ZONES; z++) begin
      if (!exp_zones[parity].valid[z]) continue;
      off = g - int'($signed(exp_zones[parity].base[z]));
      if (off >= 0 && off < ZONE_BINS) begin
        exp_h[parity][z][off]++;
        if (off < GUARD_BINS && off >= GUARD_BINS - (int'(cfg.holdoff) - 1)) exp_guard[parity][z]++;
      end
    end
  endtask

  function automatic zone_set_t random_zones();
    zone_set_t zs;
    int anchor;
    anchor = $urandom_range(GATE_BINS - 200);
    for (int z = 0; z < ZONES; z++) begin
      zs.valid[z] = ($urandom_range(7) != 0);
      case ($urandom_range(
          3
      ))
        0: zs.base[z] = BASE_W'(anchor + $urandom_range(60));
        1: zs.base[z] = BASE_W'(-$urandom_range(90));
        2: zs.base[z] = BASE_W'(GATE_BINS - 1 - $urandom_range(100));
        default: zs.base[z] = BASE_W'($urandom_range(GATE_BINS - 1));
      endcase
    end
    return zs;
  endfunction

  // Zone windows get most of the accepts
  function automatic bit in_any(zone_set_t zs, int g);
    for (int z = 0; z < ZONES; z++) begin
      if (g - int'($signed(zs.base[z])) >= 0 && g - int'($signed(zs.base[z])) < ZONE_BINS) return 1;
    end
    return 0;
  endfunction

  task automatic run_gate(bit coarse, bit first, bit last, bit parity, int count_parity,
                          bit flash = 1'b0, int row = 0, int gap = GAP);
    int next_ok;
    int g;
    next_ok = 0;
    for (int beat = 0; beat < GATE_CYCLES; beat++) begin
      ev <= '0;
      ev.valid <= 1'b1;
      ev.first <= (beat == 0);
      ev.last <= (beat == GATE_CYCLES - 1);
      ev.coarse <= COARSE_W'(beat);
      ev.phase.coarse <= coarse;
      ev.phase.first <= first;
      ev.phase.last <= last;
      ev.phase.parity <= parity;
      ev.phase.flash <= flash;
      ev.phase.row <= ROW_W'(row);
      g = beat * SUB + $urandom_range(SUB - 1);
      if (g >= next_ok && ($urandom_range(
              99
          ) < (in_any(
              exp_zones[flash?row : parity], g
          ) ? 60 : 3))) begin
        ev.hit <= 1'b1;
        ev.sub <= SUB_W'(g % SUB);
        next_ok = g + int'(cfg.holdoff);
        if (!coarse && count_parity >= 0) count_accept(count_parity, g);
      end
      @(posedge clk);
    end
    ev <= '0;
    repeat (gap) @(posedge clk);
  endtask

  task automatic check_buffer(int parity, bit flash = 1'b0, int row = 0, int line_parity = 0);
    logic [LANE_BINS-1:0][BIN_W-1:0] want_a;
    logic [LANE_BINS-1:0][BIN_W-1:0] want_b;
    int idx_b;
    if (!ready) begin
      $error("buffer %0d not ready", parity);
      errors++;
      return;
    end
    if (info.parity != 1'(flash ? line_parity : parity) || info.zones != exp_zones[parity]
        || info.flash != flash || info.row != ROW_W'(row)) begin
      $error("info flash %b row %0d parity %0d or zone set wrong, expected buffer %0d", info.flash,
             info.row, info.parity, parity);
      errors++;
    end
    for (int z = 0; z < ZONES; z++) begin
      if (exp_zones[parity].valid[z] && int'(info.guard_sum[z]) != exp_guard[parity][z]) begin
        $error("zone %0d guard sum %0d, expected %0d", z, info.guard_sum[z], exp_guard[parity][z]);
        errors++;
      end
    end
    for (int z = 0; z < ZONES; z++) begin
      for (int idx = 0; idx < 100; idx++) begin
        idx_b = $urandom_range(127);
        rd_zone  <= ZONE_W'(z);
        rd_idx_a <= ZONE_IDX_W'(idx);
        rd_idx_b <= ZONE_IDX_W'(idx_b);
        @(posedge clk);
        rd_idx_a <= '0;
        @(negedge clk);
        for (int j = 0; j < LANE_BINS; j++) begin
          want_a[j] = (idx + j < ZONE_BINS && exp_zones[parity].valid[z]) ?
              BIN_W'(exp_h[parity][z][idx+j]) : '0;
          want_b[j] = (idx_b + j < ZONE_BINS && exp_zones[parity].valid[z]) ?
              BIN_W'(exp_h[parity][z][idx_b+j]) : '0;
        end
        reads++;
        if (bins_a !== want_a || bins_b !== want_b) begin
          $error("zone %0d read a %0d b %0d: got %h %h, expected %h %h", z, idx, idx_b, bins_a,
                 bins_b, want_a, want_b);
          errors++;
        end
        @(posedge clk);
      end
    end
  endtask

  task automatic release_buffer();
    done <= 1'b1;
    @(posedge clk);
    done <= 1'b0;
    @(posedge clk);
    if (ready) begin
      $error("ready still high after the release");
      errors++;
    end
  endtask

  task automatic start_line(int parity);
    exp_zones[parity] = random_zones();
    for (int z = 0; z < ZONES; z++) begin
      exp_guard[parity][z] = 0;
      for (int i = 0; i < ZONE_BINS; i++) exp_h[parity][z][i] = 0;
    end
    // The coarse gate is not counted
    run_gate(1'b1, 1'b0, 1'b0, 1'(parity), -1);
    zones <= exp_zones[parity];
    zone_row <= '0;
    zone_load <= 1'b1;
    @(posedge clk);
    zone_load <= 1'b0;
    zones <= random_zones();
    repeat (GAP) @(posedge clk);
  endtask

  // Coarse phase of a flash line, each row's zone set loaded after its last
  // coarse gate, rows in order
  task automatic start_flash_line(int parity);
    for (int r = 0; r < ROWS; r++) begin
      exp_zones[r] = random_zones();
      for (int z = 0; z < ZONES; z++) begin
        exp_guard[r][z] = 0;
        for (int i = 0; i < ZONE_BINS; i++) exp_h[r][z][i] = 0;
      end
    end
    for (int r = 0; r < ROWS; r++) begin
      run_gate(1'b1, 1'b1, 1'b1, 1'(parity), -1, 1'b1, r);
      zones <= exp_zones[r];
      zone_row <= ROW_W'(r);
      zone_load <= 1'b1;
      @(posedge clk);
      zone_load <= 1'b0;
      zones <= random_zones();
      zone_row <= ROW_W'($urandom());
    end
    repeat (GAP) @(posedge clk);
  endtask

  // Fine phase of a flash line: shot k serves row k mod ROWS, with the
  // closest spacing between gates
  task automatic flash_fine(int parity, int shots);
    for (int k = 0; k < shots * ROWS; k++) begin
      run_gate(1'b0, k < ROWS, k >= ROWS * (shots - 1), 1'(parity), k % ROWS, 1'b1, k % ROWS, 32);
    end
  endtask

  // Every row is ready before the first release, so they wait in order
  task automatic check_rows(int parity, int first = 0);
    for (int r = first; r < ROWS; r++) begin
      check_buffer(r, 1'b1, r, parity);
      done <= 1'b1;
      @(posedge clk);
      done <= 1'b0;
      @(posedge clk);
      if (r + 1 < ROWS) begin
        // Ready stays low for a cycle after each release
        if (ready) begin
          $error("ready did not fall after the release of row %0d", r);
          errors++;
        end
        @(posedge clk);
        if (!ready) begin
          $error("row %0d not presented after the release of row %0d", r + 1, r);
          errors++;
        end
      end
      if (r + 1 == ROWS && ready) begin
        $error("ready still high after the release of the last row");
        errors++;
      end
      rows_checked++;
    end
  endtask

  // Row 0 is held until row 2 completes, and released so that row 1 leaves
  // the queue in the cycle in which row 2 joins it. Row 2 must then take the
  // queue head, not the slot behind it.
  task automatic release_on_completion(int parity);
    @(posedge clk iff ready);
    check_buffer(0, 1'b1, 0, parity);
    do
      @(negedge clk);
    while (!(ev.valid && ev.last && ev.phase.last && !ev.phase.coarse && ev.phase.row == 2));
    done = 1'b1;
    @(posedge clk);
    done <= 1'b0;
    @(negedge clk);
    if (ready) begin
      $error("ready did not fall after the release of row 0");
      errors++;
    end
    @(negedge clk);
    if (!ready || info.row != 1) begin
      $error("row 1 not presented after the release of row 0 (ready %b row %0d)", ready, info.row);
      errors++;
    end
    rows_checked++;
  endtask

  initial begin
    errors = 0;
    reads = 0;
    rows_checked = 0;
    zone_row = '0;
    cycle = 0;
    rst_n = 1'b0;
    cfg = '0;
    ev = '0;
    zone_load = 1'b0;
    zones = '0;
    done = 1'b0;
    rd_zone = '0;
    rd_idx_a = '0;
    rd_idx_b = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if ($test$plusargs("collide")) begin
      for (int line = 0; line < 2; line++) begin
        cfg.holdoff = 6'($urandom_range(HOLDOFF_MAX, HOLDOFF_MIN));
        start_flash_line(line);
        fork
          flash_fine(line, 1);
          release_on_completion(line);
        join
        check_rows(line, 1);
      end
      if (rows_checked != 2 * ROWS) begin
        $error("%0d row buffers checked", rows_checked);
        errors++;
      end
      $display("%0d reads checked", reads);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end

    for (int line = 0; line < LINES; line++) begin
      cfg.holdoff = 6'($urandom_range(HOLDOFF_MAX, HOLDOFF_MIN));
      start_line(line % 2);
      for (int shot = 0; shot < SHOTS; shot++) begin
        run_gate(1'b0, shot == 0, shot == SHOTS - 1, 1'(line % 2), line % 2);
        // The previous line is read and released while this one counts
        if (line > 0 && shot == 0) begin
          check_buffer((line - 1) % 2);
          release_buffer();
        end
      end
    end
    check_buffer((LINES - 1) % 2);
    release_buffer();

    // Flash lines, then a line-mode line on buffers that flash rows used
    if (ROWS > 1) begin
      for (int line = 0; line < 3; line++) begin
        cfg.holdoff = 6'($urandom_range(HOLDOFF_MAX, HOLDOFF_MIN));
        start_flash_line(line % 2);
        flash_fine(line % 2, 1 + line);
        check_rows(line % 2);
      end
      start_line(1);
      for (int shot = 0; shot < SHOTS; shot++) begin
        run_gate(1'b0, shot == 0, shot == SHOTS - 1, 1'b1, 1);
      end
      check_buffer(1);
      release_buffer();
      if (rows_checked != 3 * ROWS) begin
        $error("%0d row buffers checked", rows_checked);
        errors++;
      end
    end

    $display("%0d reads checked", reads);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
