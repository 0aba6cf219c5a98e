// Spatial stage testbench, a chain of channels driven and checked from gen.py
module tb_clm_spatial;
  import clm_pkg::*;

  localparam int unsigned CHANNELS = 5;
  localparam int unsigned HISTORY = 16;
  localparam int unsigned DRAIN_CYCLES = SP_DELAY + 8;
  localparam int unsigned FLAG_DELAY = 2;
  localparam longint WATCHDOG_CYCLES = 4_000_000;

  typedef logic [SPADS-1:0][SUB-1:0] hits_t;
  typedef logic [ROWS-1:0][1:0] usable_t;

  logic                             clk = 1'b0;
  logic                             rst_n;
  cfg_t                             cfg;
  usable_t  [CHANNELS-1:0]          usable;
  gate_t    [CHANNELS-1:0]          gate_in;
  gate_t    [CHANNELS-1:0]          gate_out;
  sp_flag_t [CHANNELS-1:0]          flag;
  logic     [CHANNELS-1:0][SUB-1:0] confirm;

  // Expected flags and confirmations of the beat on gate_in
  logic     [CHANNELS-1:0][SUB-1:0] flag_exp;
  logic     [CHANNELS-1:0][SUB-1:0] confirm_exp;

  // Beats of the next stim.txt line
  gate_t    [CHANNELS-1:0]          beats;
  logic     [CHANNELS-1:0][SUB-1:0] beat_flags;
  logic     [CHANNELS-1:0][SUB-1:0] beat_confirm;

  always #1 clk = ~clk;

  // Chain
  for (genvar c = 0; c < CHANNELS; c++) begin : g_chan
    sp_flag_t flag_lo;
    sp_flag_t flag_hi;

    if (c == 0) begin : g_first
      assign flag_lo = '0;
    end else begin : g_lo
      assign flag_lo = flag[c-1];
    end

    if (c == CHANNELS - 1) begin : g_last
      assign flag_hi = '0;
    end else begin : g_hi
      assign flag_hi = flag[c+1];
    end

    clm_spatial u_dut (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_cfg    (cfg),
        .i_usable (usable[c]),
        .i_gate   (gate_in[c]),
        .o_flag   (flag[c]),
        .i_flag_lo(flag_lo),
        .i_flag_hi(flag_hi),
        .o_gate   (gate_out[c]),
        .o_confirm(confirm[c])
    );
  end

  int     errors = 0;
  longint cycle = 0;
  longint beats_checked = 0;
  longint flags_checked = 0;
  longint idle_flags_checked = 0;
  longint refused_seen = 0;
  longint confirmed_seen = 0;
  longint first_refused_seen = 0;
  logic   stim_done = 1'b0;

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

  task automatic idle(input int count);
    for (int i = 0; i < count; i++) begin
      gate_in     <= '0;
      flag_exp    <= '0;
      confirm_exp <= '1;
      @(posedge clk);
    end
  endtask

  initial begin
    string                                         tag;
    string                                         word;
    int                                            value;
    int                                            channels;
    int                                            rows;
    int                                            sp_mode;
    int                                            sp_n;
    int                                            sp_win;
    int                                            window;
    int                                            flash;
    int                                            coinc_n;
    int                                            holdoff;
    int                                            chan;
    int                                            coarse;
    logic  [                                 31:0] bits;
    hits_t                                         hits;
    logic  [                                  7:0] phase;
    logic  [                                  7:0] flags;
    logic  [                                  7:0] confirms;
    gate_t                                         beat;
    cfg_t                                          settings;
    logic  [(($bits(cfg_t) + 31) / 32) * 32 - 1:0] noise;
    int                                            epochs;

    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "TEST FAILED: no +dir");
    end
    stim_fd = $fopen({dir, "/stim.txt"}, "r");
    if (stim_fd == 0) begin
      $fatal(1, "TEST FAILED: stim.txt missing in %s", dir);
    end

    epochs      = 0;
    rst_n       = 1'b0;
    cfg         = '0;
    usable      = '0;
    gate_in     = '0;
    flag_exp    = '0;
    confirm_exp = '1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if ($fscanf(stim_fd, "%s %d %s %d", tag, channels, word, rows) != 4 || tag != "channels") begin
      $fatal(1, "TEST FAILED: stim.txt has no channels line");
    end
    if (channels != CHANNELS || rows != ROWS) begin
      $fatal(1, "TEST FAILED: stim.txt is for %0d channels and %0d rows", channels, rows);
    end

    while ($fscanf(
        stim_fd, "%s", tag
    ) == 1) begin
      if (tag == "cfg") begin
        if ($fscanf(
                stim_fd,
                "%d %d %d %d %d %d %d",
                sp_mode,
                sp_n,
                sp_win,
                window,
                flash,
                coinc_n,
                holdoff
            ) != 7) begin
          $fatal(1, "TEST FAILED: short cfg line");
        end

        // Settings change only with every gate through the stage
        idle(DRAIN_CYCLES);
        // Fields the stage does not use are random
        for (int i = 0; i < $bits(noise); i += 32) begin
          noise[i+:32] = $urandom;
        end
        settings         = noise[$bits(cfg_t)-1:0];
        settings.sp_mode = SP_MODE_W'(sp_mode);
        settings.sp_n    = 5'(sp_n);
        settings.sp_win  = SP_WIN_W'(sp_win);
        settings.window  = 6'(window);
        settings.flash   = flash != 0;
        settings.coinc_n = 5'(coinc_n);
        settings.holdoff = 6'(holdoff);
        cfg <= settings;
        epochs++;
      end else if (tag == "use") begin
        if ($fscanf(stim_fd, "%d %h", chan, bits) != 2 || chan < 0 || chan >= CHANNELS) begin
          $fatal(1, "TEST FAILED: bad use line");
        end
        usable[chan] <= usable_t'(bits);
        @(posedge clk);
      end else if (tag == "idle") begin
        if ($fscanf(stim_fd, "%d", value) != 1) begin
          $fatal(1, "TEST FAILED: bad idle line");
        end
        idle(value);
      end else if (tag == "beat") begin
        // Each word is built first and written once, because Verilator
        // 5.052 keeps only the last of several nonblocking writes to
        // elements of a packed array made in a loop that it does not unroll
        for (int c = 0; c < CHANNELS; c++) begin
          if ($fscanf(stim_fd, "%d %h %h %h %h", coarse, hits, phase, flags, confirms) != 5) begin
            $fatal(1, "TEST FAILED: short beat line");
          end
          beat = '0;
          if (coarse >= 0) begin
            beat.valid  = 1'b1;
            beat.first  = coarse == 0;
            beat.last   = coarse == GATE_CYCLES - 1;
            beat.coarse = COARSE_W'(coarse);
            beat.hits   = hits;
            beat.phase  = phase_t'(phase);
          end
          beats[c]        = beat;
          beat_flags[c]   = flags;
          beat_confirm[c] = confirms;
        end
        gate_in     <= beats;
        flag_exp    <= beat_flags;
        confirm_exp <= beat_confirm;
        @(posedge clk);
      end else if (tag != "done") begin
        $fatal(1, "TEST FAILED: unknown line %s in stim.txt", tag);
      end
    end

    idle(DRAIN_CYCLES);
    stim_done = 1'b1;
    if (epochs == 0 || beats_checked == 0 || flags_checked == 0) begin
      fail("no beats in stim.txt");
    end
    if (idle_flags_checked == 0) fail("no idle flag beat checked");
    if (refused_seen == 0 || confirmed_seen == 0) begin
      fail("the stimulus never both refused and confirmed a bin");
    end
    $display("%0d epochs, %0d delayed beats, %0d flag beats and %0d idle flag beats checked",
             epochs, beats_checked, flags_checked, idle_flags_checked);
    $display("%0d bins refused, %0d of them in a first beat, %0d confirmed", refused_seen,
             first_refused_seen, confirmed_seen);
    // The directed test refuses first bins next to flags of the neighbour's
    // bin 7 and of the last bin of its previous gate
    if ($test$plusargs("test=spatial_directed") && first_refused_seen == 0) begin
      fail("no bin of a first beat refused");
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
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
      end
    end
  end

  // Checks
  // History entry k holds the inputs of the cycle k + 1 cycles before the
  // one being checked.
  gate_t           gate_hist   [CHANNELS][HISTORY];
  logic  [SUB-1:0] flag_hist   [CHANNELS][HISTORY];
  logic  [SUB-1:0] confirm_hist[CHANNELS][HISTORY];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        for (int k = 0; k < HISTORY; k++) begin
          gate_hist[c][k]    = '0;
          flag_hist[c][k]    = '0;
          confirm_hist[c][k] = '1;
        end
      end
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        gate_t           gate_exp;
        logic  [SUB-1:0] conf_exp;
        gate_t           flag_beat;

        // Raw flags, two cycles after the beat
        flag_beat = gate_hist[c][FLAG_DELAY-1];
        if (flag[c].valid !== flag_beat.valid) begin
          fail($sformatf(
               "channel %0d cycle %0d: flag valid %0d, expected %0d",
               c,
               cycle,
               flag[c].valid,
               flag_beat.valid
               ));
        end else if (flag_beat.valid) begin
          flags_checked++;
          if (flag[c].coarse !== flag_beat.coarse || flag[c].flag !== flag_hist[c][FLAG_DELAY-1]) begin
            fail($sformatf(
                 "channel %0d cycle %0d: flag of coarse %0d is %b, expected coarse %0d %b",
                 c,
                 cycle,
                 flag[c].coarse,
                 flag[c].flag,
                 flag_beat.coarse,
                 flag_hist[c][FLAG_DELAY-1]
                 ));
          end
        end else begin
          // Idle flag beats are all zero
          idle_flags_checked++;
          if (flag[c] !== '0) begin
            fail($sformatf(
                 "channel %0d cycle %0d: idle flag with coarse %0d and flags %b",
                 c,
                 cycle,
                 flag[c].coarse,
                 flag[c].flag
                 ));
          end
        end

        // Delayed beat and its confirmations
        if (cfg.sp_mode == '0) begin
          gate_exp = gate_in[c];
          conf_exp = '1;
          if (confirm[c] !== '1) begin
            fail($sformatf("channel %0d cycle %0d: confirm %b with SP_MODE 0", c, cycle, confirm[c]
                 ));
          end
        end else begin
          gate_exp = gate_hist[c][SP_DELAY-1];
          conf_exp = confirm_hist[c][SP_DELAY-1];
        end
        if (gate_out[c].valid !== gate_exp.valid || (gate_exp.valid && gate_out[c] !== gate_exp)) begin
          fail($sformatf(
               "channel %0d cycle %0d: o_gate valid %0d coarse %0d, expected valid %0d coarse %0d%s",
               c,
               cycle,
               gate_out[c].valid,
               gate_out[c].coarse,
               gate_exp.valid,
               gate_exp.coarse,
               (gate_out[c].valid && gate_exp.valid && gate_out[c].coarse == gate_exp.coarse) ?
                             " with other fields" : ""
               ));
        end else if (gate_exp.valid) begin
          beats_checked++;
          for (int k = 0; k < SUB; k++) begin
            if (conf_exp[k]) confirmed_seen++;
            else refused_seen++;
            if (!conf_exp[k] && gate_exp.first) first_refused_seen++;
          end
          if (confirm[c] !== conf_exp) begin
            fail($sformatf(
                 "channel %0d cycle %0d: row %0d coarse %0d (bins %0d to %0d) confirm %b, expected %b",
                 c,
                 cycle,
                 gate_exp.phase.row,
                 gate_exp.coarse,
                 SUB * gate_exp.coarse,
                 SUB * gate_exp.coarse + SUB - 1,
                 confirm[c],
                 conf_exp
                 ));
          end
        end

        // Shift in the beat of this cycle
        for (int k = HISTORY - 1; k > 0; k--) begin
          gate_hist[c][k]    = gate_hist[c][k-1];
          flag_hist[c][k]    = flag_hist[c][k-1];
          confirm_hist[c][k] = confirm_hist[c][k-1];
        end
        gate_hist[c][0]    = gate_in[c];
        flag_hist[c][0]    = flag_exp[c];
        confirm_hist[c][0] = confirm_exp[c];
      end
    end
  end

endmodule
