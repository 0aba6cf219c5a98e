// Statistics unit testbench, checked every cycle against a model of the statistics rules
module tb_clm_stat;
  import clm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 6000000;
  // A line written in cycle t shows in the snapshots, PERIODS, the alarms and
  // the interrupt event in cycle t + 3, and a zone decision shows in the
  // ambient in the next cycle. These are the unit latencies of the design
  // description.
  localparam int SNAP_LATENCY = 3;
  localparam int RING = 8;
  localparam int MAX_SINGLES = SPADS * SUB;
  // Beats of a line of 510 shots
  localparam int WORST_BEATS = 510 * GATE_CYCLES;
  localparam longint LINE_SINGLES_LOW = longint'(1) << 26;
  localparam longint LINE_ACCEPTS_LOW = longint'(1) << 19;
  localparam int NONE = -1000;
  localparam int RANDOM_LINES = 160;

  // Counter limits. A period of 65535 lines with every pixel dark and every
  // echo saturated is the most that a legal period holds, so NORET and SAT
  // end it at these values, which the fields must hold without wrapping.
  localparam int LIMIT_LINES = 65535;
  localparam longint NORET_LIMIT = longint'(LIMIT_LINES) * ROWS;
  localparam longint SAT_LIMIT = NORET_LIMIT * ZONES;
  localparam int LIMIT_LINE_CYCLES = ROWS * ZONES + 12;
  localparam int unsigned LIMITS_WATCHDOG = LIMIT_LINES * LIMIT_LINE_CYCLES + 1000000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                                      rst_n;
  stat_cnt_t  [       NUM_CH-1:0]            cnt;
  logic       [       NUM_CH-1:0]            zone_load;
  logic       [       NUM_CH-1:0][AMB_W-1:0] ambient;
  logic       [        LANES-1:0]            res_valid;
  lane_res_t  [        LANES-1:0]            res;
  logic                                      line_written;
  logic       [STAT_PERIOD_W-1:0]            period;
  logic                                      restart;
  stat_thr_t  [       NUM_CH-1:0]            thr;
  logic       [       NUM_CH-1:0]            clr_noret;
  logic       [       NUM_CH-1:0]            clr_sat;
  stat_snap_t [       NUM_CH-1:0]            snap;
  logic       [       NUM_CH-1:0][AMB_W-1:0] amb_out;
  logic       [       NUM_CH-1:0]            alarm_noret;
  logic       [       NUM_CH-1:0]            alarm_sat;
  logic       [ STAT_COUNT_W-1:0]            periods;
  logic                                      irq_event;

  clm_stat u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cnt            (cnt),
      .i_zone_load      (zone_load),
      .i_ambient        (ambient),
      .i_res_valid      (res_valid),
      .i_res            (res),
      .i_line_written   (line_written),
      .i_period         (period),
      .i_restart        (restart),
      .i_thr            (thr),
      .i_alarm_clr_noret(clr_noret),
      .i_alarm_clr_sat  (clr_sat),
      .o_snap           (snap),
      .o_ambient        (amb_out),
      .o_alarm_noret    (alarm_noret),
      .o_alarm_sat      (alarm_sat),
      .o_periods        (periods),
      .o_irq_event      (irq_event)
  );

  int unsigned cycle = 0;
  int unsigned watchdog = WATCHDOG_CYCLES;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle);
    end
  end

  int errors = 0;

  // A fault that fails a check in every cycle would fill the disk
  localparam int ERROR_LIMIT = 10;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= ERROR_LIMIT) $fatal(1, "TEST FAILED: stopped after %0d errors", errors);
  endtask

  // Model of the statistics rules
  longint                                   m_line_singles          [NUM_CH] [2];
  longint                                   m_line_accepts          [NUM_CH] [2];
  bit                                       m_line_seen             [NUM_CH] [2] [ROWS];
  bit                                       m_line_echo             [NUM_CH] [2] [ROWS];
  int                                       m_line_sat              [NUM_CH] [2];
  bit                                       m_parity;
  int                                       m_lines;
  longint                                   m_singles               [NUM_CH];
  longint                                   m_accepts               [NUM_CH];
  longint                                   m_noret                 [NUM_CH];
  longint                                   m_sat                   [NUM_CH];
  bit                                       model_on = 1'b0;

  // Expected outputs of the current cycle, and changes due in later cycles
  stat_snap_t [      NUM_CH-1:0]            exp_snap;
  logic       [      NUM_CH-1:0][AMB_W-1:0] exp_amb;
  logic       [      NUM_CH-1:0]            exp_alarm_noret;
  logic       [      NUM_CH-1:0]            exp_alarm_sat;
  logic       [STAT_COUNT_W-1:0]            exp_periods;
  logic                                     exp_irq;
  bit                                       due_snap                [  RING];
  stat_snap_t [      NUM_CH-1:0]            due_data                [  RING];
  logic       [      NUM_CH-1:0]            due_noret               [  RING];
  logic       [      NUM_CH-1:0]            due_sat                 [  RING];

  // Scenario tallies, so that no check passes for want of its case
  int                                       n_lines = 0;
  int                                       n_counted = 0;
  int                                       n_period_ends = 0;
  int                                       n_alarm_sets = 0;
  int                                       n_alarm_kept = 0;
  int                                       n_alarm_cleared = 0;
  int                                       n_restarts = 0;
  int                                       n_restart_lines = 0;
  int                                       n_dropped = 0;
  int                                       n_singles_carry = 0;
  int                                       n_accepts_carry = 0;
  int                                       n_resets = 0;
  int                                       n_flash_lines = 0;
  int                                       n_wide_lines = 0;
  int                                       n_wide_accept_lines = 0;
  int                                       n_noret_rows = 0;
  int                                       n_periods_wrapped = 0;

  function automatic stat_snap_t model_snap(int ch);
    stat_snap_t s;
    s.singles = STAT_SINGLES_W'(m_singles[ch]);
    s.accepts = STAT_ACCEPTS_W'(m_accepts[ch]);
    s.noret   = STAT_NORET_W'(m_noret[ch]);
    s.sat     = STAT_SAT_W'(m_sat[ch]);
    return s;
  endfunction

  task automatic model_clear_period();
    m_lines = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      m_singles[ch] = 0;
      m_accepts[ch] = 0;
      m_noret[ch]   = 0;
      m_sat[ch]     = 0;
    end
  endtask

  task automatic model_reset();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int p = 0; p < 2; p++) begin
        m_line_singles[ch][p] = 0;
        m_line_accepts[ch][p] = 0;
        for (int r = 0; r < ROWS; r++) begin
          m_line_seen[ch][p][r] = 1'b0;
          m_line_echo[ch][p][r] = 1'b0;
        end
        m_line_sat[ch][p] = 0;
      end
    end
    model_clear_period();
    m_parity        = 1'b0;
    exp_snap        = '0;
    exp_amb         = '0;
    exp_alarm_noret = '0;
    exp_alarm_sat   = '0;
    exp_periods     = '0;
    exp_irq         = 1'b0;
    for (int i = 0; i < RING; i++) begin
      due_snap[i]  = 1'b0;
      due_data[i]  = '0;
      due_noret[i] = '0;
      due_sat[i]   = '0;
    end
  endtask

  // A line written in cycle n, taken against the period in force in that cycle
  task automatic model_line(int n);
    bit p = m_parity;
    bit done;
    int slot = (n + SNAP_LATENCY) % RING;
    m_parity = !m_parity;
    n_lines++;
    done = (period != 0) && (m_lines + 1 >= int'(period));
    if (period == 0 || (restart && !done)) begin
      if (restart && period != 0) n_restart_lines++;
      n_dropped++;
    end else begin
      n_counted++;
      if (restart) n_restart_lines++;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        longint old_noret = m_noret[ch];
        longint old_sat = m_sat[ch];
        if (m_line_singles[ch][p] >= LINE_SINGLES_LOW) n_wide_lines++;
        if (m_line_accepts[ch][p] >= LINE_ACCEPTS_LOW) n_wide_accept_lines++;
        m_singles[ch] += m_line_singles[ch][p];
        m_accepts[ch] += m_line_accepts[ch][p];
        begin
          int line_noret = 0;
          for (int r = 0; r < ROWS; r++) begin
            if (m_line_seen[ch][p][r] && !m_line_echo[ch][p][r]) line_noret++;
          end
          if (line_noret > 1) n_noret_rows++;
          m_noret[ch] += line_noret;
        end
        m_sat[ch] += m_line_sat[ch][p];
        if (thr[ch].noret != 0 && old_noret < thr[ch].noret && m_noret[ch] >= thr[ch].noret) begin
          due_noret[slot][ch] = 1'b1;
          n_alarm_sets++;
        end
        if (thr[ch].sat != 0 && old_sat < thr[ch].sat && m_sat[ch] >= thr[ch].sat) begin
          due_sat[slot][ch] = 1'b1;
          n_alarm_sets++;
        end
      end
      m_lines++;
      if (done) begin
        due_snap[slot] = 1'b1;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          due_data[slot][ch] = model_snap(ch);
          if (m_singles[ch] >= (longint'(1) << 26)) n_singles_carry++;
          if (m_accepts[ch] >= (longint'(1) << 19)) n_accepts_carry++;
        end
        n_period_ends++;
        model_clear_period();
      end
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      m_line_singles[ch][p] = 0;
      m_line_accepts[ch][p] = 0;
      for (int r = 0; r < ROWS; r++) begin
        m_line_seen[ch][p][r] = 1'b0;
        m_line_echo[ch][p][r] = 1'b0;
      end
      m_line_sat[ch][p] = 0;
    end
  endtask

  // Outputs of the cycle that ends at this edge, then the model steps
  always @(posedge clk) begin
    int n;
    int slot;
    n = int'(cycle);
    // Whole buses first, then each channel of one that differs
    if (model_on && (snap !== exp_snap || amb_out !== exp_amb)) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (snap[ch] !== exp_snap[ch])
          fail($sformatf(
               "channel %0d snapshot singles %0d accepts %0d noret %0d sat %0d, expected %0d %0d %0d %0d",
               ch,
               snap[ch].singles,
               snap[ch].accepts,
               snap[ch].noret,
               snap[ch].sat,
               exp_snap[ch].singles,
               exp_snap[ch].accepts,
               exp_snap[ch].noret,
               exp_snap[ch].sat
               ));
        if (amb_out[ch] !== exp_amb[ch])
          fail($sformatf("channel %0d ambient 0x%06h, expected 0x%06h", ch, amb_out[ch], exp_amb[ch]
               ));
      end
    end
    if (model_on) begin
      if (alarm_noret !== exp_alarm_noret)
        fail($sformatf("ALARM_NORET 0x%08h, expected 0x%08h", alarm_noret, exp_alarm_noret));
      if (alarm_sat !== exp_alarm_sat)
        fail($sformatf("ALARM_SAT 0x%08h, expected 0x%08h", alarm_sat, exp_alarm_sat));
      if (periods !== exp_periods)
        fail($sformatf("PERIODS %0d, expected %0d", periods, exp_periods));
      if (irq_event !== exp_irq)
        fail($sformatf("interrupt event %0b, expected %0b", irq_event, exp_irq));
    end

    if (rst_n !== 1'b1) begin
      model_reset();
      model_on = 1'b1;
    end else if (model_on) begin
      slot = (n + 1) % RING;

      // Gate beats and lane results into the line counts
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (cnt[ch].valid) begin
          m_line_singles[ch][cnt[ch].parity] += cnt[ch].singles;
          m_line_accepts[ch][cnt[ch].parity] += cnt[ch].accept;
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (res_valid[lane]) begin
          m_line_seen[res[lane].chan][res[lane].parity][res[lane].row] = 1'b1;
          if (res[lane].valid) m_line_echo[res[lane].chan][res[lane].parity][res[lane].row] = 1'b1;
          if (res[lane].saturated) m_line_sat[res[lane].chan][res[lane].parity]++;
        end
      end

      // Line end, then the restart, which follows a period end in the same cycle
      if (line_written) model_line(n);
      if (restart) begin
        n_restarts++;
        model_clear_period();
      end

      // Outputs of the next cycle
      if (zone_load != '0) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (zone_load[ch]) exp_amb[ch] = ambient[ch];
        end
      end
      if (clr_noret != '0 || clr_sat != '0) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (clr_noret[ch] && due_noret[slot][ch]) n_alarm_kept++;
          else if (clr_noret[ch] && exp_alarm_noret[ch]) n_alarm_cleared++;
          if (clr_sat[ch] && due_sat[slot][ch]) n_alarm_kept++;
          else if (clr_sat[ch] && exp_alarm_sat[ch]) n_alarm_cleared++;
        end
      end
      exp_alarm_noret = (exp_alarm_noret & ~clr_noret) | due_noret[slot];
      exp_alarm_sat   = (exp_alarm_sat & ~clr_sat) | due_sat[slot];
      exp_irq         = due_snap[slot] || (|due_noret[slot]) || (|due_sat[slot]);
      if (due_snap[slot]) begin
        exp_snap    = due_data[slot];
        exp_periods = exp_periods + 1'b1;
        if (exp_periods == '0) n_periods_wrapped++;
      end
      due_snap[slot]  = 1'b0;
      due_noret[slot] = '0;
      due_sat[slot]   = '0;
    end
  end

  // Stimulus settings, which the cases change between cycles
  int                            ev_pct              [    2];
  bit                            worst_rate = 1'b0;
  bit                            worst_line = 1'b0;
  bit                            worst_accept = 1'b1;
  int                            worst_extra = 0;
  bit                            worst_parity;
  lane_res_t                     res_queue           [LANES] [$];
  int                            res_pct = 70;
  bit                            rst_now = 1'b0;
  bit                            lw_now = 1'b0;
  bit                            restart_now = 1'b0;
  logic      [STAT_PERIOD_W-1:0] period_val = '0;
  logic      [STAT_PERIOD_W-1:0] period_new;
  stat_thr_t [       NUM_CH-1:0] thr_now = '0;
  logic      [       NUM_CH-1:0] clr_noret_now = '0;
  logic      [       NUM_CH-1:0] clr_sat_now = '0;
  bit                            tb_parity = 1'b0;
  // Rows of the lines driven, ROWS for a flash line
  int                            tb_rows = 1;

  // Inputs of each cycle, driven at the falling edge in its middle.
  // We drive from this one process rather than from a task that the cases
  // call, because Verilator copies a task into every place that calls it,
  // and each copy's nonblocking writes were checked in every cycle.
  always @(negedge clk) begin
    stat_cnt_t [NUM_CH-1:0]            beat;
    lane_res_t [ LANES-1:0]            lane_res;
    logic      [ LANES-1:0]            lane_valid;
    logic      [NUM_CH-1:0]            load;
    logic      [NUM_CH-1:0][AMB_W-1:0] amb;

    // Fields of a beat that is not valid carry noise
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (worst_rate) begin
        beat[ch].valid   = 1'b1;
        beat[ch].parity  = worst_parity;
        beat[ch].singles = SINGLES_W'(MAX_SINGLES);
        beat[ch].accept  = worst_accept;
      end else begin
        int pick;
        pick = $urandom_range(0, 1);
        beat[ch] = $bits(stat_cnt_t)'($urandom());
        beat[ch].valid = 1'b0;
        if (ev_pct[pick] == 0) pick = 1 - pick;
        if ($urandom_range(0, 99) < ev_pct[pick]) begin
          beat[ch].valid = 1'b1;
          beat[ch].parity = pick[0];
          beat[ch].singles = ($urandom_range(0, 7) == 0) ? SINGLES_W'(MAX_SINGLES) :
              SINGLES_W'($urandom_range(0, MAX_SINGLES));
          beat[ch].accept = 1'($urandom());
        end
      end
    end

    for (int lane = 0; lane < LANES; lane++) begin
      lane_valid[lane] = 1'b0;
      lane_res[lane]   = $bits(lane_res_t)'({$urandom(), $urandom()});
      if (res_queue[lane].size() != 0 && $urandom_range(0, 99) < res_pct) begin
        lane_valid[lane] = 1'b1;
        lane_res[lane]   = res_queue[lane].pop_front();
      end
    end

    for (int ch = 0; ch < NUM_CH; ch++) begin
      load[ch] = ($urandom_range(0, 49) == 0);
      amb[ch]  = AMB_W'($urandom());
    end

    rst_n        <= rst_now;
    cnt          <= beat;
    res_valid    <= lane_valid;
    res          <= lane_res;
    zone_load    <= load;
    ambient      <= amb;
    line_written <= lw_now;
    restart      <= restart_now;
    period       <= period_val;
    if (thr != thr_now) thr <= thr_now;
    clr_noret <= clr_noret_now;
    clr_sat   <= clr_sat_now;

    // STAT_PERIOD takes its new value in the cycle after the write
    if (restart_now) period_val = period_new;
    lw_now        = 1'b0;
    restart_now   = 1'b0;
    clr_noret_now = '0;
    clr_sat_now   = '0;
  end

  // One cycle, with the settings made before it. It returns at the rising
  // edge that ends the cycle, before the unit's registers take their new
  // values, so the outputs still show the cycle until the next tick.
  task automatic tick();
    @(posedge clk);
  endtask

  // Hooks of one line, at cycles relative to its line written pulse
  int                            h_restart_rel = NONE;
  int                            h_restart_period;
  int                            h_clr_rel = NONE;
  logic       [      NUM_CH-1:0] h_clr_noret;
  logic       [      NUM_CH-1:0] h_clr_sat;
  int                            h_same_rel = NONE;
  int                            h_pre = 0;
  int                            h_tail = 0;
  int                            h_noret_pct = 30;
  int                            h_sat_pct = 25;
  // Channels whose pixels get lane results
  logic       [      NUM_CH-1:0] result_channels = '1;
  logic       [      NUM_CH-1:0] h_force_noret = '0;
  logic       [      NUM_CH-1:0] h_force_echo = '0;
  // Outputs seen around the line written, index rel + 2 for rel = -2 to 5
  stat_snap_t [      NUM_CH-1:0] rel_snap             [8];
  logic       [      NUM_CH-1:0] rel_alarm_noret      [8];
  logic       [STAT_COUNT_W-1:0] rel_periods          [8];
  logic                          rel_irq              [8];

  task automatic clear_hooks();
    h_restart_rel = NONE;
    h_clr_rel     = NONE;
    h_clr_noret   = '0;
    h_clr_sat     = '0;
    h_same_rel    = NONE;
    h_pre         = 0;
    h_tail        = 0;
    h_force_noret = '0;
    h_force_echo  = '0;
  endtask

  // One line: its gate beats, its lane results with the next line's beats
  // alongside, the line written pulse and a tail
  task automatic run_line(int beats, int next_pct);
    bit p = tb_parity;
    int pre = (h_pre > 0) ? h_pre : $urandom_range(1, 4);
    int tail = (h_tail > 0) ? h_tail : $urandom_range(4, 8);

    ev_pct[p]    = $urandom_range(20, 100);
    ev_pct[!p]   = 0;
    worst_parity = p;
    worst_rate   = worst_line;
    repeat (beats) tick();
    worst_accept = 1'b0;
    repeat (worst_line ? worst_extra : 0) tick();
    worst_accept = 1'b1;
    worst_rate = 1'b0;

    ev_pct[p] = 0;
    ev_pct[!p] = next_pct;
    if (tb_rows > 1) n_flash_lines++;
    for (int row = 0; row < tb_rows; row++) begin
      for (int ch = 0; ch < NUM_CH; ch++)
      if (result_channels[ch]) begin
        bit none = h_force_noret[ch] || (!h_force_echo[ch] && $urandom_range(0, 99) < h_noret_pct);
        for (int z = 0; z < ZONES; z++) begin
          lane_res_t r = $bits(lane_res_t)'({$urandom(), $urandom()});
          r.flash     = (tb_rows > 1);
          r.row       = ROW_W'(row);
          r.chan      = CH_W'(ch);
          r.echo      = 2'(z);
          r.parity    = p;
          r.valid     = none ? 1'b0 : (h_force_echo[ch] && z == 0) ? 1'b1 : 1'($urandom());
          r.saturated = ($urandom_range(0, 99) < h_sat_pct);
          res_queue[ch%LANES].push_back(r);
        end
      end
    end
    while (res_queue[0].size() != 0 || res_queue[LANES-1].size() != 0) tick();

    // The line is written at least two cycles after its last result
    for (int rel = -pre; rel <= tail; rel++) begin
      if (rel == 0) lw_now = 1'b1;
      if (rel == h_restart_rel) begin
        restart_now = 1'b1;
        period_new  = STAT_PERIOD_W'(h_restart_period);
      end
      if (rel == h_clr_rel) begin
        clr_noret_now = h_clr_noret;
        clr_sat_now   = h_clr_sat;
      end
      if (rel == h_same_rel) begin
        ev_pct[p]  = 100;
        ev_pct[!p] = 0;
      end
      tick();
      if (rel >= -2 && rel <= 5) begin
        rel_snap[rel+2]        = snap;
        rel_alarm_noret[rel+2] = alarm_noret;
        rel_periods[rel+2]     = periods;
        rel_irq[rel+2]         = irq_event;
      end
    end
    ev_pct[0] = 0;
    ev_pct[1] = 0;
    tb_parity = !tb_parity;
    clear_hooks();
  endtask

  task automatic write_period_now(int value);
    restart_now = 1'b1;
    period_new  = STAT_PERIOD_W'(value);
    tick();
  endtask

  task automatic set_thresholds(int noret_max, int sat_max);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      thr_now[ch].noret = STAT_THR_W'($urandom_range(0, noret_max));
      thr_now[ch].sat   = STAT_THR_W'($urandom_range(0, sat_max));
    end
  endtask

  task automatic pulse_reset(int cycles);
    for (int lane = 0; lane < LANES; lane++) res_queue[lane].delete();
    ev_pct[0]  = 0;
    ev_pct[1]  = 0;
    rst_now    = 1'b0;
    period_val = '0;
    thr_now    = '0;
    repeat (cycles) tick();
    rst_now   = 1'b1;
    tb_parity = 1'b0;
    n_resets++;
    clear_hooks();
  endtask

  task automatic check_reset_values(string when);
    if (snap !== '0) fail({when, ": snapshots not at reset value"});
    if (amb_out !== '0) fail({when, ": ambient not at reset value"});
    if (alarm_noret !== '0 || alarm_sat !== '0) fail({when, ": alarms not at reset value"});
    if (periods !== '0) fail({when, ": PERIODS not at reset value"});
    if (irq_event !== 1'b0) fail({when, ": interrupt event out of reset"});
  endtask

  // Directed cases at their exact cycles
  // CNT_CLR reaches only the SINGLES and ACCEPTS registers of the channels
  // and the unit has no input for it, so its meeting with a period end has
  // no case here.

  // A snapshot read in the cycle the period ends returns the old snapshot
  task automatic case_snapshot_read();
    write_period_now(2);
    run_line(20, 50);
    h_tail = 5;
    run_line(20, 50);
    if (rel_snap[SNAP_LATENCY+1] !== rel_snap[0])
      fail("snapshot changed before the cycle after the period end");
    if (rel_periods[SNAP_LATENCY+2] !== rel_periods[SNAP_LATENCY+1] + 1'b1 ||
        rel_irq[SNAP_LATENCY+2] !== 1'b1)
      fail("period end not shown in the snapshot cycle");
  endtask

  // An alarm raised in the cycle its bit is cleared stays set, and a clear
  // of a bit already set in that cycle still clears it. The last channel
  // raises its alarm first, and channel 0 raises its own at the period end.
  task automatic case_alarm_clear();
    thr_now = '0;
    thr_now[0].noret = 1;
    thr_now[NUM_CH-1].noret = 1;
    write_period_now(3);
    h_force_noret[NUM_CH-1] = 1'b1;
    run_line(10, 30);
    if (rel_alarm_noret[SNAP_LATENCY+2][NUM_CH-1] !== 1'b1)
      fail("NORET alarm of the last channel not raised");
    write_period_now(2);
    h_force_echo = '1;
    run_line(10, 30);
    h_force_echo = '1;
    h_force_echo[0] = 1'b0;
    h_force_noret[0] = 1'b1;
    h_clr_rel = SNAP_LATENCY - 1;
    h_clr_noret = '1;
    h_tail = 5;
    run_line(10, 30);
    if (rel_alarm_noret[SNAP_LATENCY+2][0] !== 1'b1)
      fail("alarm lost to a clear in the cycle it was raised");
    if (NUM_CH > 1 && rel_alarm_noret[SNAP_LATENCY+2][NUM_CH-1] !== 1'b0)
      fail("alarm without a new event not cleared");
    if (rel_irq[SNAP_LATENCY+2] !== 1'b1) fail("no interrupt event for the alarm");
    alarm_clear_all();
  endtask

  task automatic alarm_clear_all();
    clr_noret_now = '1;
    clr_sat_now   = '1;
    tick();
  endtask

  // STAT_PERIOD written at a cycle relative to a line written, with
  // lines_before lines of the old period ahead of that line
  task automatic case_restart(int restart_rel, int old_period, int lines_before, int new_period);
    write_period_now(old_period);
    for (int l = 0; l < lines_before; l++) run_line(15, 60);
    h_restart_rel    = restart_rel;
    h_restart_period = new_period;
    h_pre            = 3;
    h_tail           = 6;
    run_line(15, 100);
    run_line(15, 60);
    run_line(15, 60);
  endtask

  // Gate beats of the written parity from the first cycle after the write,
  // which belong to the next line of that parity
  task automatic case_same_parity();
    write_period_now(2);
    h_same_rel = 1;
    h_tail     = 6;
    run_line(12, 100);
    run_line(12, 100);
    run_line(12, 100);
    run_line(12, 100);
  endtask

  // Lines at the worst rate, as many as carry both period counts past
  // their low parts, in one period
  task automatic case_worst_rate();
    longint per_line = longint'(WORST_BEATS) * MAX_SINGLES;
    int lines = int'(((longint'(1) << 26) + per_line - 1) / per_line);
    if (lines < 2) lines = 2;
    write_period_now(lines);
    worst_line = 1'b1;
    repeat (lines) run_line(WORST_BEATS, 0);
    worst_line = 1'b0;
  endtask

  // A flash line at the worst rate, whose singles and accepts pass the 26
  // and 19 bits of a line-mode line count, then flash lines with every pixel
  // dark, which count ROWS pixels with no return each
  task automatic case_worst_flash();
    longint legal = longint'(WORST_BEATS) * ROWS * MAX_SINGLES;

    // Where even the longest legal flash line stays below 2^26 singles, as
    // with four SPADs, we add beats with singles and no accept until the
    // line passes it. The unit has no bound on the beats of a line, and its
    // line counts are 26 + ROW_BITS bits wide whatever SPADS is.
    worst_extra = 0;
    if (legal < LINE_SINGLES_LOW)
      worst_extra = int'((LINE_SINGLES_LOW - legal) / MAX_SINGLES) + $urandom_range(1, 1000);
    $display("worst flash line: %0d beats, %0d more without accepts, %0d singles a channel",
             WORST_BEATS * ROWS, worst_extra, legal + longint'(worst_extra) * MAX_SINGLES);

    tb_rows = ROWS;
    write_period_now(1);
    worst_line = 1'b1;
    run_line(WORST_BEATS * ROWS, 0);
    worst_line = 1'b0;
    worst_extra = 0;
    thr_now = '0;
    thr_now[0].noret = STAT_THR_W'(2 * ROWS);
    write_period_now(3);
    for (int l = 0; l < 3; l++) begin
      h_force_noret = '1;
      run_line(10, 30);
    end
    if (rel_alarm_noret[SNAP_LATENCY+2][0] !== 1'b1)
      fail("NORET alarm of channel 0 not raised by two dark flash lines");
    alarm_clear_all();
    tb_rows = 1;
  endtask

  // Reset in mid-period, then with a line folding, and the outputs in the
  // first cycle after each
  task automatic case_reset();
    set_thresholds(2, 2);
    write_period_now(3);
    run_line(10, 40);
    run_line(10, 40);
    run_line(10, 40);
    run_line(10, 40);
    ev_pct[tb_parity] = 80;
    repeat (7) tick();
    pulse_reset(3);
    tick();
    check_reset_values("first cycle after a reset in mid-line");

    set_thresholds(1, 1);
    write_period_now(1);
    run_line(10, 40);
    h_tail = 1;
    run_line(10, 40);
    pulse_reset(1);
    tick();
    check_reset_values("first cycle after a reset with a period end in flight");
  endtask

  // Random lines, periods, thresholds, clears and restarts
  task automatic random_lines(int count);
    for (int l = 0; l < count; l++) begin
      int choice = $urandom_range(0, 99);
      if (choice < 12) begin
        int periods_list[7] = '{0, 1, 2, 3, 4, 7, 13};
        h_restart_rel    = $urandom_range(0, 4) - 2;
        h_restart_period = periods_list[$urandom_range(0, 6)];
        h_pre            = 4;
        h_tail           = 8;
      end else if (choice < 14) begin
        pulse_reset($urandom_range(1, 3));
        set_thresholds(3, 4);
        write_period_now($urandom_range(1, 4));
      end
      if ($urandom_range(0, 3) == 0) set_thresholds(3, 5);
      if ($urandom_range(0, 2) == 0) begin
        h_clr_rel = $urandom_range(0, 9) - 4;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          h_clr_noret[ch] = 1'($urandom());
          h_clr_sat[ch]   = 1'($urandom());
        end
        if (h_pre < 4) h_pre = 4;
        if (h_tail < 8) h_tail = 8;
      end
      h_noret_pct = $urandom_range(0, 60);
      h_sat_pct   = $urandom_range(0, 50);
      tb_rows     = (ROWS > 1 && $urandom_range(0, 1) == 1) ? ROWS : 1;
      run_line($urandom_range(1, 40), $urandom_range(0, 100));
    end
  endtask

  // Every directed case, random lines, and the worst rates
  task automatic run_unit();
    // Statistics off, then periods of one and of several lines
    set_thresholds(2, 3);
    for (int l = 0; l < 3; l++) run_line(20, 30);
    write_period_now(1);
    for (int l = 0; l < 4; l++) run_line(20, 30);
    write_period_now(3);
    for (int l = 0; l < 7; l++) run_line(20, 30);

    case_snapshot_read();
    case_alarm_clear();
    // Period end with the write, a line dropped by the write, a line in the
    // cycle after the write, and writes just after a period end
    case_restart(0, 2, 1, 3);
    case_restart(0, 3, 1, 2);
    case_restart(-1, 3, 1, 1);
    case_restart(1, 2, 1, 2);
    case_restart(2, 1, 0, 1);
    case_restart(-2, 2, 0, 0);
    case_restart(-1, 2, 0, 2);
    case_restart(0, 1, 0, 2);
    case_same_parity();
    case_reset();
    random_lines(RANDOM_LINES);
    tb_rows = 1;
    case_worst_rate();
    if (ROWS > 1) case_worst_flash();
    repeat (10) tick();

    $display("lines %0d, counted %0d, dropped %0d, period ends %0d, restarts %0d (%0d with a line)",
             n_lines, n_counted, n_dropped, n_period_ends, n_restarts, n_restart_lines);
    $display("alarms raised %0d, kept against a clear %0d, cleared %0d, resets %0d", n_alarm_sets,
             n_alarm_kept, n_alarm_cleared, n_resets);
    $display("period counts past the low part: singles %0d, accepts %0d", n_singles_carry,
             n_accepts_carry);
    if (n_period_ends < 20) fail("too few period ends");
    if (n_alarm_sets < 5) fail("too few alarms");
    if (n_alarm_kept < 1) fail("no alarm raised against a clear");
    if (n_alarm_cleared < 1) fail("no alarm cleared");
    if (n_restart_lines < 3) fail("too few lines written with a restart");
    if (n_singles_carry < 1 || n_accepts_carry < 1)
      fail("period counts never passed their low part");
    if (n_resets < 2) fail("too few resets");
    $display("flash lines %0d, lines with more than one dark pixel %0d", n_flash_lines,
             n_noret_rows);
    $display("channel lines past 26 bits of singles %0d, past 19 bits of accepts %0d",
             n_wide_lines, n_wide_accept_lines);
    if (ROWS > 1 && (n_flash_lines < 20 || n_noret_rows < 5))
      fail("too few flash lines or lines with several dark pixels");
    if (ROWS > 1 && n_wide_lines < NUM_CH)
      fail("line singles did not pass 26 bits in every channel");
    if (ROWS > 1 && n_wide_accept_lines < NUM_CH)
      fail("line accepts did not pass 19 bits in every channel");
  endtask

  // A line with one lane result and little else, three cycles long
  task automatic quick_line();
    lane_res_t r = $bits(lane_res_t)'({$urandom(), $urandom()});
    int ch = $urandom_range(0, NUM_CH - 1);
    r.flash  = 1'b0;
    r.row    = '0;
    r.chan   = CH_W'(ch);
    r.echo   = '0;
    r.parity = tb_parity;
    res_queue[ch%LANES].push_back(r);
    ev_pct[tb_parity]  = 50;
    ev_pct[!tb_parity] = 0;
    while (res_queue[ch%LANES].size() != 0) tick();
    ev_pct[0] = 0;
    ev_pct[1] = 0;
    tick();
    lw_now = 1'b1;
    tick();
    tb_parity = !tb_parity;
  endtask

  // One threshold near or at the top of its field, or off
  function automatic logic [STAT_THR_W-1:0] limit_threshold();
    case ($urandom_range(
        0, 5
    ))
      0: return '0;
      1: return '1;
      2: return '1 - 1'b1;
      3: return STAT_THR_W'($urandom_range(1, 1000));
      default: return STAT_THR_W'($urandom_range(1, 65535));
    endcase
  endfunction

  // Counter limits: a period of LIMIT_LINES lines, each with every pixel
  // dark and every echo saturated, alarms at thresholds up to the top of
  // their field and cleared now and then, so that a count past 16 bits
  // cannot raise one again unseen. Then PERIODS through its wrap.
  // Only two channels, one on each lane, get results, because a line of
  // every channel would take PIXELS * ZONES / 2 cycles. The others must
  // stay at zero.
  task automatic run_limits();
    int armed;
    int lines;
    int even;
    int odd;
    watchdog = LIMITS_WATCHDOG;
    even = 2 * $urandom_range(0, (NUM_CH - 1) / 2);
    odd = NUM_CH > 1 ? 2 * $urandom_range(0, NUM_CH / 2 - 1) + 1 : 0;
    result_channels = '0;
    result_channels[even] = 1'b1;
    result_channels[odd] = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      thr_now[ch].noret = limit_threshold();
      thr_now[ch].sat   = limit_threshold();
    end
    thr_now[even].noret = '1;
    thr_now[odd].sat = '1;
    armed = 0;
    for (int ch = 0; ch < NUM_CH; ch++)
      if (result_channels[ch]) armed += int'(thr_now[ch].noret != 0) + int'(thr_now[ch].sat != 0);
    $display("channels %0d and %0d at the limit, NORET thresholds %0d and %0d, SAT %0d and %0d",
             even, odd, thr_now[even].noret, thr_now[odd].noret, thr_now[even].sat,
             thr_now[odd].sat);

    write_period_now(LIMIT_LINES);
    tb_rows   = ROWS;
    res_pct   = 100;
    h_sat_pct = 100;
    for (int l = 0; l < LIMIT_LINES; l++) begin
      h_force_noret = '1;
      h_pre = 1;
      h_tail = (l == LIMIT_LINES - 1) ? 6 : 1;
      if (l % 4096 == 4095) begin
        h_clr_rel   = 0;
        h_clr_noret = '1;
        h_clr_sat   = '1;
      end
      run_line(1, 0);
      if (l % 16384 == 16383) $display("cycle %0d: %0d lines of the period", cycle, l + 1);
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      longint noret = result_channels[ch] ? NORET_LIMIT : 0;
      longint sat = result_channels[ch] ? SAT_LIMIT : 0;
      if (longint'(snap[ch].noret) != noret || longint'(snap[ch].sat) != sat)
        fail($sformatf(
             "channel %0d after the period: NORET %0d SAT %0d, expected %0d and %0d",
             ch,
             snap[ch].noret,
             snap[ch].sat,
             noret,
             sat
             ));
    end
    $display("period of %0d lines: NORET %0d in %0d bits, SAT %0d in %0d bits", LIMIT_LINES,
             snap[even].noret, STAT_NORET_W, snap[even].sat, STAT_SAT_W);
    $display("alarms armed %0d, raised %0d", armed, n_alarm_sets);
    if (n_alarm_sets != armed) fail("an armed alarm was not raised exactly once");
    if (n_period_ends != 1) fail("the long period did not end once");

    // The counts start again from zero after the period at the limit
    result_channels = '1;
    tb_rows = 1;
    h_sat_pct = 25;
    write_period_now(1);
    for (int l = 0; l < 3; l++) run_line(20, 30);

    // PERIODS through its wrap, a period of one line at a time
    lines = (1 << STAT_COUNT_W) - int'(exp_periods) + 3;
    for (int l = 0; l < lines; l++) quick_line();
    repeat (10) tick();
    $display("PERIODS wrapped %0d times, reads %0d", n_periods_wrapped, periods);
    if (n_periods_wrapped != 1) fail("PERIODS did not wrap once");
  endtask

  initial begin
    int seed;
    string test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "stat_unit";
    void'($urandom(seed));
    rst_n        = 1'b0;
    cnt          = '0;
    zone_load    = '0;
    ambient      = '0;
    res_valid    = '0;
    res          = '0;
    line_written = 1'b0;
    period       = '0;
    restart      = 1'b0;
    thr          = '0;
    clr_noret    = '0;
    clr_sat      = '0;
    ev_pct[0]    = 0;
    ev_pct[1]    = 0;
    clear_hooks();

    repeat (4) tick();
    rst_now = 1'b1;
    tick();
    check_reset_values("first cycle after reset");

    if (test_name == "stat_limits") run_limits();
    else if (test_name == "stat_unit") run_unit();
    else fail({"unknown test ", test_name});

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
