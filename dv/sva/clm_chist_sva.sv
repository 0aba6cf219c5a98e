// One increment per accept in the coarse accumulator, every bin of every row
module clm_chist_sva
  import clm_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input event_t                                  i_event,
    input logic                                    i_tap_valid,
    input logic   [  CH_ADDR_W-1:0]                i_tap_addr,
    input logic   [      ROW_W-1:0]                i_tap_row,
    input logic   [     WORD_W-1:0]                i_tap_data,
    input logic                                    i_dma_bank,
    input logic   [BANK_ADDR_W-1:0]                i_dma_addr,
    input logic                                    i_dma_gnt,
    input logic                                    i_dma_valid,
    input logic   [     WORD_W-1:0]                i_dma_data,
    input logic   [            1:0]                i_readable,
    input logic   [     2*ROWS-1:0]                i_ram_en,
    input logic   [     2*ROWS-1:0]                i_ram_we,
    input logic   [     2*ROWS-1:0][CH_ADDR_W-1:0] i_ram_addr,
    input logic   [     WORD_W-1:0]                i_ram_wdata
);

  localparam int unsigned TAP_LATENCY = 3;

  // Shadow counts, and their values at the end of each bank's last line
  // A row region is 128 words of the bank address, of which the first 96 hold bins
  localparam int unsigned REGION_W = (ROWS > 1) ? 7 : CH_ADDR_W;

  logic [BIN_W-1:0] count_r     [2][ROWS][GATE_CYCLES];
  logic             count_ok_r  [2][ROWS][GATE_CYCLES];
  logic [BIN_W-1:0] total_r     [2][ROWS][GATE_CYCLES];
  logic             total_ok_r  [2][ROWS][GATE_CYCLES];
  logic             coarse_beat;
  logic             bank;
  int               row;

  assign coarse_beat = i_event.valid && i_event.phase.coarse;
  assign bank = i_event.phase.parity;
  assign row = (ROWS > 1) ? int'(i_event.phase.row) : 0;

  function automatic int addr_row(logic [BANK_ADDR_W-1:0] a);
    return (ROWS > 1) ? int'(a) >> REGION_W : 0;
  endfunction

  function automatic logic [CH_ADDR_W-1:0] addr_word(logic [BANK_ADDR_W-1:0] a);
    return CH_ADDR_W'(int'(a) % (1 << REGION_W));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < 2; b++) begin
        for (int r = 0; r < ROWS; r++) begin
          for (int i = 0; i < GATE_CYCLES; i++) begin
            count_ok_r[b][r][i] <= 1'b0;
            total_ok_r[b][r][i] <= 1'b0;
          end
        end
      end
    end else if (coarse_beat) begin
      count_r[bank][row][i_event.coarse] <= (i_event.phase.first ? '0
          : count_r[bank][row][i_event.coarse]) + BIN_W'(i_event.hit);
      if (i_event.phase.first) begin
        count_ok_r[bank][row][i_event.coarse] <= 1'b1;
      end
      if (i_event.last && i_event.phase.last) begin
        for (int i = 0; i < GATE_CYCLES; i++) begin
          total_r[bank][row][i]    <= count_r[bank][row][i];
          total_ok_r[bank][row][i] <= count_ok_r[bank][row][i];
        end
        total_r[bank][row][i_event.coarse] <= (i_event.phase.first ? '0
            : count_r[bank][row][i_event.coarse]) + BIN_W'(i_event.hit);
        total_ok_r[bank][row][i_event.coarse] <= count_ok_r[bank][row][i_event.coarse]
            || i_event.phase.first;
      end
    end
  end

  function automatic logic [WORD_W-1:0] count_word(logic b, int r, logic [CH_ADDR_W-1:0] w);
    for (int k = 0; k < WORD_BINS; k++) begin
      count_word[k*BIN_W+:BIN_W] = count_r[b][r][WORD_BINS*w+k];
    end
  endfunction

  function automatic logic [WORD_W-1:0] total_word(logic b, int r, logic [CH_ADDR_W-1:0] w);
    for (int k = 0; k < WORD_BINS; k++) begin
      total_word[k*BIN_W+:BIN_W] = total_r[b][r][WORD_BINS*w+k];
    end
  endfunction

  function automatic logic count_ok(logic b, int r, logic [CH_ADDR_W-1:0] w);
    return (r < ROWS) && (32'(w) < CH_WORDS) && count_ok_r[b][r][WORD_BINS*w];
  endfunction

  function automatic logic total_ok(logic b, int r, logic [CH_ADDR_W-1:0] w);
    return (r < ROWS) && (32'(w) < CH_WORDS) && total_ok_r[b][r][WORD_BINS*w];
  endfunction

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
        coarse_beat && i_event.phase.last && (i_event.coarse[SUB_W-1:0] == '1)
      };
    end
    tap_word_r <= {tap_word_r[TAP_LATENCY-2:0], i_event.coarse[COARSE_W-1:SUB_W]};
    tap_bank_r <= {tap_bank_r[TAP_LATENCY-2:0], bank};
    tap_row_r  <= {tap_row_r[TAP_LATENCY-2:0], ROW_W'(row)};
  end

  // Expected bank writes, one per coarse word, into the region of its row
  logic [TAP_LATENCY-1:0]                write_expect_r;
  logic [TAP_LATENCY-1:0]                write_bank_r;
  logic [TAP_LATENCY-1:0][    ROW_W-1:0] write_row_r;
  logic [TAP_LATENCY-1:0][CH_ADDR_W-1:0] write_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_expect_r <= '0;
    end else begin
      write_expect_r <= {
        write_expect_r[TAP_LATENCY-2:0], coarse_beat && (i_event.coarse[SUB_W-1:0] == '1)
      };
    end
    write_bank_r <= {write_bank_r[TAP_LATENCY-2:0], bank};
    write_row_r  <= {write_row_r[TAP_LATENCY-2:0], ROW_W'(row)};
    write_word_r <= {write_word_r[TAP_LATENCY-2:0], i_event.coarse[COARSE_W-1:SUB_W]};
  end

  // Readout returns, two cycles after the grant
  logic [1:0]             read_r;
  logic [1:0]             read_check_r;
  logic [1:0][WORD_W-1:0] read_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r       <= '0;
      read_check_r <= '0;
    end else begin
      read_r <= {read_r[0], i_dma_gnt};
      read_check_r <= {
        read_check_r[0],
        i_dma_gnt && i_readable[i_dma_bank] && total_ok(
            i_dma_bank, addr_row(i_dma_addr), addr_word(i_dma_addr)
        )
      };
    end
    read_word_r <= {
      read_word_r[0], total_word(i_dma_bank, addr_row(i_dma_addr), addr_word(i_dma_addr))
    };
  end

  // Checks
  // Every row region has a port of its own
  for (genvar r = 0; r < 2 * ROWS; r++) begin : g_region
    localparam logic B = 1'(r / ROWS);
    localparam int unsigned R = r % ROWS;

    a_write_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ram_en[r] && i_ram_we[r] && count_ok(
        B, R, i_ram_addr[r]
    ) |-> i_ram_wdata == count_word(
        B, R, i_ram_addr[r]
    ))
    else
      $error(
          "clm_chist: bank %0d row %0d word %0d written with a wrong count", B, R, i_ram_addr[r]
      );

    a_write_place :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_ram_en[r] && i_ram_we[r]) == (write_expect_r[TAP_LATENCY-1]
        && (write_bank_r[TAP_LATENCY-1] == B) && (int'(write_row_r[TAP_LATENCY-1]) == R))
        && (!(i_ram_en[r] && i_ram_we[r]) || (i_ram_addr[r] == write_word_r[TAP_LATENCY-1])))
    else
      $error(
          "clm_chist: bank %0d row %0d write not once in its region three cycles after its word",
          B,
          R
      );
  end

  a_tap_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tap_valid == tap_expect_r[TAP_LATENCY-1]
      && (!i_tap_valid || ((i_tap_addr == tap_word_r[TAP_LATENCY-1])
          && (i_tap_row == tap_row_r[TAP_LATENCY-1]))))
  else $error("clm_chist: tap word not three cycles after its last beat");

  a_tap_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tap_valid && count_ok(
      tap_bank_r[TAP_LATENCY-1], int'(tap_row_r[TAP_LATENCY-1]), i_tap_addr
  ) |-> i_tap_data == count_word(
      tap_bank_r[TAP_LATENCY-1], int'(tap_row_r[TAP_LATENCY-1]), i_tap_addr
  ))
  else $error("clm_chist: tap word %0d with a wrong count", i_tap_addr);

  a_read_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dma_valid == read_r[1])
  else $error("clm_chist: readout data not two cycles after the grant");

  a_read_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_check_r[1] |-> i_dma_data == read_word_r[1])
  else $error("clm_chist: readout of a readable bank with a wrong count");

endmodule

bind clm_chist clm_chist_sva u_chist_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_event    (i_event),
    .i_tap_valid(o_tap_valid),
    .i_tap_addr (o_tap_addr),
    .i_tap_row  (o_tap_row),
    .i_tap_data (o_tap_data),
    .i_dma_bank (i_dma_bank),
    .i_dma_addr (i_dma_addr),
    .i_dma_gnt  (o_dma_gnt),
    .i_dma_valid(o_dma_valid),
    .i_dma_data (o_dma_data),
    .i_readable (o_bank_readable),
    .i_ram_en   (ram_en),
    .i_ram_we   (ram_we),
    .i_ram_addr (ram_addr),
    .i_ram_wdata(wr_data_r)
);
