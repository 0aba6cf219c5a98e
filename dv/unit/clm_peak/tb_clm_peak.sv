// Zone decision testbench, the tap is driven as the coarse histogram would
module tb_clm_peak;
  import clm_pkg::*;

  localparam int unsigned BUDGET = 160;
  localparam int unsigned TAP_LATENCY = 3;
  localparam int unsigned LOAD_TIMEOUT = 400;
  localparam int unsigned WATCHDOG = 2_000_000;

  logic                      clk;
  logic                      rst_n;
  cfg_t                      cfg;
  logic                      tap_valid;
  logic      [CH_ADDR_W-1:0] tap_addr;
  logic      [   WORD_W-1:0] tap_data;
  logic                      zone_load;
  zone_set_t                 zones;
  logic      [    AMB_W-1:0] ambient;

  clm_peak u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_tap_valid(tap_valid),
      .i_tap_addr (tap_addr),
      .i_tap_data (tap_data),
      .o_zone_load(zone_load),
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
  string                    name;
  int                       fd;
  int                       count;
  int                       box;
  int                       k;
  int                       sep;
  int                       exp_valid;
  int                       exp_a8;
  int                       exp_base  [   ZONES];
  logic        [WORD_W-1:0] words     [CH_WORDS];
  int unsigned              last_beat;
  int unsigned              waited;
  int unsigned              worst;
  int                       n;

  initial begin
    cycle     = 0;
    errors    = 0;
    worst     = 0;
    rst_n     = 1'b0;
    cfg       = '0;
    tap_valid = 1'b0;
    tap_addr  = '0;
    tap_data  = '0;

    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "TEST FAILED: no +dir");
    end
    path = {dir, "/cases.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "TEST FAILED: cannot open %s", path);
    end
    n = $fscanf(fd, "%s %d", tok, count);
    if (n != 2 || tok != "count") begin
      $fatal(1, "TEST FAILED: bad header in %s", path);
    end

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    for (int c = 0; c < count; c++) begin
      n = $fscanf(fd, "%s %s %d %d %d %d %d", tok, name, box, k, sep, exp_valid, exp_a8);
      if (n != 7 || tok != "case") begin
        $fatal(1, "TEST FAILED: bad case line %0d", c);
      end
      for (int z = 0; z < ZONES; z++) begin
        if ($fscanf(fd, "%d", exp_base[z]) != 1) begin
          $fatal(1, "TEST FAILED: bad base in case %0d", c);
        end
      end
      for (int w = 0; w < CH_WORDS; w++) begin
        if ($fscanf(fd, "%h", words[w]) != 1) begin
          $fatal(1, "TEST FAILED: bad word in case %0d", c);
        end
      end

      cfg.boxcar  <= 3'(box);
      cfg.cfar_k  <= 8'(k);
      cfg.min_sep <= 6'(sep);
      repeat (4) @(posedge clk);

      // One tapped word per eight cycles, as the last coarse shot writes them
      for (int w = 0; w < CH_WORDS; w++) begin
        tap_valid <= 1'b1;
        tap_addr  <= CH_ADDR_W'(w);
        tap_data  <= words[w];
        @(posedge clk);
        tap_valid <= 1'b0;
        if (w == CH_WORDS - 1) begin
          last_beat = cycle - TAP_LATENCY;
        end else begin
          repeat (7) @(posedge clk);
        end
      end

      waited = 0;
      while (!zone_load && waited < LOAD_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      if (!zone_load) begin
        $fatal(1, "TEST FAILED: no zone load in case %0d (%s)", c, name);
      end
      $display("MEASURE zone_decision %0d %0d", cycle - last_beat, BUDGET);
      if (cycle - last_beat > BUDGET) begin
        $error("case %0d (%s): decision took %0d cycles", c, name, cycle - last_beat);
        errors++;
      end
      if (cycle - last_beat > worst) begin
        worst = cycle - last_beat;
      end

      if (zones.valid !== ZONES'(exp_valid)) begin
        $error("case %0d (%s): valid %b, expected %b", c, name, zones.valid, ZONES'(exp_valid));
        errors++;
      end
      for (int z = 0; z < ZONES; z++) begin
        if (exp_valid[z] && ($signed(zones.base[z]) != exp_base[z])) begin
          $error("case %0d (%s): zone %0d base %0d, expected %0d", c, name, z,
                 $signed(zones.base[z]), exp_base[z]);
          errors++;
        end
      end
      if (ambient !== AMB_W'(exp_a8)) begin
        $error("case %0d (%s): ambient %0d, expected %0d", c, name, ambient, exp_a8);
        errors++;
      end
      @(posedge clk);
    end

    $fclose(fd);
    $display("cases %0d, worst decision %0d cycles", count, worst);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
