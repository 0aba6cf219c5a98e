// Front end unit testbench, gate beats against the range gate rule, per pixel row
module tb_clm_fe;
  import clm_pkg::*;

  localparam int unsigned SHOT_SPACING_MIN = 929;
  localparam int unsigned IDLE_CYCLES = 8;

  typedef logic [SPADS-1:0][SUB-1:0] hits_t;

  logic               clk = 1'b0;
  logic               rst_n;
  shot_t              shot;
  cfg_t               cfg;
  ch_cfg_t [ROWS-1:0] pix_cfg;
  hits_t              hit;
  gate_t              gate;
  logic               idle;

  always #1 clk = ~clk;

  clm_fe u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_shot   (shot),
      .i_cfg    (cfg),
      .i_pix_cfg(pix_cfg),
      .i_hit    (hit),
      .o_gate   (gate),
      .o_idle   (idle)
  );

  // Every driven hit, by cycle
  hits_t              hit_log           [int];
  int                 cycle = 0;
  int                 errors = 0;
  int                 beats_checked = 0;
  int                 hits_checked = 0;

  // Shots in flight
  int                 shot_fire         [$];
  int                 shot_offset       [$];
  logic   [SPADS-1:0] shot_mask         [$];
  phase_t             shot_phase        [$];
  bit                 scramble = 1'b0;
  int                 idle_checked = 0;
  int                 shots_sent = 0;
  int                 shots_done = 0;
  int                 latency = -1;
  int                 beat_index = 0;
  logic               in_gate = 1'b0;

  // A fault that fails a check in every cycle would fill the disk
  localparam int ERROR_LIMIT = 10;

  function automatic void fail(input string msg);
    errors++;
    $error("%s", msg);
    if (errors >= ERROR_LIMIT) $fatal(1, "TEST FAILED: stopped after %0d errors", errors);
  endfunction

  // Random hits with a density of 1 / 2^density_shift per bin
  int density_shift = 2;

  function automatic hits_t random_hits();
    hits_t value;
    for (int s = 0; s < SPADS; s++) begin
      for (int k = 0; k < SUB; k++) begin
        value[s][k] = ($urandom() & ((1 << density_shift) - 1)) == 0;
      end
    end
    return value;
  endfunction

  // One cycle: check the beat of this cycle, then drive the next one
  task automatic step(input logic fire, input logic [SUB_W-1:0] sub, input phase_t phase);
    hits_t next_hits;
    shot_t next_shot;
    @(posedge clk);
    check_idle();
    check_beat();
    cycle++;
    next_hits       = random_hits();
    hit_log[cycle]  = next_hits;
    next_shot       = '0;
    next_shot.fire  = fire;
    next_shot.sub   = sub;
    next_shot.phase = phase;
    hit  <= next_hits;
    shot <= next_shot;
    if (fire) begin
      shot_fire.push_back(cycle);
      shot_offset.push_back(int'(sub) + int'(pix_cfg[phase.row].t0));
      shot_mask.push_back(pix_cfg[phase.row].mask);
      shot_phase.push_back(phase);
      shots_sent++;
    end else if (scramble && shot_fire.size() != 0) begin
      // Settings of every row change inside the gate, which the latched
      // T0 and mask of the shot must not see
      for (int r = 0; r < ROWS; r++) begin
        pix_cfg[r].t0   <= T0_W'($urandom());
        pix_cfg[r].mask <= SPADS'($urandom());
      end
    end
  endtask

  // Idle only with no shot waiting and no beat left, the last beat included
  function automatic void check_idle();
    bit busy;
    busy = (shot_fire.size() != 0) && (shot_fire[0] != cycle) && !(gate.valid && gate.last);
    if (idle !== !busy) begin
      fail($sformatf("idle %b with %0d shots in flight", idle, shot_fire.size()));
    end
    idle_checked++;
  endfunction

  // Compare the beat seen in the current cycle with the gate rule
  function automatic void check_beat();
    int    gate_start;
    int    first_bin;
    hits_t expect_hits;
    if (!gate.valid) begin
      if (in_gate) begin
        fail($sformatf("gate stopped after %0d beats", beat_index));
        in_gate = 1'b0;
        void'(shot_fire.pop_front());
        void'(shot_offset.pop_front());
        void'(shot_mask.pop_front());
        void'(shot_phase.pop_front());
        shots_done++;
      end
      if (gate.hits != '0 || gate.first || gate.last) begin
        fail("hits or flags outside the gate");
      end
      return;
    end
    if (shot_fire.size() == 0) begin
      fail("gate beat without a shot");
      return;
    end
    if (!in_gate) begin
      in_gate    = 1'b1;
      beat_index = 0;
    end

    // G = 8F + D + T0, beat j holds gate bins 8j .. 8j+7
    gate_start = SUB * shot_fire[0] + shot_offset[0];
    first_bin  = gate_start + SUB * beat_index;
    if (latency < 0) begin
      latency = cycle - (first_bin >> SUB_W);
    end else if (cycle - (first_bin >> SUB_W) != latency) begin
      fail($sformatf(
           "beat %0d of shot %0d at latency %0d, earlier %0d",
           beat_index,
           shots_done,
           cycle - (first_bin >> SUB_W),
           latency
           ));
    end

    for (int s = 0; s < SPADS; s++) begin
      for (int k = 0; k < SUB; k++) begin
        int    bin;
        int    gate_bin;
        hits_t source;
        bin = first_bin + k;
        gate_bin = SUB * beat_index + k;
        source = hit_log.exists(bin >> SUB_W) ? hit_log[bin>>SUB_W] : '0;
        expect_hits[s][k] = source[s][bin&(SUB-1)] && shot_mask[0][s] && (gate_bin >= int'(cfg.blank));
      end
    end
    hits_checked += $countones(expect_hits);

    if (gate.hits != expect_hits) begin
      fail($sformatf(
           "shot %0d beat %0d: hits %h, expected %h", shots_done, beat_index, gate.hits, expect_hits
           ));
    end
    if (int'(gate.coarse) != beat_index || gate.first != (beat_index == 0)
        || gate.last != (beat_index == GATE_CYCLES - 1)) begin
      fail($sformatf(
           "shot %0d beat %0d: coarse %0d first %b last %b",
           shots_done,
           beat_index,
           gate.coarse,
           gate.first,
           gate.last
           ));
    end
    if (gate.phase != shot_phase[0]) begin
      fail($sformatf("shot %0d: phase %b, expected %b", shots_done, gate.phase, shot_phase[0]));
    end
    beats_checked++;

    if (beat_index == GATE_CYCLES - 1) begin
      in_gate = 1'b0;
      void'(shot_fire.pop_front());
      void'(shot_offset.pop_front());
      void'(shot_mask.pop_front());
      void'(shot_phase.pop_front());
      shots_done++;
    end else begin
      beat_index++;
    end
  endfunction

  // One shot and its gate, settings changed only while the front end is idle
  task automatic run_shot(input int t0, input int sub, input int blank,
                          input logic [SPADS-1:0] mask, input int spacing);
    phase_t phase;
    pix_cfg[0].t0   <= T0_W'(t0);
    pix_cfg[0].mask <= mask;
    cfg.blank       <= FINE_W'(blank);
    phase = phase_t'($urandom());
    phase.flash = 1'b0;
    phase.row = '0;
    step(1'b0, '0, '0);
    step(1'b1, SUB_W'(sub), phase);
    for (int i = 1; i < spacing; i++) begin
      step(1'b0, '0, '0);
    end
  endtask

  // Flash shot of one row, every row with settings of its own
  task automatic run_row_shot(input int row, input int sub, input int blank, input int spacing);
    phase_t phase;
    for (int r = 0; r < ROWS; r++) begin
      pix_cfg[r].t0   <= T0_W'($urandom());
      pix_cfg[r].mask <= SPADS'($urandom());
    end
    cfg.blank <= FINE_W'(blank);
    phase = phase_t'($urandom());
    phase.flash = 1'b1;
    phase.row = ROW_W'(row);
    step(1'b0, '0, '0);
    step(1'b1, SUB_W'(sub), phase);
    for (int i = 1; i < spacing; i++) begin
      step(1'b0, '0, '0);
    end
  endtask

  // Row r at the largest T0 and latest sub-phase, then row r + 1 at T0 0 one
  // spacing later, so the two gates come closest
  task automatic run_row_pair(input int row);
    phase_t phase;
    pix_cfg[row].t0     <= T0_W'(1023);
    pix_cfg[row+1].t0   <= '0;
    pix_cfg[row].mask   <= SPADS'($urandom());
    pix_cfg[row+1].mask <= SPADS'($urandom());
    cfg.blank           <= '0;
    phase = phase_t'($urandom());
    phase.flash = 1'b1;
    phase.row = ROW_W'(row);
    step(1'b0, '0, '0);
    step(1'b1, SUB_W'(SUB - 1), phase);
    for (int i = 1; i < SHOT_SPACING_MIN; i++) begin
      step(1'b0, '0, '0);
    end
    phase.row = ROW_W'(row + 1);
    step(1'b1, '0, phase);
  endtask

  task automatic drain();
    while (shots_done != shots_sent) begin
      step(1'b0, '0, '0);
    end
    repeat (IDLE_CYCLES) step(1'b0, '0, '0);
  endtask

  initial begin
    int t0_list[4];
    logic [SPADS-1:0] all_on;

    t0_list = '{0, 7, 8, 1023};
    all_on  = '1;
    rst_n   = 1'b0;
    shot    = '0;
    cfg     = '0;
    pix_cfg = '0;
    hit     = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) step(1'b0, '0, '0);

    // Every T0 corner with every sub-phase, all SPADs on, no blanking
    foreach (t0_list[i]) begin
      for (int sub = 0; sub < SUB; sub++) begin
        run_shot(t0_list[i], sub, 0, all_on, 1000);
        drain();
      end
    end

    // Masks and blanking, including the gate edges, at the shortest shot spacing
    density_shift = 1;
    foreach (t0_list[i]) begin
      for (int sub = 0; sub < SUB; sub += 3) begin
        int blank;
        case ($urandom_range(
            3
        ))
          0: blank = $urandom_range(7);
          1: blank = GATE_BINS - 1 - $urandom_range(7);
          default: blank = $urandom_range(GATE_BINS - 1);
        endcase
        run_shot(t0_list[i], sub, blank, SPADS'($urandom()), SHOT_SPACING_MIN);
      end
      drain();
    end

    // Random settings
    density_shift = 3;
    repeat (8) begin
      run_shot($urandom_range(1023), $urandom_range(7), $urandom_range(GATE_BINS - 1),
               SPADS'($urandom()), SHOT_SPACING_MIN + $urandom_range(100));
      drain();
    end

    // Flash rows in order with settings that change inside each gate, then
    // the closest pair of gates of every two neighbouring rows
    if (ROWS > 1) begin
      density_shift = 2;
      scramble = 1'b1;
      for (int k = 0; k < 4 * ROWS; k++) begin
        run_row_shot(k % ROWS, $urandom_range(7), $urandom_range(GATE_BINS - 1),
                     SHOT_SPACING_MIN + $urandom_range(40));
      end
      drain();
      scramble = 1'b0;
      for (int r = 0; r + 1 < ROWS; r++) begin
        run_row_pair(r);
        drain();
      end
    end

    if (idle_checked == 0) begin
      fail("idle flag never checked");
    end
    if (shots_done != shots_sent || beats_checked != shots_sent * GATE_CYCLES) begin
      fail(
          $sformatf(
          "%0d shots sent, %0d gates seen, %0d beats checked", shots_sent, shots_done, beats_checked
          ));
    end
    if (hits_checked == 0) begin
      fail("no hit passed the gate");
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
    repeat (200000) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
