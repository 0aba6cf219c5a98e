// One increment per accept in the coarse accumulator, across bank swaps
module clm_chist_incr_proof
  import clm_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_start,
    input logic                   i_last_shot,
    input logic [  CH_ADDR_W-1:0] i_word,
    input logic                   i_hit,
    input logic [      SUB_W-1:0] i_sub,
    input logic                   i_dma_req,
    input logic                   i_dma_bank,
    input logic [BANK_ADDR_W-1:0] i_dma_addr
);

  localparam int unsigned TAP_LATENCY = 3;
  localparam logic [CH_ADDR_W-1:0] LAST_WORD = CH_ADDR_W'(CH_WORDS - 1);

  // Reset in the first step
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Tracked bank and bin, free but constant
  logic             track_bank_r;
  logic [SUB_W-1:0] track_bin_r;

  always_ff @(posedge i_clk) begin
    track_bank_r <= track_bank_r;
    track_bin_r  <= track_bin_r;
  end

  // Line order and gates
  // A gate starts at word 0 and ends after word 95, and the words between
  // come in any order, as long as no word follows itself. The real order is
  // one of these, and the freedom keeps every state within a few cycles of
  // reset, which the induction needs.
  logic                   in_gate_r;
  logic   [CH_ADDR_W-1:0] word_r;
  logic   [    SUB_W-1:0] slot_r;
  phase_t                 gate_phase_r;
  logic                   line_coarse_r;
  logic                   shot_first_r;
  logic                   parity_r;
  logic                   start;
  logic                   started_r;
  logic   [CH_ADDR_W-1:0] word;
  phase_t                 start_phase;
  event_t                 ev;

  assign start = i_start && i_rst_n && !in_gate_r;
  assign word  = (start || (slot_r == '0)) ? i_word : word_r;

  always_comb begin
    if (start) begin
      assume (i_word == '0);
    end
    if (in_gate_r && (slot_r == '0)) begin
      assume (32'(i_word) < CH_WORDS);
      assume (i_word != word_r);
    end
  end

  // Line mode only, so every shot is row 0's
  always_comb begin
    start_phase.flash  = 1'b0;
    start_phase.row    = '0;
    start_phase.coarse = line_coarse_r;
    start_phase.first  = shot_first_r;
    start_phase.last   = i_last_shot;
    start_phase.parity = parity_r;
  end

  always_ff @(posedge i_clk) begin
    started_r <= start;
    if (!i_rst_n) begin
      in_gate_r     <= 1'b0;
      slot_r        <= '0;
      line_coarse_r <= 1'b1;
      shot_first_r  <= 1'b1;
      parity_r      <= 1'b0;
    end else begin
      if (start) begin
        gate_phase_r <= start_phase;
        shot_first_r <= i_last_shot;
        if (i_last_shot) begin
          line_coarse_r <= !line_coarse_r;
          if (!line_coarse_r) begin
            parity_r <= !parity_r;
          end
        end
      end
      if (start || in_gate_r) begin
        in_gate_r <= !ev.last;
        slot_r    <= slot_r + 1'b1;
        word_r    <= word;
      end
    end
  end

  always_comb begin
    ev        = '0;
    ev.valid  = start || in_gate_r;
    ev.first  = start;
    ev.coarse = {word, slot_r};
    ev.last   = ev.valid && (word == LAST_WORD) && (slot_r == '1);
    ev.hit    = ev.valid && i_hit;
    ev.sub    = i_sub;
    ev.phase  = start ? start_phase : gate_phase_r;
  end

  // Unit
  logic                                  tap_valid;
  logic [CH_ADDR_W-1:0]                  tap_addr;
  logic [    ROW_W-1:0]                  tap_row;
  logic [   WORD_W-1:0]                  tap_data;
  logic                                  dma_gnt;
  logic                                  dma_valid;
  logic [   WORD_W-1:0]                  dma_data;
  logic [          1:0]                  readable;
  logic [          1:0]                  lost;
  logic [          1:0]                  ram_en;
  logic [          1:0]                  ram_we;
  logic [          1:0][BANK_ADDR_W-1:0] ram_addr;
  logic [          1:0][     WORD_W-1:0] ram_wdata;
  logic [          1:0][BANK_ADDR_W-1:0] track_addr;
  logic [          1:0][     WORD_W-1:0] track_data;
  logic                                  row0_stages;

  clm_chist_probe u_probe (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_event        (ev),
      .o_tap_valid    (tap_valid),
      .o_tap_addr     (tap_addr),
      .o_tap_row      (tap_row),
      .o_tap_data     (tap_data),
      .i_dma_req      (i_dma_req),
      .i_dma_bank     (i_dma_bank),
      .i_dma_addr     (i_dma_addr),
      .o_dma_gnt      (dma_gnt),
      .o_dma_valid    (dma_valid),
      .o_dma_data     (dma_data),
      .o_bank_readable(readable),
      .o_bank_lost    (lost),
      .o_ram_en       (ram_en),
      .o_ram_we       (ram_we),
      .o_ram_addr     (ram_addr),
      .o_ram_wdata    (ram_wdata),
      .o_track_addr   (track_addr),
      .o_track_data   (track_data),
      .o_row0_stages  (row0_stages)
  );

  // Shadow count of the tracked bin, and its value at the end of the line
  // The tracked word is the one that the bank's RAM model keeps. It is held
  // in row 0's region, the only one that a line-mode shot uses.
  logic [CH_ADDR_W-1:0] track_word;
  logic [ COARSE_W-1:0] track_beat;
  logic                 track_hit;
  logic                 line_end;
  logic [    BIN_W-1:0] count_r;
  logic [    BIN_W-1:0] count_nxt;
  logic                 count_ok_r;
  logic [    BIN_W-1:0] total_r;
  logic                 total_ok_r;

  assign track_word = track_addr[track_bank_r][CH_ADDR_W-1:0];

  always_comb begin
    assume ((track_addr[track_bank_r] >> CH_ADDR_W) == '0);
  end
  assign track_beat = {track_word, track_bin_r};
  assign track_hit = ev.valid && ev.phase.coarse && (ev.phase.parity == track_bank_r)
      && (ev.coarse == track_beat);
  assign line_end = ev.valid && ev.last && ev.phase.coarse && ev.phase.last
      && (ev.phase.parity == track_bank_r);
  assign count_nxt = track_hit ? (ev.phase.first ? '0 : count_r) + BIN_W'(ev.hit) : count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_ok_r <= 1'b0;
      total_ok_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      if (track_hit && ev.phase.first) begin
        count_ok_r <= 1'b1;
      end
      if (line_end) begin
        total_r    <= count_nxt;
        total_ok_r <= count_ok_r || (track_hit && ev.phase.first);
      end
    end
  end

  // Expected taps
  logic [TAP_LATENCY-1:0]                tap_expect_r;
  logic [TAP_LATENCY-1:0][CH_ADDR_W-1:0] tap_word_r;
  logic [TAP_LATENCY-1:0]                tap_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_expect_r <= '0;
    end else begin
      tap_expect_r <= {
        tap_expect_r[TAP_LATENCY-2:0],
        ev.valid && ev.phase.coarse && ev.phase.last && (ev.coarse[SUB_W-1:0] == '1)
      };
    end
    tap_word_r <= {tap_word_r[TAP_LATENCY-2:0], ev.coarse[COARSE_W-1:SUB_W]};
    tap_bank_r <= {tap_bank_r[TAP_LATENCY-2:0], ev.phase.parity};
  end

  // Expected writes of the tracked word, and the span of its read-modify-write
  logic                   word_beat;
  logic [TAP_LATENCY-1:0] write_expect_r;
  logic                   flight;

  assign word_beat = ev.valid && ev.phase.coarse && (ev.phase.parity == track_bank_r)
      && (word == track_word);
  assign flight = (in_gate_r && gate_phase_r.coarse && (gate_phase_r.parity == track_bank_r)
      && (word_r == track_word) && (slot_r != '0)) || (write_expect_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_expect_r <= '0;
    end else begin
      write_expect_r <= {write_expect_r[TAP_LATENCY-2:0], word_beat && (slot_r == '1)};
    end
  end

  // Expected readout returns, two cycles after the grant
  logic [1:0]            read_r;
  logic [1:0]            read_track_r;
  logic [1:0][BIN_W-1:0] read_total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
    end else begin
      read_r <= {read_r[0], dma_gnt};
    end
    read_track_r <= {
      read_track_r[0],
      dma_gnt && (i_dma_bank == track_bank_r)
        && (i_dma_addr == BANK_ADDR_W'(track_word)) && readable[track_bank_r] && total_ok_r
    };
    read_total_r <= {read_total_r[0], total_r};
  end

  // Checks
  logic             track_write;
  logic [BIN_W-1:0] write_bin;
  logic [BIN_W-1:0] tap_bin;
  logic [BIN_W-1:0] read_bin;
  logic [BIN_W-1:0] ram_bin;

  assign track_write = ram_en[track_bank_r] && ram_we[track_bank_r]
      && (ram_addr[track_bank_r] == BANK_ADDR_W'(track_word));
  assign write_bin = ram_wdata[track_bank_r][track_bin_r*BIN_W+:BIN_W];
  assign tap_bin = tap_data[track_bin_r*BIN_W+:BIN_W];
  assign read_bin = dma_data[track_bin_r*BIN_W+:BIN_W];
  assign ram_bin = track_data[track_bank_r][track_bin_r*BIN_W+:BIN_W];

  always_comb begin
    if (!init_r && i_rst_n) begin
      if (track_write && count_ok_r) begin
        assert (write_bin == count_r);
      end
      assert (tap_valid == tap_expect_r[TAP_LATENCY-1]);
      if (tap_valid) begin
        assert (tap_addr == tap_word_r[TAP_LATENCY-1]);
        assert (tap_row == '0);
      end
      if (tap_valid && (tap_bank_r[TAP_LATENCY-1] == track_bank_r) && (tap_addr == track_word)
          && count_ok_r) begin
        assert (tap_bin == count_r);
      end
      assert (dma_valid == read_r[1]);
      if (read_r[1] && read_track_r[1]) begin
        assert (read_bin == read_total_r[1]);
      end
    end
  end

  // Invariants for the induction
  // The tracked word is written exactly when expected, and the RAM holds the
  // shadow whenever no read-modify-write of it is under way. A readable bank
  // holds the line's final count and sees no coarse gate of its parity other
  // than the first of the next line.
  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (in_gate_r || (slot_r == '0));
      assert (row0_stages);
      if (in_gate_r) begin
        assert (!gate_phase_r.flash && (gate_phase_r.row == '0));
        assert (shot_first_r == gate_phase_r.last);
        assert (line_coarse_r == (gate_phase_r.coarse ^ gate_phase_r.last));
        assert (parity_r == (gate_phase_r.parity ^ (gate_phase_r.last && !gate_phase_r.coarse)));
      end
      assert (track_write == write_expect_r[TAP_LATENCY-1]);
      if (count_ok_r && !flight) begin
        assert (ram_bin == count_r);
      end
      if (readable[track_bank_r] && total_ok_r) begin
        assert (ram_bin == total_r);
      end
      if (readable[track_bank_r]) begin
        assert (!(in_gate_r && gate_phase_r.coarse && (gate_phase_r.parity == track_bank_r))
                || (gate_phase_r.first && started_r));
        assert (!(!in_gate_r && line_coarse_r && (parity_r == track_bank_r) && !shot_first_r));
      end
    end
  end

endmodule
