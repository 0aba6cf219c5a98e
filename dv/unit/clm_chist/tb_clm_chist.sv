// Coarse histogram testbench: accumulation per row region, tap and readout port
module tb_clm_chist;
  import clm_pkg::*;

  localparam int unsigned GAP = 200;
  // Gates of neighbouring rows can come as close as this
  localparam int unsigned FLASH_GAP = 32;
  localparam int unsigned WATCHDOG = 4_000_000;

  logic                     clk;
  logic                     rst_n;
  event_t                   ev;
  logic                     tap_valid;
  logic   [  CH_ADDR_W-1:0] tap_addr;
  logic   [      ROW_W-1:0] tap_row;
  logic   [     WORD_W-1:0] tap_data;
  logic                     dma_req;
  logic                     dma_bank;
  logic   [BANK_ADDR_W-1:0] dma_addr;
  logic                     dma_gnt;
  logic                     dma_valid;
  logic   [     WORD_W-1:0] dma_data;
  logic   [            1:0] readable;
  logic   [            1:0] lost;

  clm_chist u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_event        (ev),
      .o_tap_valid    (tap_valid),
      .o_tap_addr     (tap_addr),
      .o_tap_row      (tap_row),
      .o_tap_data     (tap_data),
      .i_dma_req      (dma_req),
      .i_dma_bank     (dma_bank),
      .i_dma_addr     (dma_addr),
      .o_dma_gnt      (dma_gnt),
      .o_dma_valid    (dma_valid),
      .o_dma_data     (dma_data),
      .o_bank_readable(readable),
      .o_bank_lost    (lost)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned cycle;
  int unsigned errors;

  // A fault that fails a check in every cycle would fill the disk
  localparam int ERROR_LIMIT = 10;

  always @(errors)
    if (errors >= ERROR_LIMIT)
      $fatal(1, "TEST FAILED: stopped after %0d errors", errors);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // Reference histograms built from the stimulus, per bank and row region
  localparam int unsigned REGION_WORDS = (ROWS > 1) ? 128 : CH_WORDS;

  int unsigned              hist         [2] [ROWS] [GATE_CYCLES];
  logic        [WORD_W-1:0] final_words  [2] [ROWS] [   CH_WORDS];
  bit                       final_ok     [2] [ROWS];
  bit                       line_rows    [2] [ROWS];
  bit                       complete     [2];
  bit                       in_last_shot;
  bit                       acc_bank;
  int                       acc_row;
  bit                       acc_flash;
  bit                       acc_active;
  bit                       acc_first;

  function automatic logic [WORD_W-1:0] ref_word(int b, int r, int w);
    logic [WORD_W-1:0] word;
    for (int k = 0; k < WORD_BINS; k++) begin
      word[k*BIN_W+:BIN_W] = BIN_W'(hist[b][r][WORD_BINS*w+k]);
    end
    return word;
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] random_addr();
    return BANK_ADDR_W'($urandom_range(ROWS - 1) * REGION_WORDS + $urandom_range(CH_WORDS - 1));
  endfunction

  // Tap and bank completion monitor
  int unsigned next_tap;
  int unsigned taps;
  int unsigned dones;
  bit          tap95_prev;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tap_valid) begin
        taps++;
        if (!in_last_shot) begin
          $error("tap outside the last coarse shot");
          errors++;
        end
        if (tap_addr != CH_ADDR_W'(next_tap) || tap_row != ROW_W'(acc_row)) begin
          $error("tap word %0d of row %0d, expected %0d of row %0d", tap_addr, tap_row, next_tap,
                 acc_row);
          errors++;
        end
        if (tap_data !== ref_word(acc_bank, acc_row, int'(tap_addr))) begin
          $error("tap word %0d row %0d data %h, expected %h", tap_addr, acc_row, tap_data,
                 ref_word(acc_bank, acc_row, int'(tap_addr)));
          errors++;
        end
        next_tap = (next_tap + 1) % CH_WORDS;
      end
      // The bank opens for the readout right after the tap of the last word
      // of its last row, and stays closed after the other rows' taps
      if (tap95_prev) begin
        dones++;
        if (!acc_flash || acc_row == ROWS - 1) begin
          if (readable[acc_bank] !== 1'b1) begin
            $error("bank %0d not readable after the tap of its last word", acc_bank);
            errors++;
          end
          for (int r = 0; r < ROWS; r++) begin
            for (int w = 0; w < CH_WORDS; w++) begin
              final_words[acc_bank][r][w] = ref_word(acc_bank, r, w);
            end
            final_ok[acc_bank][r] = line_rows[acc_bank][r];
          end
          complete[acc_bank] = 1'b1;
        end else if (readable[acc_bank] !== 1'b0) begin
          $error("bank %0d readable after the tap of row %0d", acc_bank, acc_row);
          errors++;
        end
      end
      tap95_prev = tap_valid && (tap_addr == CH_ADDR_W'(CH_WORDS - 1));
    end
  end

  // Read returns, two cycles after the grant
  logic                          dma_d1;
  logic                          dma_d2;
  logic                          dma_chk_d1;
  logic                          dma_chk_d2;
  logic                          dma_bank_d1;
  logic                          dma_bank_d2;
  logic        [BANK_ADDR_W-1:0] dma_addr_d1;
  logic        [BANK_ADDR_W-1:0] dma_addr_d2;
  int                            dma_row;
  int                            dma_word;
  int unsigned                   dmas_checked;
  int unsigned                   rows_read;
  int unsigned                   grants;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_d1 <= 1'b0;
      dma_d2 <= 1'b0;
      dma_chk_d1 <= 1'b0;
      dma_chk_d2 <= 1'b0;
    end else begin
      dma_d1 <= dma_gnt;
      dma_d2 <= dma_d1;
      dma_chk_d1  <= dma_gnt && readable[dma_bank]
          && final_ok[dma_bank][int'(dma_addr)/REGION_WORDS];
      dma_chk_d2 <= dma_chk_d1;
      dma_bank_d1 <= dma_bank;
      dma_bank_d2 <= dma_bank_d1;
      dma_addr_d1 <= dma_addr;
      dma_addr_d2 <= dma_addr_d1;

      if (dma_valid !== dma_d2) begin
        $error("readout valid %b, expected %b", dma_valid, dma_d2);
        errors++;
      end else if (dma_d2 && dma_chk_d2) begin
        dmas_checked++;
        dma_row  = int'(dma_addr_d2) / REGION_WORDS;
        dma_word = int'(dma_addr_d2) % REGION_WORDS;
        if (dma_row > 0) begin
          rows_read++;
        end
        if (dma_data !== final_words[dma_bank_d2][dma_row][dma_word]) begin
          $error("readout bank %0d row %0d word %0d data %h, expected %h", dma_bank_d2, dma_row,
                 dma_word, dma_data, final_words[dma_bank_d2][dma_row][dma_word]);
          errors++;
        end
      end

      // Grant rules seen from outside
      if (dma_gnt) begin
        grants++;
        if (!dma_req) begin
          $error("grant without a request");
          errors++;
        end
      end
      if (dma_req && readable[dma_bank] && !dma_gnt) begin
        $error("readout of readable bank %0d refused", dma_bank);
        errors++;
      end
    end
  end

  // Lost pulses
  int unsigned lost_count[2];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 2; b++) begin
        if (lost[b]) begin
          lost_count[b]++;
        end
      end
    end
  end

  // Readout requests, random or hammering the bank being accumulated
  bit          hammer;
  int unsigned hammer_grants;
  int unsigned hammer_cycles;
  int unsigned hammer_denied_min;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_req <= 1'b0;
    end else if (hammer && acc_active) begin
      dma_req  <= 1'b1;
      dma_bank <= acc_bank;
      dma_addr <= random_addr();
    end else begin
      dma_req  <= ($urandom_range(1) == 1);
      dma_bank <= 1'($urandom_range(1));
      dma_addr <= random_addr();
    end
  end

  always @(posedge clk) begin
    if (hammer && acc_active) begin
      hammer_cycles++;
      if (dma_gnt && (dma_bank == acc_bank)) begin
        hammer_grants++;
      end
    end
  end

  // One gate of 768 beats
  task automatic gate(bit coarse, bit first, bit last, bit parity, int unsigned hit_pct,
                      bit flash = 1'b0, int row = 0);
    int unsigned b;
    b = parity;
    for (int c = 0; c < GATE_CYCLES; c++) begin
      ev.valid        <= 1'b1;
      ev.first        <= (c == 0);
      ev.last         <= (c == GATE_CYCLES - 1);
      ev.coarse       <= COARSE_W'(c);
      ev.hit          <= 1'b0;
      ev.sub          <= SUB_W'($urandom_range(SUB - 1));
      ev.phase.coarse <= coarse;
      ev.phase.first  <= first;
      ev.phase.last   <= last;
      ev.phase.parity <= parity;
      ev.phase.flash  <= flash;
      ev.phase.row    <= ROW_W'(row);
      if (coarse && first && (c == 0)) begin
        for (int i = 0; i < GATE_CYCLES; i++) begin
          hist[b][row][i] = 0;
        end
        if (row == 0) begin
          for (int r = 0; r < ROWS; r++) begin
            final_ok[b][r]  = 1'b0;
            line_rows[b][r] = 1'b0;
          end
        end
        line_rows[b][row] = 1'b1;
      end
      if ($urandom_range(99) < hit_pct) begin
        ev.hit <= 1'b1;
        if (coarse) begin
          hist[b][row][c]++;
        end
      end
      @(posedge clk);
    end
    ev <= '0;
  endtask

  // Reclaim check around the first coarse gate of a bank
  task automatic line(int unsigned n, int unsigned kc, int unsigned kf, int unsigned hit_pct,
                      bit flash = 1'b0);
    bit          parity;
    bit          was_readable;
    int unsigned lost_before;
    int unsigned rows;
    parity       = n[0];
    rows         = flash ? ROWS : 1;
    was_readable = complete[parity];
    if (readable[parity] !== was_readable) begin
      $error("line %0d: bank %0d readable %b before reclaim, expected %b", n, parity,
             readable[parity], was_readable);
      errors++;
    end
    lost_before = lost_count[parity];
    acc_bank    = parity;
    acc_flash   = flash;
    for (int k = 0; k < kc * rows; k++) begin
      int s;
      s            = k / rows;
      acc_row      = k % rows;
      in_last_shot = (s == kc - 1);
      acc_active   = 1'b1;
      acc_first    = (s == 0);
      if (hammer) begin
        // Writes of words 0 to 94 and, after the first shot, 95 reads fall inside the gate
        hammer_denied_min += (s == 0) ? CH_WORDS - 1 : 2 * CH_WORDS - 1;
      end
      gate(1'b1, s == 0, s == kc - 1, parity, hit_pct, flash, acc_row);
      acc_active = 1'b0;
      if (k == 0) begin
        if (readable[parity] !== 1'b0) begin
          $error("line %0d: bank %0d still readable after reclaim", n, parity);
          errors++;
        end
        if (lost_count[parity] != lost_before + (was_readable ? 1 : 0)) begin
          $error("line %0d: bank %0d lost pulses %0d, expected %0d", n, parity,
                 lost_count[parity] - lost_before, was_readable ? 1 : 0);
          errors++;
        end
        complete[parity] = 1'b0;
      end
      repeat (flash ? FLASH_GAP : GAP) @(posedge clk);
      in_last_shot = 1'b0;
    end
    for (int k = 0; k < kf * rows; k++) begin
      gate(1'b0, k < rows, k >= rows * (kf - 1), parity, hit_pct, flash, k % rows);
      repeat (GAP) @(posedge clk);
    end
  endtask

  string       test;
  int unsigned lines;
  int unsigned kc_max;
  int unsigned pct;

  initial begin
    cycle             = 0;
    errors            = 0;
    rst_n             = 1'b0;
    ev                = '0;
    next_tap          = 0;
    hammer            = 1'b0;
    hammer_denied_min = 0;
    final_ok          = '{default: 1'b0};
    line_rows         = '{default: 1'b0};
    acc_row           = 0;
    acc_flash         = 1'b0;
    rows_read         = 0;
    complete          = '{default: 1'b0};
    if (!$value$plusargs("test=%s", test)) begin
      test = "clm_chist_accum";
    end
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    if (test == "clm_chist_full") begin
      // Every cycle accepted in 255 shots fills every bin
      line(0, 255, 1, 100);
      for (int i = 0; i < GATE_CYCLES; i++) begin
        if (hist[0][0][i] != 255) begin
          $error("reference bin %0d is %0d", i, hist[0][0][i]);
          errors++;
        end
      end
    end else begin
      lines  = 6;
      kc_max = 4;
      for (int n = 0; n < lines; n++) begin
        case (n % 3)
          0: pct = 100;
          1: pct = 30;
          default: pct = $urandom_range(100);
        endcase
        hammer = (n == 3) || (n == 4);
        line(n, 1 + $urandom_range(kc_max - 1), 1 + $urandom_range(1), pct);
      end
      // Hammered shots must leave the accumulator its two slots per word
      if (hammer_grants == 0 || hammer_cycles - hammer_grants < hammer_denied_min) begin
        $error("hammered bank: %0d grants in %0d cycles, at least %0d must be refused",
               hammer_grants, hammer_cycles, hammer_denied_min);
        errors++;
      end

      // Flash lines between line-mode lines, so row regions hold old counts
      // when their lazy clear comes, and a hammered flash line
      hammer_grants     = 0;
      hammer_cycles     = 0;
      hammer_denied_min = 0;
      for (int n = 6; n < 14; n++) begin
        bit flash;
        flash  = (ROWS > 1) && (n % 4 != 3);
        hammer = (n == 9);
        case (n % 3)
          0: pct = 100;
          1: pct = 30;
          default: pct = $urandom_range(100);
        endcase
        line(n, 1 + $urandom_range(2), 1 + $urandom_range(1), pct, flash);
      end
      if (hammer_grants == 0 || hammer_cycles - hammer_grants < hammer_denied_min) begin
        $error("hammered bank: %0d grants in %0d cycles, at least %0d must be refused",
               hammer_grants, hammer_cycles, hammer_denied_min);
        errors++;
      end
      if (ROWS > 1 && rows_read == 0) begin
        $error("no readout of a row region above row 0 was checked");
        errors++;
      end
    end
    repeat (200) @(posedge clk);

    if (dones == 0 || dmas_checked == 0) begin
      $error("nothing checked: %0d banks done, %0d readouts", dones, dmas_checked);
      errors++;
    end
    if (taps != dones * CH_WORDS) begin
      $error("%0d taps for %0d finished banks", taps, dones);
      errors++;
    end
    $display("banks %0d, readouts checked %0d, grants %0d, hammered grants %0d of %0d cycles",
             dones, dmas_checked, grants, hammer_grants, hammer_cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
