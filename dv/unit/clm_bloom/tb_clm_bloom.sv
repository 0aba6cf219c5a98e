// Blooming suppression testbench: lane result rows checked against the marking rule
module tb_clm_bloom;
  import clm_pkg::*;

  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int ERROR_LIMIT = 10;
  // We fail a hand-over later than this after the later of the last echo of
  // its window and the hand-over of the pixel before it. The unit aims at
  // about six cycles, and the record bound of the specification leaves at
  // most this much. With two zones or more the lanes deliver at most one
  // pixel a cycle, and the bound also holds from the window's last echo
  // alone.
  localparam int LATENCY_LIMIT = 12;
  localparam int IDLE_LIMIT = 32;
  localparam int HANDOVER_TIMEOUT = 2000;
  localparam int LANE_SPACING = 16;

  // Echo fields a lane can deliver (Ranging arithmetic)
  localparam int INTEN_MAX = 127680;
  localparam int RANGE_MIN = -72704;
  localparam int RANGE_MAX = 1648382;
  localparam int SRC_MIN_MAX = (1 << INTENSITY_W) - 1;

  localparam int LANE_PIXELS = (NUM_CH + 1) / 2;
  localparam int MAX_ITEMS = ROWS * LANE_PIXELS * ZONES + ZONES;

  typedef struct {
    bit valid;
    bit sat;
    int range;
    int inten;
  } echo_t;

  typedef struct {
    int mode;
    int radius;
    int shift;
    int tol;
    int src_min;
  } bl_set_t;

  typedef enum int {
    STYLE_LOCKSTEP = 0,
    STYLE_SHIFTED  = 1,
    STYLE_APART    = 2,
    STYLE_FULL     = 3,
    STYLE_BURST    = 4
  } style_e;

  logic clk = 1'b0;
  logic rst_pin;
  logic rst_n;
  logic port_rst_n;

  always #5 clk = ~clk;

  clm_tb_reset u_reset (
      .i_clk       (clk),
      .i_rst_pin   (rst_pin),
      .o_rst_n     (rst_n),
      .o_port_rst_n(port_rst_n)
  );

  cfg_t                  cfg;
  logic      [LANES-1:0] res_valid;
  lane_res_t [LANES-1:0] res;
  logic                  final_valid;
  bl_final_t             final_pixel;
  logic                  idle;

  clm_bloom u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_port_rst_n (port_rst_n),
      .i_cfg        (cfg),
      .i_res_valid  (res_valid),
      .i_res        (res),
      .o_final_valid(final_valid),
      .o_final      (final_pixel),
      .o_idle       (idle)
  );

  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle);
  end

  int errors = 0;

  // A fault that fails a check in every cycle would fill the disk
  function automatic void fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= ERROR_LIMIT) $fatal(1, "TEST FAILED: stopped after %0d errors", errors);
  endfunction

  // Model of the rule

  function automatic bit is_source(echo_t e, bl_set_t s);
    return e.valid && (e.sat || e.inten >= s.src_min);
  endfunction

  function automatic longint distance(int a, int b);
    longint d;
    d = longint'(a) - longint'(b);
    return (d < 0) ? -d : d;
  endfunction

  function automatic bit near(int a, int b, bl_set_t s);
    return distance(a, b) <= 256 * longint'(s.tol);
  endfunction

  function automatic bit fainter(int victim, int source, bl_set_t s);
    return (longint'(victim) << s.shift) < longint'(source);
  endfunction

  function automatic bit marks(echo_t victim, echo_t source, bl_set_t s);
    return victim.valid && is_source(source, s) && near(victim.range, source.range, s) &&
        fainter(victim.inten, source.inten, s);
  endfunction

  function automatic bit in_reach(int c, int n, bl_set_t s);
    return n >= 0 && n < int'(NUM_CH) && n != c && n >= c - s.radius && n <= c + s.radius;
  endfunction

  // Echoes of the rows of one line, and the marks of the model
  echo_t line_echo[ROWS][NUM_CH][ZONES];
  bit    line_mark[ROWS][NUM_CH][ZONES];

  function automatic void model_row(int r, bl_set_t s);
    for (int c = 0; c < int'(NUM_CH); c++) begin
      for (int z = 0; z < int'(ZONES); z++) begin
        line_mark[r][c][z] = 1'b0;
        for (int n = c - s.radius; n <= c + s.radius; n++) begin
          if (in_reach(c, n, s)) begin
            for (int k = 0; k < int'(ZONES); k++) begin
              if (marks(line_echo[r][c][z], line_echo[r][n][k], s)) line_mark[r][c][z] = 1'b1;
            end
          end
        end
      end
    end
  endfunction

  // Rows handed to the monitor, two at a time: the one being handed over
  // and the next one, which may start in the cycle after its last pixel
  echo_t               ctx_echo              [2]              [NUM_CH] [ZONES];
  logic    [ZONES-1:0] ctx_mark              [2]              [NUM_CH];
  bl_set_t             ctx_set               [2];
  int                  ctx_row               [2];
  int                  ctx_parity            [2];

  // Counts of the cases that occurred in rows handed over whole
  int                  rows_mode             [3] = '{0, 0, 0};
  int                  rows_flash = 0;
  int                  pixels_handed = 0;
  int                  marks_seen = 0;
  int                  chains = 0;
  int                  edge_marks = 0;
  int                  far_marks = 0;
  int                  cross_slot_marks = 0;
  int                  sat_only_marks = 0;
  int                  tol_in = 0;
  int                  tol_out = 0;
  int                  shift_in = 0;
  int                  shift_out = 0;
  int                  src_in = 0;
  int                  src_out = 0;
  int                  own_pixel = 0;
  int                  invalid_near = 0;
  int                  same_cycle = 0;
  int                  cleared_marks = 0;
  int                  echoes_mode0 = 0;
  int                  max_latency = -1;
  int                  max_turn_latency = -1;
  int                  burst_rows = 0;
  int                  waited_turns = 0;
  int                  max_idle_wait = 0;
  int                  resets = 0;
  int                  back_to_back = 0;

  // A boundary pair counts only where it decides the mark: an inner pair is
  // the one pair that marks its echo, an outer pair leaves its echo unmarked.
  function automatic void count_row(int k);
    bl_set_t s;
    s = ctx_set[k];
    rows_mode[s.mode]++;
    if (ctx_row[k] > 0) rows_flash++;
    for (int c = 0; c < int'(NUM_CH); c++) begin
      for (int z = 0; z < int'(ZONES); z++) begin
        echo_t victim;
        bit    marked;
        int    pairs;
        bit    close_pair;
        bit    chain;
        bit    other_slot;
        bit    sat_only;
        victim     = ctx_echo[k][c][z];
        marked     = ctx_mark[k][c][z];
        pairs      = 0;
        close_pair = 1'b0;
        chain      = 1'b0;
        other_slot = 1'b0;
        sat_only   = 1'b0;
        for (int n = c - s.radius; n <= c + s.radius; n++) begin
          if (in_reach(c, n, s)) begin
            for (int j = 0; j < int'(ZONES); j++) begin
              echo_t source;
              source = ctx_echo[k][n][j];
              if (marks(victim, source, s)) begin
                pairs++;
                if (n == c - 1 || n == c + 1) close_pair = 1'b1;
                if (ctx_mark[k][n][j]) chain = 1'b1;
                if (j != z) other_slot = 1'b1;
                if (source.sat && source.inten < s.src_min) sat_only = 1'b1;
              end
            end
          end
        end
        for (int n = c - s.radius; n <= c + s.radius; n++) begin
          if (in_reach(c, n, s)) begin
            for (int j = 0; j < int'(ZONES); j++) begin
              echo_t  source;
              longint spread;
              bit     close;
              bit     dim;
              source = ctx_echo[k][n][j];
              spread = distance(victim.range, source.range);
              close  = near(victim.range, source.range, s);
              dim    = fainter(victim.inten, source.inten, s);
              if (victim.valid && is_source(source, s)) begin
                if (spread == 256 * s.tol && dim && pairs == 1) tol_in++;
                if (spread == 256 * s.tol + 1 && dim && !marked) tol_out++;
                if ((longint'(victim.inten) << s.shift) == source.inten - 1 && close && pairs == 1)
                  shift_in++;
                if ((longint'(victim.inten) << s.shift) == source.inten && close && !marked)
                  shift_out++;
                if (!source.sat && source.inten == s.src_min && close && dim && pairs == 1)
                  src_in++;
              end
              if (victim.valid && source.valid && !source.sat && source.inten == s.src_min - 1 &&
                  close && dim && !marked)
                src_out++;
              if (!victim.valid && is_source(source, s) && near(0, source.range, s)) invalid_near++;
            end
          end
        end
        for (int j = 0; j < int'(ZONES); j++) begin
          if (j != z && !marked && marks(victim, ctx_echo[k][c][j], s)) own_pixel++;
        end
        if (marked) begin
          marks_seen++;
          if (s.mode >= 2) cleared_marks++;
          if (chain) chains++;
          if (c == 0 || c == int'(NUM_CH) - 1) edge_marks++;
          if (!close_pair) far_marks++;
          if (other_slot) cross_slot_marks++;
          if (sat_only) sat_only_marks++;
        end
      end
    end
  endfunction

  // Monitor
  // The driver counts the rows it starts with a nonblocking update, so the
  // monitor sees a new row from the cycle of its first echo on.
  int     rows_started = 0;
  int     rows_done = 0;
  int     next_pixel = 0;
  bit     busy = 1'b0;
  int     slots_seen         [2] [NUM_CH];
  longint arrival            [2] [NUM_CH];
  int     row_pairs          [2];
  longint last_handover = -2;

  function automatic void monitor_clear(int k);
    for (int c = 0; c < int'(NUM_CH); c++) begin
      slots_seen[k][c] = 0;
      arrival[k][c]    = 0;
    end
    row_pairs[k] = 0;
  endfunction

  function automatic void check_final();
    int        k;
    int        c;
    bl_set_t   s;
    longint    last;
    longint    turn;
    bit        ready;
    bl_final_t want;
    if (rows_done >= rows_started) begin
      fail($sformatf("hand-over of channel %0d with no row in progress", final_pixel.chan));
      return;
    end
    k    = rows_done % 2;
    c    = next_pixel;
    s    = ctx_set[k];
    want = '0;
    want.parity = 1'(ctx_parity[k]);
    want.row = ROW_W'(ctx_row[k]);
    want.chan = CH_W'(c);
    want.mark = ctx_mark[k][c];
    want.clear = s.mode >= 2;
    if (final_pixel !== want) begin
      fail($sformatf(
           "row %0d channel %0d: handed over parity %0d row %0d channel %0d mark %b clear %0d, expected parity %0d row %0d channel %0d mark %b clear %0d",
           ctx_row[k],
           c,
           final_pixel.parity,
           final_pixel.row,
           final_pixel.chan,
           final_pixel.mark,
           final_pixel.clear,
           want.parity,
           want.row,
           want.chan,
           want.mark,
           want.clear
           ));
    end

    // Final and within the latency bound
    last  = 0;
    ready = 1'b1;
    for (int n = c - s.radius; n <= c + s.radius; n++) begin
      if (n >= 0 && n < int'(NUM_CH)) begin
        if (slots_seen[k][n] != int'(ZONES)) ready = 1'b0;
        else if (arrival[k][n] > last) last = arrival[k][n];
      end
    end
    if (!ready) begin
      fail($sformatf("row %0d channel %0d handed over before it is final", ctx_row[k], c));
    end else begin
      turn = (c > 0 && last_handover > last) ? last_handover : last;
      if (c > 0 && last_handover > last + 1) waited_turns++;
      if (int'(cycle - last) > max_latency) max_latency = int'(cycle - last);
      if (int'(cycle - turn) > max_turn_latency) max_turn_latency = int'(cycle - turn);
      if (cycle - turn > LATENCY_LIMIT) begin
        fail($sformatf(
             "row %0d channel %0d handed over %0d cycles after its turn, bound %0d",
             ctx_row[k],
             c,
             cycle - turn,
             LATENCY_LIMIT
             ));
      end
      if (ZONES > 1 && cycle - last > LATENCY_LIMIT) begin
        fail($sformatf(
             "row %0d channel %0d handed over %0d cycles after its last echo, bound %0d",
             ctx_row[k],
             c,
             cycle - last,
             LATENCY_LIMIT
             ));
      end
    end

    pixels_handed++;

    last_handover = cycle;
    next_pixel++;
    if (next_pixel == int'(NUM_CH)) begin
      count_row(k);
      same_cycle += row_pairs[k];
      monitor_clear(k);
      next_pixel = 0;
      rows_done++;
      busy = 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_pin !== 1'b1 || rst_n !== 1'b1) begin
      rows_done  = rows_started;
      next_pixel = 0;
      busy       = 1'b0;
      monitor_clear(0);
      monitor_clear(1);
    end else if ($isunknown({final_valid, idle})) begin
      fail("o_final_valid or o_idle unknown");
    end else if (cfg.bl_mode == '0) begin
      if (idle !== 1'b1) fail("o_idle low with BL_MODE 0");
      if (final_valid === 1'b1) fail("hand-over with BL_MODE 0");
      for (int lane = 0; lane < int'(LANES); lane++) begin
        if (res_valid[lane]) echoes_mode0++;
      end
    end else begin
      int k;
      if (busy && idle === 1'b1) fail("o_idle high while a row is held");
      if (final_valid === 1'b1 && idle === 1'b1) fail("o_idle high with a hand-over");

      // Echoes
      k = (rows_started + 1) % 2;
      for (int lane = 0; lane < int'(LANES); lane++) begin
        if (res_valid[lane]) begin
          int c;
          c = int'(res[lane].chan);
          if (rows_started == rows_done) begin
            fail("echo with no row started");
          end else begin
            if (!busy && cycle == last_handover + 1) back_to_back++;
            slots_seen[k][c]++;
            if (slots_seen[k][c] == int'(ZONES)) arrival[k][c] = cycle;
            busy = 1'b1;
          end
        end
      end
      if (&res_valid && rows_started > rows_done) begin
        int    c0;
        int    c1;
        echo_t e0;
        echo_t e1;
        c0 = int'(res[0].chan);
        c1 = int'(res[1].chan);
        e0 = ctx_echo[k][c0][res[0].echo];
        e1 = ctx_echo[k][c1][res[1].echo];
        if ((c0 == c1 + 1 || c1 == c0 + 1) && (marks(
                e0, e1, ctx_set[k]
            ) || marks(
                e1, e0, ctx_set[k]
            )))
          row_pairs[k]++;
      end

      if (final_valid === 1'b1) check_final();
    end
  end

  // Stimulus

  int line_count = 0;
  int force_style = -1;
  bit prompt = 1'b0;

  function automatic lane_res_t idle_result();
    lane_res_t r;
    r       = lane_res_t'({$urandom(), $urandom(), $urandom()});
    r.valid = 1'b0;
    return r;
  endfunction

  function automatic lane_res_t make_result(int r, int c, int z, bit flash);
    lane_res_t res_out;
    echo_t     e;
    e                 = line_echo[r][c][z];
    res_out           = '0;
    res_out.flash     = flash;
    res_out.row       = ROW_W'(flash ? r : 0);
    res_out.chan      = CH_W'(c);
    res_out.echo      = 2'(z);
    res_out.parity    = line_count[0];
    res_out.valid     = e.valid;
    res_out.saturated = e.sat;
    res_out.range     = RANGE_W'(e.range);
    res_out.intensity = INTENSITY_W'(e.inten);
    res_out.width     = e.valid ? WIDTH_W'($urandom_range(1, DATA_BINS)) : '0;
    res_out.conf      = e.valid ? CONF_W'($urandom_range(0, 99)) : '0;
    return res_out;
  endfunction

  // Lane schedules, in cycles from the start of the batch
  int sched_time[    LANES] [MAX_ITEMS];
  int sched_chan[    LANES] [MAX_ITEMS];
  int sched_echo[    LANES] [MAX_ITEMS];
  int sched_row [    LANES] [MAX_ITEMS];
  int sched_n   [    LANES];
  int common    [MAX_ITEMS];

  function automatic int extra_gap(style_e style);
    int pick;
    if (style == STYLE_FULL || style == STYLE_BURST) return 0;
    pick = $urandom_range(0, 99);
    if (pick < 50) return 0;
    if (pick < 85) return $urandom_range(1, 20);
    if (pick < 97) return $urandom_range(21, 120);
    return $urandom_range(121, 400);
  endfunction

  function automatic void make_schedule(int first_row, int rows, style_e style);
    int t;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      int n;
      n = 0;
      for (int r = first_row; r < first_row + rows; r++) begin
        for (int c = lane; c < int'(NUM_CH); c += LANES) begin
          for (int z = 0; z < int'(ZONES); z++) begin
            sched_chan[lane][n] = c;
            sched_echo[lane][n] = z;
            sched_row[lane][n]  = r;
            n++;
          end
        end
      end
      sched_n[lane] = n;
    end

    if (style == STYLE_LOCKSTEP || style == STYLE_SHIFTED) begin
      // One list of times for both lanes. Shifted, lane 1 takes the times of
      // the next pixel of lane 0, so channels 2j+1 and 2j+2 meet.
      t = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(0, 8);
      for (int i = 0; i < sched_n[0] + int'(ZONES); i++) begin
        common[i] = t;
        t += LANE_SPACING + extra_gap(style);
      end
      for (int i = 0; i < sched_n[0]; i++) sched_time[0][i] = common[i];
      for (int i = 0; i < sched_n[1]; i++) begin
        sched_time[1][i] = common[(style==STYLE_SHIFTED)?i+int'(ZONES) : i];
      end
    end else if (style == STYLE_BURST) begin
      // As fast as the lane contract allows: an invalid echo in the cycle
      // after any result, a valid echo LANE_SPACING cycles after the last
      // valid one. With one zone both lanes can then deliver a pixel a cycle.
      for (int lane = 0; lane < int'(LANES); lane++) begin
        int last_valid;
        t = $urandom_range(0, 3);
        last_valid = -LANE_SPACING;
        for (int i = 0; i < sched_n[lane]; i++) begin
          if (line_echo[sched_row[lane][i]][sched_chan[lane][i]][sched_echo[lane][i]].valid) begin
            if (t < last_valid + LANE_SPACING) t = last_valid + LANE_SPACING;
            last_valid = t;
          end
          sched_time[lane][i] = t;
          t++;
        end
      end
    end else begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        t = (style == STYLE_FULL) ? $urandom_range(0, LANE_SPACING - 1) :
            ($urandom_range(0, 3) == 0) ? $urandom_range(0, 300) : $urandom_range(0, 40);
        for (int i = 0; i < sched_n[lane]; i++) begin
          sched_time[lane][i] = t;
          t += LANE_SPACING + extra_gap(style);
        end
      end
    end

    // A prompt batch starts in its first cycle
    if (prompt) begin
      int first;
      first = sched_time[0][0];
      if (sched_n[1] > 0 && sched_time[1][0] < first) first = sched_time[1][0];
      for (int lane = 0; lane < int'(LANES); lane++) begin
        for (int i = 0; i < sched_n[lane]; i++) sched_time[lane][i] -= first;
      end
    end
  endfunction

  // Hand-overs seen by the driver, counted at the same edges as the monitor
  int handed = 0;

  task automatic tick();
    @(posedge clk);
    if (final_valid === 1'b1) handed++;
  endtask

  // Drives the scheduled results. With stop_at above 0 the batch is cut by
  // a reset once that many results are out.
  task automatic drive(bit flash, int stop_at, output bit stopped);
    int idx[LANES];
    int t;
    stopped = 1'b0;
    for (int lane = 0; lane < int'(LANES); lane++) idx[lane] = 0;
    t = 0;
    while (idx[0] < sched_n[0] || idx[1] < sched_n[1]) begin
      logic      [LANES-1:0] valid;
      lane_res_t [LANES-1:0] beat;
      valid = '0;
      for (int lane = 0; lane < int'(LANES); lane++) begin
        beat[lane] = idle_result();
        if (idx[lane] < sched_n[lane] && sched_time[lane][idx[lane]] == t) begin
          valid[lane] = 1'b1;
          beat[lane] = make_result(
              sched_row[lane][idx[lane]],
              sched_chan[lane][idx[lane]],
              sched_echo[lane][idx[lane]],
              flash
          );
          idx[lane]++;
        end
      end
      res_valid <= valid;
      res       <= beat;
      tick();
      t++;
      if (stop_at > 0 && idx[0] + idx[1] >= stop_at) begin
        stopped = 1'b1;
        break;
      end
    end
    res_valid <= '0;
    res       <= {idle_result(), idle_result()};
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (idle !== 1'b1 && waited <= IDLE_LIMIT) begin
      tick();
      waited++;
    end
    if (idle !== 1'b1)
      fail($sformatf("o_idle still low %0d cycles after the last hand-over", waited));
    if (waited > max_idle_wait) max_idle_wait = waited;
  endtask

  task automatic apply(bl_set_t s, bit flash);
    cfg_t                                         next;
    logic [(($bits(cfg_t) + 31) / 32) * 32 - 1:0] noise;
    wait_idle();
    // Fields the unit does not use are random
    for (int i = 0; i < $bits(noise); i += 32) noise[i+:32] = $urandom();
    next            = noise[$bits(cfg_t)-1:0];
    next.flash      = flash;
    next.bl_mode    = BL_MODE_W'(s.mode);
    next.bl_radius  = BL_RADIUS_W'(s.radius);
    next.bl_shift   = BL_SHIFT_W'(s.shift);
    next.bl_tol     = BL_TOL_W'(s.tol);
    next.bl_src_min = INTENSITY_W'(s.src_min);
    cfg <= next;
    tick();
  endtask

  task automatic gap(int most);
    int count;
    count = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(0, most);
    repeat (count) tick();
  endtask

  task automatic pulse_reset();
    bl_set_t s;
    rst_pin   <= 1'b0;
    res_valid <= '0;
    repeat ($urandom_range(1, 4)) tick();
    s = '{RST_BL_MODE, RST_BL_RADIUS, RST_BL_SHIFT, RST_BL_TOL, RST_BL_SRC_MIN};
    cfg.bl_mode    <= BL_MODE_W'(s.mode);
    cfg.bl_radius  <= BL_RADIUS_W'(s.radius);
    cfg.bl_shift   <= BL_SHIFT_W'(s.shift);
    cfg.bl_tol     <= BL_TOL_W'(s.tol);
    cfg.bl_src_min <= INTENSITY_W'(s.src_min);
    rst_pin        <= 1'b1;
    while (rst_n !== 1'b1) tick();
    handed     = 0;
    line_count = 0;
    resets++;
    wait_idle();
  endtask

  // One line: every row in turn, each handed over whole before the next
  // starts. With BL_MODE 0 the lanes run through the rows apart.
  task automatic run_line(bl_set_t s, bit flash, int stop_row, int stop_at);
    int rows;
    bit stopped;
    rows = flash ? int'(ROWS) : 1;
    apply(s, flash);
    if (s.mode == 0) begin
      make_schedule(0, rows, ($urandom_range(0, 1) == 0) ? STYLE_APART : STYLE_FULL);
      drive(flash, 0, stopped);
      rows_mode[0] += rows;
    end else begin
      for (int r = 0; r < rows; r++) begin
        int k;
        int waited;
        k = rows_started % 2;
        model_row(r, s);
        for (int c = 0; c < int'(NUM_CH); c++) begin
          for (int z = 0; z < int'(ZONES); z++) begin
            ctx_echo[k][c][z] = line_echo[r][c][z];
            ctx_mark[k][c][z] = line_mark[r][c][z];
          end
        end
        ctx_set[k]    = s;
        ctx_row[k]    = flash ? r : 0;
        ctx_parity[k] = line_count % 2;
        rows_started <= rows_started + 1;
        begin
          style_e style;
          style = style_e'((force_style >= 0) ? force_style : $urandom_range(0, 4));
          if (style == STYLE_BURST) burst_rows++;
          make_schedule(r, 1, style);
        end
        handed = 0;
        drive(flash, (r == stop_row) ? stop_at : 0, stopped);
        if (stopped) begin
          pulse_reset();
          return;
        end
        waited = 0;
        while (handed < int'(NUM_CH)) begin
          tick();
          waited++;
          if (waited > HANDOVER_TIMEOUT) begin
            $fatal(1, "TEST FAILED: row %0d has %0d of %0d pixels handed over after %0d cycles",
                   ctx_row[k], handed, NUM_CH, waited);
          end
        end
        prompt = $urandom_range(0, 1);
        if (!prompt) gap(40);
      end
      prompt = 1'b0;
    end
    line_count++;
  endtask

  // Random rows

  function automatic int random_range();
    return $urandom_range(0, RANGE_MAX - RANGE_MIN) + RANGE_MIN;
  endfunction

  // Keeps a drawn range inside what a lane can deliver
  function automatic int clip_range(longint r);
    if (r < RANGE_MIN) return RANGE_MIN;
    if (r > RANGE_MAX) return RANGE_MAX;
    return int'(r);
  endfunction

  function automatic int random_inten();
    int top;
    top = $urandom_range(0, 16);
    return $urandom_range(1, (top == 16) ? INTEN_MAX : (2 << top) - 1);
  endfunction

  function automatic echo_t invalid_echo(bit sat);
    echo_t e;
    e.valid = 1'b0;
    e.sat   = sat;
    e.range = 0;
    e.inten = 0;
    return e;
  endfunction

  function automatic echo_t valid_echo(bit sat, int range, int inten);
    echo_t e;
    e.valid = 1'b1;
    e.sat   = sat;
    e.range = range;
    e.inten = inten;
    return e;
  endfunction

  // A source of at least the given intensity, saturated where the intensity
  // alone would not make it one
  function automatic echo_t source_echo(int inten, bl_set_t s);
    bit sat;
    sat = inten < s.src_min || $urandom_range(0, 3) == 0;
    return valid_echo(sat, random_range(), inten);
  endfunction

  function automatic int near_offset(bl_set_t s);
    int reach;
    reach = 256 * s.tol;
    case ($urandom_range(
        0, 3
    ))
      0: return $urandom_range(0, reach);
      1: return reach;
      2: return reach + 1;
      default: return $urandom_range(0, reach + 2000);
    endcase
  endfunction

  function automatic int pick_slot();
    return $urandom_range(0, ZONES - 1);
  endfunction

  function automatic int pick_neighbour(int c, bl_set_t s);
    int n;
    do begin
      n = c + (($urandom_range(0, 1) == 0) ? -1 : 1) * $urandom_range(1, s.radius);
    end while (n < 0 || n >= int'(NUM_CH));
    return n;
  endfunction

  // A source and an echo on a boundary of one term, the other term met
  function automatic void inject_pair(int r, bl_set_t s);
    int    c;
    int    n;
    int    kind;
    int    sign;
    int    reach;
    echo_t source;
    echo_t victim;
    c            = $urandom_range(0, NUM_CH - 1);
    n            = pick_neighbour(c, s);
    kind         = $urandom_range(0, 7);
    sign         = ($urandom_range(0, 1) == 0) ? -1 : 1;
    reach        = 256 * s.tol;
    source       = source_echo($urandom_range((1 << s.shift) + 1, INTEN_MAX), s);
    victim       = valid_echo($urandom_range(0, 7) == 0, 0, 1);
    victim.inten = $urandom_range(1, (source.inten - 1) >> s.shift);
    victim.range = clip_range(longint'(source.range) + sign * int'($urandom_range(0, reach)));
    case (kind)
      0: victim.range = clip_range(longint'(source.range) + sign * reach);
      1: victim.range = clip_range(longint'(source.range) + sign * (reach + 1));
      2: begin
        victim.inten = $urandom_range(1, (INTEN_MAX - 1) >> s.shift);
        source.inten = (victim.inten << s.shift) + 1;
        if (source.inten < s.src_min) source.sat = 1'b1;
      end
      3: begin
        victim.inten = $urandom_range(1, INTEN_MAX >> s.shift);
        source.inten = victim.inten << s.shift;
        if (source.inten < s.src_min) source.sat = 1'b1;
      end
      4, 5: begin
        // Source by its intensity alone, at BL_SRC_MIN or one below
        int inten;
        inten = s.src_min - ((kind == 5) ? 1 : 0);
        if (inten > (1 << s.shift) && inten <= INTEN_MAX) begin
          source.sat   = 1'b0;
          source.inten = inten;
          victim.inten = $urandom_range(1, (inten - 1) >> s.shift);
        end
      end
      6: begin
        // Both in one pixel, which never marks itself
        if (ZONES > 1) begin
          int slot;
          slot = pick_slot();
          line_echo[r][c][slot] = source;
          line_echo[r][c][(slot+1)%ZONES] = victim;
          return;
        end
      end
      default: begin
        // An invalid echo beside a source near range zero
        source.range = clip_range(sign * int'($urandom_range(0, reach)));
        victim = invalid_echo($urandom_range(0, 1));
      end
    endcase
    line_echo[r][n][pick_slot()] = source;
    line_echo[r][c][pick_slot()] = victim;
  endfunction

  // Echoes at one range over neighbouring channels, each fainter than the
  // one before by just over 2^BL_SHIFT, and each a source
  function automatic void inject_chain(int r, bl_set_t s);
    int c;
    int step;
    int range;
    int inten;
    int length;
    step   = ($urandom_range(0, 1) == 0) ? -1 : 1;
    c      = $urandom_range(0, NUM_CH - 1);
    range  = random_range();
    inten  = $urandom_range(INTEN_MAX / 2, INTEN_MAX);
    length = $urandom_range(3, 6);
    for (int i = 0; i < length && c >= 0 && c < int'(NUM_CH) && inten > 0; i++) begin
      int jitter;
      jitter = $urandom_range(0, 128 * s.tol);
      line_echo[r][c][pick_slot()] = valid_echo(
          i == 0 || inten < s.src_min || $urandom_range(
              0, 3
          ) == 0,
          clip_range(
              longint'(range) + jitter
          ),
          inten
      );
      inten = ($urandom_range(0, 1) == 0) ? (inten - 1) >> s.shift :
          $urandom_range(0, (inten - 1) >> s.shift);
      c += step;
    end
  endfunction

  // A bright pixel with a halo of fainter echoes near its range
  function automatic void inject_cluster(int r, bl_set_t s);
    int centre;
    int width;
    int range;
    int peak;
    centre = $urandom_range(0, NUM_CH - 1);
    width = $urandom_range(1, 4);
    range = random_range();
    peak = $urandom_range(1000, INTEN_MAX);
    line_echo[r][centre][pick_slot()] = valid_echo($urandom_range(0, 1), range, peak);
    for (int c = centre - width; c <= centre + width; c++) begin
      if (c >= 0 && c < int'(NUM_CH) && c != centre) begin
        int inten;
        inten = peak >>
            (s.shift + $urandom_range(0, 3) - 1 + (c > centre ? c - centre : centre - c));
        line_echo[r][c][pick_slot()] = valid_echo(
            $urandom_range(
                0, 9
            ) == 0,
            clip_range(
                longint'(range) + ($urandom_range(0, 1) ? 1 : -1) * near_offset(s)
            ),
            (inten < 1) ? 1 : inten
        );
      end
    end
  endfunction

  function automatic void gen_row(int r, bl_set_t s);
    int density;
    density = $urandom_range(10, 90);
    for (int c = 0; c < int'(NUM_CH); c++) begin
      for (int z = 0; z < int'(ZONES); z++) begin
        if ($urandom_range(0, 99) < density) begin
          line_echo[r][c][z] =
              valid_echo($urandom_range(0, 9) == 0, random_range(), random_inten());
        end else begin
          line_echo[r][c][z] = invalid_echo($urandom_range(0, 2) == 0);
        end
      end
    end
    if (NUM_CH > 1) begin
      repeat ($urandom_range(0, 2)) inject_cluster(r, s);
      repeat ($urandom_range(0, 1)) inject_chain(r, s);
      repeat ($urandom_range(0, 4)) inject_pair(r, s);
    end
  endfunction

  function automatic bl_set_t random_settings();
    bl_set_t s;
    int      pick;
    pick = $urandom_range(0, 99);
    s.mode = (pick < 12) ? 0 : (pick < 56) ? 1 : 2;
    s.radius = $urandom_range(1, BL_RADIUS_MAX);
    s.shift = $urandom_range(1, BL_SHIFT_MAX);
    pick = $urandom_range(0, 9);
    s.tol = (pick == 0) ?
        0 : (pick == 1) ? 255 : (pick < 6) ? $urandom_range(1, 16) : $urandom_range(17, 254);
    pick = $urandom_range(0, 9);
    case (pick)
      0: s.src_min = 0;
      1, 2, 3: s.src_min = $urandom_range(1, 4000);
      4, 5: s.src_min = RST_BL_SRC_MIN;
      6, 7: s.src_min = $urandom_range(4001, INTEN_MAX);
      default: s.src_min = $urandom_range(INTEN_MAX + 1, SRC_MIN_MAX);
    endcase
    return s;
  endfunction

  // Hand-worked cases

  bit want_mark[ROWS][NUM_CH][ZONES];

  function automatic void hand_clear();
    for (int r = 0; r < int'(ROWS); r++) begin
      for (int c = 0; c < int'(NUM_CH); c++) begin
        for (int z = 0; z < int'(ZONES); z++) begin
          line_echo[r][c][z] = invalid_echo(1'b0);
          want_mark[r][c][z] = 1'b0;
        end
      end
    end
  endfunction

  function automatic void put(int r, int c, int z, bit sat, int range, int inten);
    line_echo[r][c][z] = valid_echo(sat, range, inten);
  endfunction

  function automatic bl_set_t hand_settings(int radius, int shift, int tol, int src_min);
    bl_set_t s;
    s.mode    = 1;
    s.radius  = radius;
    s.shift   = shift;
    s.tol     = tol;
    s.src_min = src_min;
    return s;
  endfunction

  // Prints a case, compares the model with the marks worked by hand, and
  // drives it in each mode given, one line per mode
  task automatic hand_run(string name, bl_set_t s, bit flash, int modes[$]);
    int rows;
    rows = flash ? int'(ROWS) : 1;
    $display("case %s: BL_RADIUS %0d BL_SHIFT %0d BL_TOL %0d BL_SRC_MIN %0d, %0s", name, s.radius,
             s.shift, s.tol, s.src_min, flash ? "flash line" : "line mode");
    for (int r = 0; r < rows; r++) begin
      model_row(r, s);
      for (int c = 0; c < int'(NUM_CH); c++) begin
        for (int z = 0; z < int'(ZONES); z++) begin
          echo_t e;
          string kind;
          e = line_echo[r][c][z];
          kind = e.valid ? "valid" : "invalid";
          if (e.sat) kind = {kind, " saturated"};
          if (e.valid || e.sat || want_mark[r][c][z] || line_mark[r][c][z]) begin
            $display(
                "  row %0d channel %0d echo %0d: %s, range %0d intensity %0d, marked by hand %0d, by the model %0d",
                r, c, z, kind, e.range, e.inten, want_mark[r][c][z], line_mark[r][c][z]);
          end
          if (want_mark[r][c][z] != line_mark[r][c][z]) begin
            fail($sformatf(
                 "case %s: model marks row %0d channel %0d echo %0d %0d, by hand %0d",
                 name,
                 r,
                 c,
                 z,
                 line_mark[r][c][z],
                 want_mark[r][c][z]
                 ));
          end
        end
      end
    end
    foreach (modes[i]) begin
      bl_set_t run_set;
      run_set      = s;
      run_set.mode = modes[i];
      run_line(run_set, flash, -1, 0);
    end
  endtask

  int base_ch;

  task automatic run_directed();
    bl_set_t s;
    int      last;
    int      modes_all[$] = '{1, 2, 0};
    int      modes_on [$] = '{1, 2};
    last = int'(NUM_CH) - 1;

    if (NUM_CH == 1) begin
      // Only one pixel, so its echoes never mark each other
      hand_clear();
      put(0, 0, 0, 1'b1, 1000, INTEN_MAX);
      if (ZONES > 1) put(0, 0, 1, 1'b0, 1000, 1);
      hand_run("one channel", hand_settings(2, 1, 255, 0), 1'b0, modes_all);
      hand_clear();
      put(0, 0, 0, 1'b0, -500, 3);
      hand_run("one channel, one faint echo", hand_settings(1, 8, 0, SRC_MIN_MAX), 1'b0, modes_on);
      if (ROWS > 1) begin
        hand_clear();
        for (int r = 0; r < int'(ROWS); r++) begin
          put(r, 0, 0, r % 2 == 0, 20000, INTEN_MAX >> r);
          if (ZONES > 1) put(r, 0, ZONES - 1, 1'b0, 20000, r + 1);
        end
        hand_run("one channel, flash rows", hand_settings(2, 1, 4, 0), 1'b1, modes_all);
      end
      return;
    end
    if (NUM_CH < 4) begin
      $display("the hand-worked cases need four channels, %0d here", NUM_CH);
      return;
    end
    base_ch = (NUM_CH >= 12) ? 8 : 0;

    // The example of the specification, on channels 8 to 11 where they exist
    hand_clear();
    put(0, base_ch, 0, 1'b1, 400000, 4000);
    put(0, base_ch + 1, 0, 1'b0, 400000, 600);
    put(0, base_ch + 2, 0, 1'b0, 400000, 250);
    put(0, base_ch + 3, 0, 1'b0, 400000, 100);
    want_mark[0][base_ch+1][0] = 1'b1;
    want_mark[0][base_ch+2][0] = 1'b1;
    want_mark[0][base_ch+3][0] = 1'b1;
    s = hand_settings(1, 1, 4, 200);
    force_style = STYLE_LOCKSTEP;
    hand_run("chain of the specification, lanes in step", s, 1'b0, modes_all);
    force_style = STYLE_SHIFTED;
    hand_run("chain of the specification, lanes a pixel apart", s, 1'b0, modes_on);
    force_style = -1;

    // Range tolerance, at 256 * BL_TOL and one past, on both sides
    hand_clear();
    put(0, base_ch + 1, 0, 1'b1, 100000, 4000);
    put(0, base_ch, 0, 1'b0, 100000 + 1024, 100);
    want_mark[0][base_ch][0] = 1'b1;
    put(0, base_ch + 2, 0, 1'b0, 100000 - 1025, 100);
    if (ZONES > 1) begin
      put(0, base_ch + 2, 1, 1'b0, 100000 - 1024, 999);
      want_mark[0][base_ch+2][1] = 1'b1;
      put(0, base_ch, 1, 1'b0, 100000 + 1024, 1000);
    end
    hand_run("range tolerance", hand_settings(1, 2, 4, RST_BL_SRC_MIN), 1'b0, modes_on);

    // Intensity against 2^BL_SHIFT and BL_SRC_MIN at their edges, negative ranges
    hand_clear();
    put(0, base_ch, 0, 1'b0, 5000, 801);
    put(0, base_ch + 1, 0, 1'b0, 5000, 100);
    want_mark[0][base_ch+1][0] = 1'b1;
    put(0, base_ch + 2, 0, 1'b0, -3000, 800);
    put(0, base_ch + 3, 0, 1'b0, -3000, 99);
    want_mark[0][base_ch+3][0] = 1'b1;
    if (ZONES > 1) put(0, base_ch + 3, 1, 1'b0, -3000, 100);
    hand_run("intensity and source threshold", hand_settings(1, 3, 0, 800), 1'b0, modes_on);
    hand_clear();
    put(0, base_ch, 0, 1'b0, 70000, 799);
    put(0, base_ch + 1, 0, 1'b0, 70000, 1);
    put(0, base_ch + 2, 0, 1'b1, 1000, 800);
    put(0, base_ch + 3, 0, 1'b0, 1000, 100);
    hand_run("below the source threshold, equal intensity", hand_settings(1, 3, 0, 800), 1'b0,
             modes_on);

    // Signed ranges 65280 apart, equal sources
    hand_clear();
    put(0, base_ch, 0, 1'b0, -60000, 10000);
    put(0, base_ch + 1, 0, 1'b0, 5280, 4999);
    want_mark[0][base_ch+1][0] = 1'b1;
    put(0, base_ch + 2, 0, 1'b0, 70561, 2);
    put(0, base_ch + 3, 0, 1'b0, 70561, 2);
    hand_run("largest tolerance, equal sources", hand_settings(1, 1, 255, 0), 1'b0, modes_on);

    // Both edge channels marked from two channels in, then radius 1
    hand_clear();
    put(0, 0, 0, 1'b0, 200000, 100);
    put(0, 2, ZONES - 1, 1'b1, 200000 + 2048, 50000);
    put(0, last, 0, 1'b0, 300000, 4);
    put(0, last - 2, 0, 1'b1, 300000, 20);
    line_echo[0][last-1][0] = invalid_echo(1'b1);
    want_mark[0][0][0] = 1'b1;
    want_mark[0][last][0] = 1'b1;
    hand_run("edge channels at radius 2", hand_settings(2, 2, 8, RST_BL_SRC_MIN), 1'b0, modes_on);
    want_mark[0][0][0] = 1'b0;
    want_mark[0][last][0] = 1'b0;
    hand_run("edge channels at radius 1", hand_settings(1, 2, 8, RST_BL_SRC_MIN), 1'b0, modes_on);

    // Echo slots: another slot of the neighbour counts, the own pixel does not
    if (ZONES > 1) begin
      hand_clear();
      put(0, base_ch, 0, 1'b1, 80000, 3000);
      put(0, base_ch, 1, 1'b0, 80000, 10);
      put(0, base_ch + 1, ZONES - 1, 1'b0, 80000 + 300, 10);
      want_mark[0][base_ch+1][ZONES-1] = 1'b1;
      line_echo[0][base_ch+1][0] = invalid_echo(1'b1);
      put(0, base_ch + 2, 0, 1'b0, 80000, 1);
      hand_run("echo slots", hand_settings(1, 1, 2, RST_BL_SRC_MIN), 1'b0, modes_on);
    end

    // An invalid echo beside a source near range zero
    hand_clear();
    put(0, base_ch, 0, 1'b0, 100, 5000);
    line_echo[0][base_ch+1][0] = invalid_echo(1'b1);
    if (ZONES > 1) begin
      put(0, base_ch + 1, 1, 1'b0, 100 - 1024, 1);
      want_mark[0][base_ch+1][1] = 1'b1;
    end
    hand_run("invalid echo", hand_settings(1, 1, 4, 0), 1'b0, modes_on);

    // Rows of a flash line never mark each other
    if (ROWS > 1) begin
      hand_clear();
      put(0, base_ch, 0, 1'b1, 10000, 4000);
      put(1, base_ch + 1, 0, 1'b0, 10000, 10);
      put(ROWS - 1, base_ch, 0, 1'b1, 10000, 4000);
      put(ROWS - 1, base_ch + 1, 0, 1'b0, 10000, 10);
      want_mark[ROWS-1][base_ch+1][0] = 1'b1;
      hand_run("flash rows", hand_settings(1, 1, 4, RST_BL_SRC_MIN), 1'b1, modes_all);
    end
  endtask

  task automatic run_random();
    int lines;
    int stop_line;
    lines     = $urandom_range(60, 100);
    stop_line = $urandom_range(4, lines - 4);
    for (int line = 0; line < lines; line++) begin
      bl_set_t s;
      bit      flash;
      int      rows;
      s     = random_settings();
      flash = ROWS > 1 && $urandom_range(0, 1) == 1;
      rows  = flash ? int'(ROWS) : 1;
      if (line == stop_line && s.mode == 0) s.mode = 1;
      for (int r = 0; r < rows; r++) gen_row(r, s);
      if (line == stop_line) begin
        run_line(s, flash, $urandom_range(0, rows - 1), $urandom_range(1, NUM_CH * ZONES - 1));
      end else begin
        run_line(s, flash, -1, 0);
      end
    end
  endtask

  function automatic void require(bit met, string what);
    if (!met) fail($sformatf("no %s in this run", what));
  endfunction

  initial begin
    int    seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "bloom_random";
    void'($urandom(seed));
    rst_pin   = 1'b0;
    res_valid = '0;
    res       = '0;
    cfg       = '0;
    repeat (5) @(posedge clk);
    rst_pin <= 1'b1;
    while (rst_n !== 1'b1) tick();
    wait_idle();

    if (test == "bloom_directed") run_directed();
    else if (test == "bloom_random") run_random();
    else $fatal(1, "TEST FAILED: unknown test %s", test);
    wait_idle();
    repeat (20) tick();

    $display("%0d rows with BL_MODE 0, %0d with 1, %0d with 2, %0d flash rows above row 0",
             rows_mode[0], rows_mode[1], rows_mode[2], rows_flash);
    $display("%0d pixels handed over, %0d echoes with BL_MODE 0, %0d resets in mid-row",
             pixels_handed, echoes_mode0, resets);
    $display("%0d marks (%0d with clear), %0d chains, %0d lane pairs marked in one cycle",
             marks_seen, cleared_marks, chains, same_cycle);
    $display(
        "%0d marks of edge channels, %0d from two channels away, %0d from another slot, %0d by saturation alone",
        edge_marks, far_marks, cross_slot_marks, sat_only_marks);
    $display(
        "boundary pairs: range at 256*BL_TOL %0d and one past %0d, intensity one below %0d and equal %0d, source at BL_SRC_MIN %0d and one below %0d",
        tol_in, tol_out, shift_in, shift_out, src_in, src_out);
    $display("%0d pairs within one pixel, %0d invalid echoes beside a source near range zero",
             own_pixel, invalid_near);
    $display("%0d rows started in the cycle after the last hand-over of the row before",
             back_to_back);
    $display("longest wait for o_idle after a line %0d cycles", max_idle_wait);
    $display(
        "%0d rows driven as fast as the lane contract allows, %0d pixels waited for their turn",
        burst_rows, waited_turns);
    $display("longest hand-over after the window's last echo %0d cycles", max_latency);
    $display("MEASURE bloom_latency %0d %0d", max_turn_latency, LATENCY_LIMIT);

    require(pixels_handed > 0, "pixel handed over");
    require(rows_mode[0] > 0 && rows_mode[1] > 0 && rows_mode[2] > 0, "row of every BL_MODE");
    if (ROWS > 1) require(rows_flash > 0, "flash row above row 0");
    if (test == "bloom_random") begin
      require(resets > 0, "reset in mid-row");
      require(burst_rows > 0, "row driven as fast as the lane contract allows");
      if (ROWS > 1) require(back_to_back > 0, "row started right after the row before");
    end
    if (NUM_CH == 1) begin
      if (marks_seen != 0) fail("marks in a build of one channel");
      $display("one channel: nothing can be marked, and the kinds of cases are not required");
    end else begin
      require(marks_seen > 0, "mark");
      require(cleared_marks > 0, "mark with BL_MODE 2");
      require(chains > 0, "chain");
      require(same_cycle > 0, "marked pair of both lanes in one cycle");
      require(edge_marks > 0, "mark of an edge channel");
      require(sat_only_marks > 0, "mark by saturation alone");
      require(tol_in > 0 && tol_out > 0, "range boundary pair of each side");
      require(shift_in > 0 && shift_out > 0, "intensity boundary pair of each side");
      require(src_in > 0 && src_out > 0, "source threshold pair of each side");
      require(invalid_near > 0, "invalid echo beside a source");
      if (NUM_CH > 2) require(far_marks > 0, "mark from two channels away");
      if (ZONES > 1) begin
        require(cross_slot_marks > 0, "mark from another slot");
        require(own_pixel > 0, "pair within one pixel");
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
