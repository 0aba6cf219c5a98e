// Coincidence unit testbench, gate beats from gen.py against the model's accepts
module tb_clm_coinc;
  import clm_pkg::*;

  localparam int unsigned WATCHDOG_PER_GATE = 2000;
  localparam int unsigned DRAIN_CYCLES = 8;

  typedef logic [SPADS-1:0][SUB-1:0] hits_t;

  logic             clk = 1'b0;
  logic             rst_n;
  cfg_t             cfg;
  gate_t            gate;
  logic   [SUB-1:0] confirm;
  logic             cnt_clr;
  event_t           event_s;
  logic   [   31:0] singles;
  logic   [   31:0] accepts;

  always #1 clk = ~clk;

  clm_coinc u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cfg    (cfg),
      .i_gate   (gate),
      .i_confirm(confirm),
      .i_cnt_clr(cnt_clr),
      .o_event  (event_s),
      .o_singles(singles),
      .o_accepts(accepts)
  );

  // Expected results, one entry per gate
  int     expect_count    [$];
  int     expect_singles  [$];
  int     expect_accepts  [$];
  int     expect_bins     [$];
  int     errors = 0;
  int     gates_sent = 0;
  int     gates_seen = 0;
  int     events_seen = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // A fault that fails a check in every cycle would fill the disk
  localparam int ERROR_LIMIT = 10;

  function automatic void fail(input string msg);
    errors++;
    $error("%s", msg);
    if (errors >= ERROR_LIMIT) $fatal(1, "TEST FAILED: stopped after %0d errors", errors);
  endfunction

  // Driver
  string dir;
  int    stim_fd;
  int    expect_fd;

  initial begin
    int    n;
    int    window;
    int    holdoff;
    int    gap;
    int    clear_before;
    int    clear_mid;
    int    count;
    int    exp_singles;
    int    exp_accepts;
    int    bin;
    hits_t hits;
    logic [SUB-1:0] confirms;
    gate_t beat;
    string tag;

    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "TEST FAILED: no +dir");
    end
    stim_fd   = $fopen({dir, "/stim.txt"}, "r");
    expect_fd = $fopen({dir, "/expect.txt"}, "r");
    if (stim_fd == 0 || expect_fd == 0) begin
      $fatal(1, "TEST FAILED: vector files missing in %s", dir);
    end

    rst_n   = 1'b0;
    cfg     = '0;
    gate    = '0;
    confirm = '1;
    cnt_clr = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    while ($fscanf(
        stim_fd, "%s %d %d %d %d %d %d", tag, n, window, holdoff, gap, clear_before, clear_mid
    ) == 7) begin
      if ($fscanf(expect_fd, "%s %d %d %d", tag, count, exp_singles, exp_accepts) != 4) begin
        $fatal(1, "TEST FAILED: expect.txt out of step with stim.txt");
      end
      expect_count.push_back(count);
      expect_singles.push_back(exp_singles);
      expect_accepts.push_back(exp_accepts);
      for (int i = 0; i < count; i++) begin
        if ($fscanf(expect_fd, "%s %d", tag, bin) != 2) begin
          $fatal(1, "TEST FAILED: short accept list in expect.txt");
        end
        expect_bins.push_back(bin);
      end

      // Settings change and counter clears only once the detector is empty
      if (int'(cfg.coinc_n) != n || int'(cfg.window) != window || int'(cfg.holdoff) != holdoff
          || clear_before != 0) begin
        gate    <= '0;
        confirm <= SUB'($urandom);
        cnt_clr <= 1'b0;
        @(posedge clk);
        wait (gates_seen == gates_sent);
        repeat (DRAIN_CYCLES) @(posedge clk);
        cfg.coinc_n <= 5'(n);
        cfg.window  <= 6'(window);
        cfg.holdoff <= 6'(holdoff);
        cnt_clr     <= clear_before != 0;
        @(posedge clk);
        cnt_clr <= 1'b0;
        @(posedge clk);
      end else if (gap > 0) begin
        gate    <= '0;
        confirm <= SUB'($urandom);
        cnt_clr <= 1'b0;
        repeat (gap) @(posedge clk);
      end

      gates_sent++;
      for (int j = 0; j < GATE_CYCLES; j++) begin
        if ($fscanf(stim_fd, "%h %h", hits, confirms) != 2) begin
          $fatal(1, "TEST FAILED: short gate in stim.txt");
        end
        beat        = '0;
        beat.valid  = 1'b1;
        beat.first  = (j == 0);
        beat.last   = (j == GATE_CYCLES - 1);
        beat.coarse = COARSE_W'(j);
        beat.hits   = hits;
        beat.phase  = phase_t'(gates_sent);
        gate    <= beat;
        confirm <= confirms;
        cnt_clr <= (j == clear_mid);
        @(posedge clk);
      end
    end
    gate    <= '0;
    confirm <= SUB'($urandom);
    cnt_clr <= 1'b0;

    wait (gates_seen == gates_sent);
    repeat (DRAIN_CYCLES) @(posedge clk);
    if (gates_sent == 0) begin
      fail("no gates in stim.txt");
    end
    if (expect_bins.size() != 0) begin
      fail($sformatf("%0d expected accepts never seen", expect_bins.size()));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (cycle > longint'(WATCHDOG_PER_GATE) * (gates_sent + 2)) begin
        $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
      end
    end
  end

  // Input and event timing
  longint first_in_cycle    [$];
  longint latency = -1;
  int     expect_coarse = 0;
  int     gate_events = 0;
  logic   in_gate = 1'b0;

  always @(posedge clk) begin
    if (rst_n && gate.valid && gate.first) begin
      first_in_cycle.push_back(cycle);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (event_s.hit && !event_s.valid) begin
        fail("event outside a gate beat");
      end
      if (event_s.valid) begin
        if (event_s.first) begin
          longint start;
          if (in_gate) begin
            fail("gate start inside a gate");
          end
          if (first_in_cycle.size() == 0) begin
            fail("event gate without an input gate");
          end else begin
            start = first_in_cycle.pop_front();
            if (latency < 0) begin
              latency = cycle - start;
            end else if (cycle - start != latency) begin
              fail($sformatf("latency %0d, earlier %0d", cycle - start, latency));
            end
          end
          in_gate       = 1'b1;
          expect_coarse = 0;
          gate_events   = 0;
        end
        if (!in_gate) begin
          fail("event beat outside a gate");
        end
        if (int'(event_s.coarse) != expect_coarse) begin
          fail($sformatf("event coarse %0d, expected %0d", event_s.coarse, expect_coarse));
        end
        if (event_s.last != (expect_coarse == GATE_CYCLES - 1)) begin
          fail($sformatf("last flag wrong at coarse %0d", event_s.coarse));
        end
        if (event_s.phase != phase_t'(gates_seen + 1)) begin
          fail("phase not carried");
        end
        expect_coarse++;

        if (event_s.hit) begin
          int bin;
          bin = int'(event_s.coarse) * SUB + int'(event_s.sub);
          events_seen++;
          gate_events++;
          if (expect_count.size() == 0 || gate_events > expect_count[0]) begin
            fail($sformatf("gate %0d: extra accept at bin %0d", gates_seen, bin));
          end else if (expect_bins.size() == 0 || expect_bins[0] != bin) begin
            fail($sformatf(
                 "gate %0d: accept at bin %0d, expected %0d",
                 gates_seen,
                 bin,
                 expect_bins.size() ? expect_bins[0] : -1
                 ));
            void'(expect_bins.pop_front());
          end else begin
            void'(expect_bins.pop_front());
          end
        end

        // Counters include every beat of the gate when its last event leaves,
        // except that event's own accept, which is counted a cycle later
        if (event_s.last) begin
          if (expect_count.size() != 0) begin
            if (gate_events < expect_count[0]) begin
              fail($sformatf(
                   "gate %0d: %0d accepts, expected %0d", gates_seen, gate_events, expect_count[0]
                   ));
              for (int i = gate_events; i < expect_count[0]; i++) begin
                void'(expect_bins.pop_front());
              end
            end
            if (expect_singles[0] >= 0 && singles != 32'(expect_singles[0])) begin
              fail($sformatf(
                   "gate %0d: SINGLES %0d, expected %0d", gates_seen, singles, expect_singles[0]));
            end
            if (expect_accepts[0] >= 0 && accepts + 32'(event_s.hit) != 32'(expect_accepts[0])) begin
              fail($sformatf(
                   "gate %0d: ACCEPTS %0d, expected %0d",
                   gates_seen,
                   accepts + 32'(event_s.hit),
                   expect_accepts[0]
                   ));
            end
            void'(expect_count.pop_front());
            void'(expect_singles.pop_front());
            void'(expect_accepts.pop_front());
          end
          in_gate = 1'b0;
          gates_seen++;
        end
      end else if (in_gate) begin
        fail("gap inside an event gate");
      end
    end
  end

  // The accept counter steps one cycle after each event, and a clear wins
  logic [31:0] accepts_prev;
  logic        hit_prev;
  logic        clear_prev;
  logic        rst_prev = 1'b0;

  always @(posedge clk) begin
    if (rst_n && rst_prev) begin
      if (clear_prev) begin
        if (accepts != 0 || singles != 0) begin
          fail("counters not cleared");
        end
      end else if (accepts != accepts_prev + 32'(hit_prev)) begin
        fail($sformatf("ACCEPTS %0d after %0d with event %0d", accepts, accepts_prev, hit_prev));
      end
    end
    accepts_prev <= accepts;
    hit_prev     <= event_s.hit;
    clear_prev   <= cnt_clr;
    rst_prev     <= rst_n;
  end

endmodule
