// Coarse histogram testbench: accumulation, tap and readout port
module tb_clm_chist;
  import clm_pkg::*;

  localparam int unsigned GAP = 200;
  localparam int unsigned WATCHDOG = 4_000_000;

  logic                   clk;
  logic                   rst_n;
  event_t                 ev;
  logic                   tap_valid;
  logic   [CH_ADDR_W-1:0] tap_addr;
  logic   [   WORD_W-1:0] tap_data;
  logic                   dma_req;
  logic                   dma_bank;
  logic   [CH_ADDR_W-1:0] dma_addr;
  logic                   dma_gnt;
  logic                   dma_valid;
  logic   [   WORD_W-1:0] dma_data;
  logic   [          1:0] readable;
  logic   [          1:0] lost;

  clm_chist u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_event        (ev),
      .o_tap_valid    (tap_valid),
      .o_tap_addr     (tap_addr),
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

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // Reference histograms built from the stimulus
  int unsigned              hist         [2] [GATE_CYCLES];
  logic        [WORD_W-1:0] final_words  [2] [   CH_WORDS];
  bit                       final_ok     [2];
  bit                       complete     [2];
  bit                       in_last_shot;
  bit                       acc_bank;
  bit                       acc_active;
  bit                       acc_first;

  function automatic logic [WORD_W-1:0] ref_word(int b, int w);
    logic [WORD_W-1:0] word;
    for (int k = 0; k < WORD_BINS; k++) begin
      word[k*BIN_W+:BIN_W] = BIN_W'(hist[b][WORD_BINS*w+k]);
    end
    return word;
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
        if (tap_addr != CH_ADDR_W'(next_tap)) begin
          $error("tap word %0d, expected %0d", tap_addr, next_tap);
          errors++;
        end
        if (tap_data !== ref_word(acc_bank, int'(tap_addr))) begin
          $error("tap word %0d data %h, expected %h", tap_addr, tap_data, ref_word(
                 acc_bank, int'(tap_addr)));
          errors++;
        end
        next_tap = (next_tap + 1) % CH_WORDS;
      end
      // The bank opens for the readout right after the tap of its last word
      if (tap95_prev) begin
        dones++;
        if (readable[acc_bank] !== 1'b1) begin
          $error("bank %0d not readable after the tap of its last word", acc_bank);
          errors++;
        end
        for (int w = 0; w < CH_WORDS; w++) begin
          final_words[acc_bank][w] = ref_word(acc_bank, w);
        end
        final_ok[acc_bank] = 1'b1;
        complete[acc_bank] = 1'b1;
      end
      tap95_prev = tap_valid && (tap_addr == CH_ADDR_W'(CH_WORDS - 1));
    end
  end

  // Read returns, two cycles after the grant
  logic                        dma_d1;
  logic                        dma_d2;
  logic                        dma_chk_d1;
  logic                        dma_chk_d2;
  logic                        dma_bank_d1;
  logic                        dma_bank_d2;
  logic        [CH_ADDR_W-1:0] dma_addr_d1;
  logic        [CH_ADDR_W-1:0] dma_addr_d2;
  int unsigned                 dmas_checked;
  int unsigned                 grants;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_d1 <= 1'b0;
      dma_d2 <= 1'b0;
      dma_chk_d1 <= 1'b0;
      dma_chk_d2 <= 1'b0;
    end else begin
      dma_d1      <= dma_gnt;
      dma_d2      <= dma_d1;
      dma_chk_d1  <= dma_gnt && readable[dma_bank] && final_ok[dma_bank];
      dma_chk_d2  <= dma_chk_d1;
      dma_bank_d1 <= dma_bank;
      dma_bank_d2 <= dma_bank_d1;
      dma_addr_d1 <= dma_addr;
      dma_addr_d2 <= dma_addr_d1;

      if (dma_valid !== dma_d2) begin
        $error("readout valid %b, expected %b", dma_valid, dma_d2);
        errors++;
      end else if (dma_d2 && dma_chk_d2) begin
        dmas_checked++;
        if (dma_data !== final_words[dma_bank_d2][dma_addr_d2]) begin
          $error("readout bank %0d word %0d data %h, expected %h", dma_bank_d2, dma_addr_d2,
                 dma_data, final_words[dma_bank_d2][dma_addr_d2]);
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
      dma_addr <= CH_ADDR_W'($urandom_range(CH_WORDS - 1));
    end else begin
      dma_req  <= ($urandom_range(1) == 1);
      dma_bank <= 1'($urandom_range(1));
      dma_addr <= CH_ADDR_W'($urandom_range(CH_WORDS - 1));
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
  task automatic gate(bit coarse, bit first, bit last, bit parity, int unsigned hit_pct);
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
      if (coarse && first && (c == 0)) begin
        for (int i = 0; i < GATE_CYCLES; i++) begin
          hist[b][i] = 0;
        end
        final_ok[b] = 1'b0;
      end
      if ($urandom_range(99) < hit_pct) begin
        ev.hit <= 1'b1;
        if (coarse) begin
          hist[b][c]++;
        end
      end
      @(posedge clk);
    end
    ev <= '0;
  endtask

  // Reclaim check around the first coarse gate of a bank
  task automatic line(int unsigned n, int unsigned kc, int unsigned kf, int unsigned hit_pct);
    bit          parity;
    bit          was_readable;
    int unsigned lost_before;
    parity       = n[0];
    was_readable = complete[parity];
    if (readable[parity] !== was_readable) begin
      $error("line %0d: bank %0d readable %b before reclaim, expected %b", n, parity,
             readable[parity], was_readable);
      errors++;
    end
    lost_before = lost_count[parity];
    acc_bank    = parity;
    for (int s = 0; s < kc; s++) begin
      in_last_shot = (s == kc - 1);
      acc_active   = 1'b1;
      acc_first    = (s == 0);
      if (hammer) begin
        // Writes of words 0 to 94 and, after the first shot, 95 reads fall inside the gate
        hammer_denied_min += (s == 0) ? CH_WORDS - 1 : 2 * CH_WORDS - 1;
      end
      gate(1'b1, s == 0, s == kc - 1, parity, hit_pct);
      acc_active = 1'b0;
      if (s == 0) begin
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
      repeat (GAP) @(posedge clk);
      in_last_shot = 1'b0;
    end
    for (int s = 0; s < kf; s++) begin
      gate(1'b0, s == 0, s == kf - 1, parity, hit_pct);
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
        if (hist[0][i] != 255) begin
          $error("reference bin %0d is %0d", i, hist[0][i]);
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
