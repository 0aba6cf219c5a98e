// Record output testbench: scrambled lane results of line and flash lines, random-ready sink,
// and with +final a model of blooming suppression that hands over final pixels
module tb_clm_out;
  import clm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  // Line-mode lines first, then flash lines after a mode change with the
  // buffer empty. The build without flash mode runs line mode throughout.
  localparam int unsigned LINES = 12;
  localparam int unsigned FLASH_LINES = (ROWS > 1) ? 8 : 0;
  localparam int unsigned ALL_LINES = LINES + FLASH_LINES;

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

  logic      [ LANES-1:0] res_valid;
  lane_res_t [ LANES-1:0] res;
  logic                   credit;
  logic                   line_written;
  logic                   line_sent;
  logic                   tvalid;
  logic                   tready;
  logic      [BEAT_W-1:0] tdata;
  logic                   tlast;
  logic                   tuser;
  logic                   final_valid;
  bl_final_t              final_pixel;
  cfg_t                   cfg;

  clm_out u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_port_rst_n  (port_rst_n),
      .i_cfg         (cfg),
      .i_res_valid   (res_valid),
      .i_res         (res),
      .i_final_valid (final_valid),
      .i_final       (final_pixel),
      .o_credit      (credit),
      .o_line_written(line_written),
      .o_line_sent   (line_sent),
      .o_tvalid      (tvalid),
      .i_tready      (tready),
      .o_tdata       (tdata),
      .o_tlast       (tlast),
      .o_tuser       (tuser)
  );

  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle);
    end
  end

  int errors = 0;

  // A fault that fails a check in every cycle would fill the disk
  localparam int ERROR_LIMIT = 10;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
    if (errors >= ERROR_LIMIT) $fatal(1, "TEST FAILED: stopped after %0d errors", errors);
  endtask

  // Expected beats in stream order, packed from the record table
  logic [BEAT_W-1:0] expected[ALL_LINES][ROWS][NUM_CH][ZONES];

  // Blooming suppression of each line. With +final the lines take random
  // modes, and every pixel of a line with BL_MODE above 0 is handed over as
  // final in pixel order, at a random delay after its last result, with
  // random marks and clear bit.
  bit final_test = 0;
  logic [BL_MODE_W-1:0] line_mode[ALL_LINES];
  logic [ZONES-1:0] pixel_mark[ALL_LINES][ROWS][NUM_CH];
  bit pixel_clear[ALL_LINES][ROWS][NUM_CH];
  int ready_cycle[ALL_LINES][ROWS][NUM_CH];
  int echoes_driven[ALL_LINES][ROWS][NUM_CH];
  int handed_cycle[ALL_LINES][ROWS][NUM_CH];
  int finals_due = 0;
  int finals_done = 0;
  int marked_beats = 0;
  int cleared_beats = 0;
  int waited_beats = 0;

  function automatic bit line_flash(int line);
    return line >= int'(LINES);
  endfunction

  function automatic int line_rows(int line);
    return line_flash(line) ? int'(ROWS) : 1;
  endfunction

  function automatic logic [BEAT_W-1:0] pack(lane_res_t r);
    logic [BEAT_W-1:0] beat = '0;
    beat[63:62] = r.row;
    beat[61:57] = 5'(r.chan);
    beat[56:55] = r.echo;
    beat[54]    = r.valid;
    beat[53]    = r.saturated;
    beat[52:31] = r.range;
    beat[30:14] = r.intensity;
    beat[13:7]  = r.width;
    beat[6:0]   = r.conf;
    return beat;
  endfunction

  // Line starts limited by record credits, as in the sequencer. The pool is
  // two lines of the active mode, and the mode changes only once every
  // credit is back.
  int free_credits = 2 * NUM_CH;
  int lines_started = 0;
  int credits_seen = 0;
  int lines_sent = 0;
  int lines_written_seen = 0;
  int lanes_done[LANES];
  bit out_of_reset = 0;
  int lines_driven = 0;
  bit burst_phase = 0;
  int ready_percent = 50;

  initial begin
    wait (out_of_reset);
    for (int line = 0; line < ALL_LINES; line++) begin
      int records;
      records = line_rows(line) * NUM_CH;
      if (line > 0 && line_flash(line) != line_flash(line - 1)) begin
        while (free_credits < 2 * line_rows(line - 1) * int'(NUM_CH)) @(posedge clk);
        @(posedge clk);
        cfg.flash <= 1'b1;
        free_credits += 2 * records - 2 * line_rows(line - 1) * int'(NUM_CH);
        @(posedge clk);
      end
      // A new BL_MODE is applied only once every started line has been
      // written and handed over, as the sequencer's apply waits for
      if (line > 0 && line_mode[line] != line_mode[line-1]) begin
        while (lines_driven < line || finals_done < finals_due) @(posedge clk);
        @(posedge clk);
        cfg.bl_mode <= line_mode[line];
        @(posedge clk);
      end
      while (free_credits < records) @(posedge clk);
      @(posedge clk);
      if (line_mode[line] != '0) finals_due += records;
      free_credits -= records;
      lines_started++;
    end
  end

  always @(posedge clk) begin
    if (port_rst_n === 1'b1 && credit === 1'b1) begin
      free_credits++;
      credits_seen++;
    end
  end

  // One driver per lane, results of its channels in order with random gaps,
  // row by row in flash lines. The lanes run apart, so one lane can be on a
  // later row or line than the other.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    int line = 0;
    int row = 0;
    int ch = lane;
    int echo = 0;
    int gap = 0;

    always @(posedge clk) begin
      lane_res_t r;
      res_valid[lane] <= 1'b0;
      res[lane]       <= lane_res_t'({$urandom(), $urandom()});
      if (out_of_reset && lane < int'(NUM_CH) && line < int'(ALL_LINES)) begin
        if (gap > 0) begin
          gap--;
        end else if (lines_started > line) begin
          r.flash                       = line_flash(line);
          r.row                         = ROW_W'(row);
          r.chan                        = CH_W'(ch);
          r.echo                        = 2'(echo);
          r.parity                      = line[0];
          r.valid                       = 1'($urandom());
          r.saturated                   = 1'($urandom());
          r.range                       = RANGE_W'($urandom());
          r.intensity                   = INTENSITY_W'($urandom());
          r.width                       = WIDTH_W'($urandom());
          r.conf                        = CONF_W'($urandom());
          expected[line][row][ch][echo] = pack(r);
          echoes_driven[line][row][ch]++;
          if (echoes_driven[line][row][ch] == int'(ZONES)) ready_cycle[line][row][ch] = cycle;
          res_valid[lane] <= 1'b1;
          res[lane]       <= r;
          gap = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 12) : 0;
          echo++;
          if (echo == int'(ZONES)) begin
            echo = 0;
            ch += LANES;
            if (ch >= int'(NUM_CH)) begin
              ch = lane;
              row++;
              if (row == line_rows(line)) begin
                row = 0;
                line++;
                lanes_done[lane] = line;
              end
            end
          end
        end
      end
    end
  end

  // Final pixels in pixel order, one a cycle at most, each at a random
  // delay after its last result. A delay of zero hands the pixel over in the
  // cycle that its last result is written.
  int final_line = 0;
  int final_row = 0;
  int final_ch = 0;
  int final_delay = -1;

  always @(posedge clk) begin
    final_valid <= 1'b0;
    final_pixel <= bl_final_t'($urandom());
    while (final_line < int'(ALL_LINES) && final_line < lines_started &&
           line_mode[final_line] == '0) begin
      final_line++;
    end
    if (out_of_reset && final_line < int'(ALL_LINES) && final_line < lines_started &&
        ready_cycle[final_line][final_row][final_ch] >= 0) begin
      if (final_delay < 0) begin
        final_delay = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 40) : $urandom_range(0, 2);
      end
      if (cycle >= ready_cycle[final_line][final_row][final_ch] + final_delay) begin
        bl_final_t f;
        f.parity = final_line[0];
        f.row = ROW_W'(final_row);
        f.chan = CH_W'(final_ch);
        f.mark = ZONES'($urandom());
        f.clear = 1'($urandom());
        pixel_mark[final_line][final_row][final_ch] = f.mark;
        pixel_clear[final_line][final_row][final_ch] = f.clear;
        handed_cycle[final_line][final_row][final_ch] = cycle;
        final_valid <= 1'b1;
        final_pixel <= f;
        finals_done++;
        final_delay = -1;
        final_ch++;
        if (final_ch == int'(NUM_CH)) begin
          final_ch = 0;
          final_row++;
          if (final_row == line_rows(final_line)) begin
            final_row = 0;
            final_line++;
          end
        end
      end
    end
  end

  // Beat expected at the head, VALID cleared for a marked echo with clear
  function automatic logic [BEAT_W-1:0] expected_beat(int line, int row, int ch, int echo);
    logic [BEAT_W-1:0] beat = expected[line][row][ch][echo];
    if (pixel_mark[line][row][ch][echo] && pixel_clear[line][row][ch]) beat[54] = 1'b0;
    return beat;
  endfunction

  // Sink with its checks
  int out_line = 0;
  int out_row = 0;
  int out_ch = 0;
  int flash_beats_seen = 0;
  int out_echo = 0;
  logic [BEAT_W-1:0] held_data;
  logic held_last;
  logic held_user;
  bit held = 0;
  bit credit_due = 0;
  bit sent_due = 0;
  int burst_beats = 0;
  int burst_gaps = 0;

  always @(posedge clk) begin
    if (port_rst_n === 1'b1) begin
      // Stability while not accepted
      if (held) begin
        if (tvalid !== 1'b1) fail("o_tvalid dropped before acceptance");
        else if (tdata !== held_data || tlast !== held_last || tuser !== held_user)
          fail("beat changed while stalled");
      end
      held = 1'b0;

      // Returns one cycle after the acceptance
      if (credit !== credit_due) fail($sformatf("o_credit %0b, expected %0b", credit, credit_due));
      if (line_sent !== sent_due)
        fail($sformatf("o_line_sent %0b, expected %0b", line_sent, sent_due));
      credit_due = 1'b0;
      sent_due   = 1'b0;

      if (line_written === 1'b1) begin
        lines_written_seen++;
        if (lines_written_seen > lines_driven)
          fail($sformatf(
               "o_line_written %0d before the line last result, driven %0d at %0d",
               lines_written_seen,
               lines_driven,
               cycle
               ));
      end

      if (burst_phase && burst_beats > 0 && tvalid !== 1'b1 && out_line < ALL_LINES) burst_gaps++;

      // A beat of a line with blooming suppression shows only after its
      // pixel was handed over, and carries the stored mark
      if (tvalid === 1'b1 && out_line < ALL_LINES) begin
        bit bloom_line;
        bloom_line = line_mode[out_line] != '0;
        if (bloom_line && !(handed_cycle[out_line][out_row][out_ch] >= 0 &&
                            handed_cycle[out_line][out_row][out_ch] < int'(cycle))) begin
          fail($sformatf(
               "line %0d row %0d chan %0d echo %0d left before its pixel was final",
               out_line,
               out_row,
               out_ch,
               out_echo
               ));
        end
        if (tuser !== pixel_mark[out_line][out_row][out_ch][out_echo]) begin
          fail($sformatf(
               "line %0d row %0d chan %0d echo %0d: o_tuser %0b, expected %0b",
               out_line,
               out_row,
               out_ch,
               out_echo,
               tuser,
               pixel_mark[out_line][out_row][out_ch][out_echo]
               ));
        end
      end

      if (tvalid === 1'b1 && tready === 1'b1) begin
        bit last_expected;
        if (out_line >= ALL_LINES) begin
          fail("beat after the last line");
        end else begin
          if (tuser === 1'b1) marked_beats++;
          if (expected_beat(
                  out_line, out_row, out_ch, out_echo
              ) != expected[out_line][out_row][out_ch][out_echo]) begin
            cleared_beats++;
          end
          if (line_mode[out_line] != '0 &&
              handed_cycle[out_line][out_row][out_ch] > ready_cycle[out_line][out_row][out_ch]) begin
            waited_beats++;
          end
          if (tdata !== expected_beat(out_line, out_row, out_ch, out_echo)) begin
            fail($sformatf(
                 "line %0d row %0d chan %0d echo %0d: 0x%016h, expected 0x%016h",
                 out_line,
                 out_row,
                 out_ch,
                 out_echo,
                 tdata,
                 expected_beat(
                     out_line, out_row, out_ch, out_echo
                 )
                 ));
          end
          if (out_row != 0) flash_beats_seen++;
          last_expected = (out_row == line_rows(out_line) - 1) && (out_ch == NUM_CH - 1) &&
              (out_echo == ZONES - 1);
          if (tlast !== last_expected)
            fail($sformatf(
                 "o_tlast %0b at line %0d row %0d chan %0d echo %0d",
                 tlast,
                 out_line,
                 out_row,
                 out_ch,
                 out_echo
                 ));
          credit_due = (out_echo == ZONES - 1);
          sent_due   = last_expected;
          if (burst_phase) burst_beats++;
          out_echo++;
          if (out_echo == ZONES) begin
            out_echo = 0;
            out_ch++;
            if (out_ch == NUM_CH) begin
              out_ch = 0;
              out_row++;
              if (out_row == line_rows(out_line)) begin
                out_row = 0;
                out_line++;
                lines_sent++;
              end
            end
          end
        end
      end else if (tvalid === 1'b1) begin
        held      = 1'b1;
        held_data = tdata;
        held_last = tlast;
        held_user = tuser;
      end

      tready <= ($urandom_range(0, 99) < ready_percent);
    end
  end

  // Lines fully driven, for the line_written bound
  always @(posedge clk) begin
    int done;
    done = ALL_LINES;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < int'(NUM_CH) && lanes_done[lane] < done) done = lanes_done[lane];
    end
    lines_driven <= done;
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    final_test  = $test$plusargs("final");
    rst_pin     = 1'b0;
    res_valid   = '0;
    res         = '0;
    final_valid = 1'b0;
    final_pixel = '0;
    tready      = 1'b0;
    cfg         = '0;
    for (int lane = 0; lane < LANES; lane++) lanes_done[lane] = 0;

    // Modes in runs of lines, BL_MODE 0 throughout without +final
    for (int line = 0; line < ALL_LINES; line++) begin
      if (!final_test) line_mode[line] = '0;
      else if (line == 0 || $urandom_range(0, 2) == 0)
        line_mode[line] = BL_MODE_W'($urandom_range(0, 2));
      else line_mode[line] = line_mode[line-1];
      for (int row = 0; row < ROWS; row++) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          pixel_mark[line][row][ch] = '0;
          pixel_clear[line][row][ch] = 1'b0;
          ready_cycle[line][row][ch] = -1;
          echoes_driven[line][row][ch] = 0;
          handed_cycle[line][row][ch] = -1;
        end
      end
    end
    cfg.bl_mode = line_mode[0];
    $display("BL_MODE of the lines: %p", line_mode);
    repeat (5) @(posedge clk);
    rst_pin <= 1'b1;
    wait (port_rst_n === 1'b1);
    out_of_reset = 1'b1;

    // Random ready for the first lines, then a stalled sink fills both
    // lines and a ready sink must drain them without a gap
    wait (out_line >= ALL_LINES - 2);
    ready_percent = 0;
    wait (lines_driven >= ALL_LINES);
    wait (finals_done >= finals_due);
    repeat (10) @(posedge clk);
    ready_percent = 100;
    burst_phase   = 1'b1;
    wait (out_line >= ALL_LINES);
    burst_phase = 1'b0;
    repeat (20) @(posedge clk);

    if (credits_seen != int'(LINES * NUM_CH + FLASH_LINES * PIXELS)) begin
      fail($sformatf(
           "%0d credits, expected %0d", credits_seen, LINES * NUM_CH + FLASH_LINES * PIXELS));
    end
    if (lines_written_seen != int'(ALL_LINES))
      fail($sformatf("%0d lines written", lines_written_seen));
    if (burst_gaps != 0) fail($sformatf("%0d bubbles with a ready sink", burst_gaps));
    if (burst_beats <= int'((FLASH_LINES > 0) ? FLASH_BEATS : LINE_BEATS))
      fail($sformatf("burst of %0d beats", burst_beats));
    if (finals_done != finals_due)
      fail($sformatf("%0d of %0d pixels final", finals_done, finals_due));
    $display("%0d pixels handed over, %0d beats marked, %0d with VALID cleared, %0d waited",
             finals_done, marked_beats, cleared_beats, waited_beats);
    if (final_test && (marked_beats == 0 || cleared_beats == 0 || waited_beats == 0))
      fail("final pixels never marked, cleared or waited for");
    if (!final_test && (marked_beats != 0 || finals_done != 0)) fail("beats marked with BL_MODE 0");
    if (FLASH_LINES > 0 && flash_beats_seen != int'(FLASH_LINES * (ROWS - 1) * NUM_CH * ZONES))
      fail($sformatf("%0d beats of rows above 0", flash_beats_seen));

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
