// One increment per accept in the row's own region of the coarse bank, flash and line mode
module clm_chist_flash_proof
  import clm_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_start,
    input logic                   i_last_shot,
    input logic                   i_flash,
    input logic [  CH_ADDR_W-1:0] i_word,
    input logic                   i_hit,
    input logic [      SUB_W-1:0] i_sub,
    input logic                   i_dma_req,
    input logic                   i_dma_bank,
    input logic [BANK_ADDR_W-1:0] i_dma_addr
);

  localparam int unsigned TAP_LATENCY = 3;
  localparam logic [CH_ADDR_W-1:0] LAST_WORD = CH_ADDR_W'(CH_WORDS - 1);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS - 1);
  localparam int unsigned STAGE_W = CH_ADDR_W + ROW_W + 4;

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
  // Shots come in the sequencer's order: in flash mode rows 0 to ROWS - 1 take
  // one shot each per round, and first and last mark the first and the last
  // round of the phase, so each row sees a line-mode phase of its own. The
  // mode is chosen at the start of each line. A gate starts at word 0 and
  // ends after word 95, and the words between come in any order, as long as
  // no word follows itself, which keeps every state close to reset.
  logic                   in_gate_r;
  logic   [CH_ADDR_W-1:0] word_r;
  logic   [    SUB_W-1:0] slot_r;
  phase_t                 gate_phase_r;
  logic                   line_coarse_r;
  logic                   round_first_r;
  logic                   round_last_r;
  logic   [    ROW_W-1:0] row_next_r;
  logic                   flash_r;
  logic                   parity_r;
  logic                   start;
  logic                   started_r;
  logic                   line_start;
  logic                   flash_now;
  logic                   last_now;
  logic                   round_end;
  logic   [CH_ADDR_W-1:0] word;
  phase_t                 start_phase;
  event_t                 ev;

  assign start = i_start && i_rst_n && !in_gate_r;
  assign word = (start || (slot_r == '0)) ? i_word : word_r;
  assign line_start = line_coarse_r && round_first_r && (row_next_r == '0);
  assign flash_now = line_start ? i_flash : flash_r;
  assign last_now = (row_next_r == '0) ? i_last_shot : round_last_r;
  assign round_end = !flash_now || (row_next_r == LAST_ROW);

  always_comb begin
    if (start) begin
      assume (i_word == '0);
    end
    if (in_gate_r && (slot_r == '0)) begin
      assume (32'(i_word) < CH_WORDS);
      assume (i_word != word_r);
    end
  end

  always_comb begin
    start_phase.flash  = flash_now;
    start_phase.row    = row_next_r;
    start_phase.coarse = line_coarse_r;
    start_phase.first  = round_first_r;
    start_phase.last   = last_now;
    start_phase.parity = parity_r;
  end

  always_ff @(posedge i_clk) begin
    started_r <= start;
    if (!i_rst_n) begin
      in_gate_r     <= 1'b0;
      slot_r        <= '0;
      line_coarse_r <= 1'b1;
      round_first_r <= 1'b1;
      row_next_r    <= '0;
      flash_r       <= 1'b0;
      parity_r      <= 1'b0;
    end else begin
      if (start) begin
        gate_phase_r <= start_phase;
        flash_r      <= flash_now;
        round_last_r <= last_now;
        if (!round_end) begin
          row_next_r <= row_next_r + 1'b1;
        end else begin
          row_next_r    <= '0;
          round_first_r <= last_now;
          if (last_now) begin
            line_coarse_r <= !line_coarse_r;
            if (!line_coarse_r) begin
              parity_r <= !parity_r;
            end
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
  logic                                    tap_valid;
  logic   [CH_ADDR_W-1:0]                  tap_addr;
  logic   [    ROW_W-1:0]                  tap_row;
  logic   [   WORD_W-1:0]                  tap_data;
  logic                                    dma_gnt;
  logic                                    dma_valid;
  logic   [   WORD_W-1:0]                  dma_data;
  logic   [          1:0]                  readable;
  logic   [          1:0]                  lost;
  logic   [          1:0]                  ram_en;
  logic   [          1:0]                  ram_we;
  logic   [          1:0][BANK_ADDR_W-1:0] ram_addr;
  logic   [          1:0][     WORD_W-1:0] ram_wdata;
  logic   [          1:0][BANK_ADDR_W-1:0] track_addr;
  logic   [          1:0][     WORD_W-1:0] track_data;
  event_t                                  unit_event;
  logic   [  STAGE_W-1:0]                  unit_sum;
  logic   [  STAGE_W-1:0]                  unit_wr;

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
      .o_row0_stages  (),
      .o_event        (unit_event),
      .o_sum_stage    (unit_sum),
      .o_wr_stage     (unit_wr)
  );

  // Tracked row region and word
  // The probe gives the RAM model of one free row region of the bank, and
  // its tracked word with the row above it names the bank address. Words 96
  // to 127 of a region hold no bins.
  logic [CH_ADDR_W-1:0] track_word;
  logic [    ROW_W-1:0] track_row;
  logic [ COARSE_W-1:0] track_beat;

  assign track_word = track_addr[track_bank_r][CH_ADDR_W-1:0];
  assign track_row  = ROW_W'(track_addr[track_bank_r] >> CH_ADDR_W);
  assign track_beat = {track_word, track_bin_r};

  always_comb begin
    assume (32'(track_word) < CH_WORDS);
  end

  // Shadow count of the tracked bin, from the accepts of its row and bank only
  logic             row_beat;
  logic             track_hit;
  logic [BIN_W-1:0] count_r;
  logic             count_ok_r;

  assign row_beat = ev.valid && ev.phase.coarse && (ev.phase.parity == track_bank_r)
      && (ev.phase.row == track_row);
  assign track_hit = row_beat && (ev.coarse == track_beat);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_ok_r <= 1'b0;
    end else if (track_hit) begin
      count_r <= (ev.phase.first ? '0 : count_r) + BIN_W'(ev.hit);
      if (ev.phase.first) begin
        count_ok_r <= 1'b1;
      end
    end
  end

  // Stage copies, two and three cycles behind the events as the unit's
  event_t               ev_r;
  logic                 sum_take;
  logic   [STAGE_W-1:0] sum_r;
  logic   [STAGE_W-1:0] wr_r;

  assign sum_take = ev_r.valid && ev_r.phase.coarse && (ev_r.coarse[SUB_W-1:0] == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_r             <= '0;
      sum_r[STAGE_W-1] <= 1'b0;
      wr_r[STAGE_W-1]  <= 1'b0;
    end else begin
      ev_r             <= ev;
      sum_r[STAGE_W-1] <= sum_take;
      wr_r[STAGE_W-1]  <= sum_r[STAGE_W-1];
    end
    if (sum_take) begin
      sum_r[STAGE_W-2:0] <= {
        ev_r.coarse[COARSE_W-1:SUB_W],
        ev_r.phase.parity,
        ev_r.phase.last,
        ev_r.phase.row,
        !ev_r.phase.flash || (ev_r.phase.row == LAST_ROW)
      };
    end
    if (sum_r[STAGE_W-1]) begin
      wr_r[STAGE_W-2:0] <= sum_r[STAGE_W-2:0];
    end
  end

  // Expected taps
  logic [TAP_LATENCY-1:0]                tap_expect_r;
  logic [TAP_LATENCY-1:0][CH_ADDR_W-1:0] tap_word_r;
  logic [TAP_LATENCY-1:0]                tap_bank_r;
  logic [TAP_LATENCY-1:0][    ROW_W-1:0] tap_row_r;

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
    tap_row_r  <= {tap_row_r[TAP_LATENCY-2:0], ev.phase.row};
  end

  // Expected writes of the tracked word, and the span of its read-modify-write
  logic                   word_beat;
  logic [TAP_LATENCY-1:0] write_expect_r;
  logic                   flight;

  assign word_beat = row_beat && (word == track_word);
  assign flight = (in_gate_r && gate_phase_r.coarse && (gate_phase_r.parity == track_bank_r)
      && (gate_phase_r.row == track_row) && (word_r == track_word) && (slot_r != '0))
      || (write_expect_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_expect_r <= '0;
    end else begin
      write_expect_r <= {write_expect_r[TAP_LATENCY-2:0], word_beat && (slot_r == '1)};
    end
  end

  // Expected readout returns, two cycles after the grant
  // A readable bank sees no beat of its parity until row 0's first coarse
  // gate of its next line, which closes it a cycle after its first beat. A
  // grant in that one cycle still reads the last line's count, while the
  // shadow has moved on, so it is not checked.
  logic                  reclaim_gate;
  logic [1:0]            read_r;
  logic [1:0]            read_track_r;
  logic [1:0][BIN_W-1:0] read_count_r;

  assign reclaim_gate = in_gate_r && gate_phase_r.coarse && (gate_phase_r.parity == track_bank_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
    end else begin
      read_r <= {read_r[0], dma_gnt};
    end
    read_track_r <= {
      read_track_r[0],
      dma_gnt && (i_dma_bank == track_bank_r) && (i_dma_addr == track_addr[track_bank_r])
        && readable[track_bank_r] && count_ok_r && !reclaim_gate
    };
    read_count_r <= {read_count_r[0], count_r};
  end

  // Checks
  // A write of the tracked word at any other time than three cycles after the
  // last beat of that word in its own row is a write from another row or
  // word, or a second write, and fails the write time check.
  logic             track_write;
  logic [BIN_W-1:0] write_bin;
  logic [BIN_W-1:0] tap_bin;
  logic [BIN_W-1:0] read_bin;
  logic [BIN_W-1:0] ram_bin;

  assign track_write = ram_en[track_bank_r] && ram_we[track_bank_r]
      && (ram_addr[track_bank_r] == track_addr[track_bank_r]);
  assign write_bin = ram_wdata[track_bank_r][track_bin_r*BIN_W+:BIN_W];
  assign tap_bin = tap_data[track_bin_r*BIN_W+:BIN_W];
  assign read_bin = dma_data[track_bin_r*BIN_W+:BIN_W];
  assign ram_bin = track_data[track_bank_r][track_bin_r*BIN_W+:BIN_W];

  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (track_write == write_expect_r[TAP_LATENCY-1]);
      if (track_write && count_ok_r) begin
        assert (write_bin == count_r);
      end
      assert (tap_valid == tap_expect_r[TAP_LATENCY-1]);
      if (tap_valid) begin
        assert (tap_addr == tap_word_r[TAP_LATENCY-1]);
        assert (tap_row == tap_row_r[TAP_LATENCY-1]);
      end
      if (tap_valid && (tap_bank_r[TAP_LATENCY-1] == track_bank_r) && (tap_addr == track_word)
          && (tap_row == track_row) && count_ok_r) begin
        assert (tap_bin == count_r);
      end
      assert (dma_valid == read_r[1]);
      if (read_r[1] && read_track_r[1]) begin
        assert (read_bin == read_count_r[1]);
      end
    end
  end

  // Invariants for the induction
  // The unit's stage registers hold the beats that the harness gave it. The
  // RAM holds the shadow whenever no read-modify-write of it is under way. A
  // readable bank sees no coarse gate of its parity other than row 0's first
  // of the next line.
  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (in_gate_r || (slot_r == '0));
      assert (unit_event == ev_r);
      assert (unit_sum[STAGE_W-1] == sum_r[STAGE_W-1]);
      if (sum_r[STAGE_W-1]) begin
        assert (unit_sum == sum_r);
      end
      assert (unit_wr[STAGE_W-1] == wr_r[STAGE_W-1]);
      if (wr_r[STAGE_W-1]) begin
        assert (unit_wr == wr_r);
      end
      if (row_next_r != '0) begin
        assert (flash_r);
      end
      if (in_gate_r) begin
        assert (gate_phase_r.flash == flash_r);
        assert (gate_phase_r.flash || (gate_phase_r.row == '0));
        assert (round_last_r == gate_phase_r.last);
        if (gate_phase_r.flash && (gate_phase_r.row != LAST_ROW)) begin
          assert (row_next_r == gate_phase_r.row + 1'b1);
          assert (round_first_r == gate_phase_r.first);
          assert (line_coarse_r == gate_phase_r.coarse);
          assert (parity_r == gate_phase_r.parity);
        end else begin
          assert (row_next_r == '0);
          assert (round_first_r == gate_phase_r.last);
          assert (line_coarse_r == (gate_phase_r.coarse ^ gate_phase_r.last));
          assert (parity_r == (gate_phase_r.parity ^ (gate_phase_r.last && !gate_phase_r.coarse)));
        end
      end
      if (count_ok_r && !flight) begin
        assert (ram_bin == count_r);
      end
      if (readable[track_bank_r]) begin
        assert (!(in_gate_r && gate_phase_r.coarse && (gate_phase_r.parity == track_bank_r))
                || (gate_phase_r.first && (gate_phase_r.row == '0) && started_r));
        assert (!(!in_gate_r && line_coarse_r && (parity_r == track_bank_r)
                  && !(round_first_r && (row_next_r == '0))));
      end
    end
  end

endmodule
