// Coarse histogram of one channel in two banks, one per line parity
//
// Each coarse shot streams through its row's region of the bank of its parity
// as a read-modify-write of one 64-bit word per eight gate cycles: the word is
// read in the fourth cycle of its bins, the eight increments are gathered while
// its bins pass, and the sum is written two cycles after the last bin. The
// first coarse shot of each row skips the read, which clears that region
// lazily. Every row region of a bank is a RAM of its own with its own port,
// and outside the two accumulator slots of a bank the port of the addressed
// region serves the histogram readout, which addresses a bank by {row, word}.
module clm_chist
  import clm_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  event_t                   i_event,
    // final-shot word tap
    output logic                     o_tap_valid,
    output logic   [  CH_ADDR_W-1:0] o_tap_addr,
    output logic   [      ROW_W-1:0] o_tap_row,
    output logic   [     WORD_W-1:0] o_tap_data,
    // histogram readout port
    input  logic                     i_dma_req,
    input  logic                     i_dma_bank,
    input  logic   [BANK_ADDR_W-1:0] i_dma_addr,
    output logic                     o_dma_gnt,
    output logic                     o_dma_valid,
    output logic   [     WORD_W-1:0] o_dma_data,
    output logic   [            1:0] o_bank_readable,
    output logic   [            1:0] o_bank_lost
);

  localparam int unsigned BANKS = 2;
  localparam logic [SUB_W-1:0] READ_SLOT = SUB_W'(3);
  localparam logic [SUB_W-1:0] LAST_SLOT = SUB_W'(WORD_BINS - 1);
  localparam logic [CH_ADDR_W-1:0] LAST_WORD = CH_ADDR_W'(CH_WORDS - 1);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ROWS - 1);

  // Row regions, ROWS a bank
  // Each region is a RAM of 128 words on one macro. A bank of one row is a
  // single region of CH_WORDS words, which also maps onto one macro.
  localparam int unsigned REGIONS = BANKS * ROWS;
  localparam int unsigned REGION_W = $clog2(REGIONS);
  localparam int unsigned REGION_DEPTH = (ROWS > 1) ? 128 : CH_WORDS;

  function automatic logic [REGION_W-1:0] region(logic bank, logic [ROW_W-1:0] row);
    return REGION_W'(32'(bank) * ROWS + ((ROWS > 1) ? 32'(row) : 0));
  endfunction

  // Input stage
  event_t event_r;
  logic acc_beat;
  logic [SUB_W-1:0] slot;
  logic [CH_ADDR_W-1:0] word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= '0;
    end else begin
      event_r <= i_event;
    end
  end

  assign acc_beat = event_r.valid && event_r.phase.coarse;
  assign slot     = event_r.coarse[SUB_W-1:0];
  assign word     = event_r.coarse[COARSE_W-1:SUB_W];

  // Increment gathering
  logic [WORD_BINS-1:0] mask_r;
  logic [WORD_BINS-1:0] mask_nxt;

  always_comb begin
    mask_nxt = (slot == '0) ? '0 : mask_r;
    mask_nxt[slot] = event_r.hit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else if (acc_beat) begin
      mask_r <= mask_nxt;
    end
  end

  // Old word read
  logic                            acc_rd;
  logic [REGION_W-1:0]             rd_region;
  logic                            rd_pend_r;
  logic                            rd_zero_r;
  logic [REGION_W-1:0]             rd_region_r;
  logic [  WORD_W-1:0]             old_r;
  logic [ REGIONS-1:0][WORD_W-1:0] rdata;

  assign acc_rd    = acc_beat && (slot == READ_SLOT) && !event_r.phase.first;
  assign rd_region = region(event_r.phase.parity, event_r.phase.row);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pend_r   <= 1'b0;
      rd_zero_r   <= 1'b0;
      rd_region_r <= '0;
    end else begin
      rd_pend_r   <= acc_beat && (slot == READ_SLOT);
      rd_zero_r   <= event_r.phase.first;
      rd_region_r <= rd_region;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_pend_r) begin
      old_r <= rd_zero_r ? '0 : rdata[rd_region_r];
    end
  end

  // Word sum
  logic                 sum_valid_r;
  logic [CH_ADDR_W-1:0] sum_addr_r;
  logic [WORD_BINS-1:0] sum_mask_r;
  logic                 sum_bank_r;
  logic                 sum_last_r;
  logic [    ROW_W-1:0] sum_row_r;
  logic                 sum_final_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= acc_beat && (slot == LAST_SLOT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_beat && (slot == LAST_SLOT)) begin
      sum_addr_r  <= word;
      sum_mask_r  <= mask_nxt;
      sum_bank_r  <= event_r.phase.parity;
      sum_last_r  <= event_r.phase.last;
      sum_row_r   <= event_r.phase.row;
      sum_final_r <= !event_r.phase.flash || (event_r.phase.row == LAST_ROW);
    end
  end

  // Word write
  logic                 wr_valid_r;
  logic [CH_ADDR_W-1:0] wr_addr_r;
  logic [   WORD_W-1:0] wr_data_r;
  logic                 wr_bank_r;
  logic                 wr_last_r;
  logic [    ROW_W-1:0] wr_row_r;
  logic                 wr_final_r;
  logic [ REGION_W-1:0] wr_region;
  logic [   WORD_W-1:0] sum_data;

  always_comb begin
    for (int b = 0; b < WORD_BINS; b++) begin
      sum_data[b*BIN_W+:BIN_W] = old_r[b*BIN_W+:BIN_W] + BIN_W'(sum_mask_r[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      wr_addr_r  <= sum_addr_r;
      wr_data_r  <= sum_data;
      wr_bank_r  <= sum_bank_r;
      wr_last_r  <= sum_last_r;
      wr_row_r   <= sum_row_r;
      wr_final_r <= sum_final_r;
    end
  end

  assign wr_region = region(wr_bank_r, wr_row_r);

  // Final-shot tap
  logic tap_last;

  assign o_tap_valid = wr_valid_r && wr_last_r;
  assign o_tap_addr  = wr_addr_r;
  assign o_tap_row   = wr_row_r;
  assign o_tap_data  = wr_data_r;
  assign tap_last    = o_tap_valid && (wr_addr_r == LAST_WORD);

  // Bank use by the accumulator
  logic [BANKS-1:0] acc_use;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      acc_use[b] = (wr_valid_r && (wr_bank_r == 1'(b))) || (acc_rd && (event_r.phase.parity == 1'(b)));
    end
  end

  // Region requests
  // The readout is refused while the accumulator uses any region of its
  // bank, not only the addressed one, just as with one port per bank. A
  // readout that runs on into the next line of its bank (an overrun) can
  // address another row than the accumulator, and must not gain grants there.
  localparam int unsigned PORT_ACC = 0;
  localparam int unsigned PORT_DMA = 1;
  localparam int unsigned PORTS = 2;

  logic [   ROW_W-1:0]                           dma_row;
  logic [REGION_W-1:0]                           dma_region;
  logic [ REGIONS-1:0][PORTS-1:0]                port_req;
  logic [ REGIONS-1:0][PORTS-1:0]                port_gnt;
  logic [ REGIONS-1:0][PORTS-1:0]                port_we;
  logic [ REGIONS-1:0][PORTS-1:0][CH_ADDR_W-1:0] port_addr;

  assign dma_row    = ROW_W'(32'(i_dma_addr) >> CH_ADDR_W);
  assign dma_region = region(i_dma_bank, dma_row);

  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      port_we[r][PORT_ACC]   = wr_valid_r && (wr_region == REGION_W'(r));
      port_req[r][PORT_ACC]  = port_we[r][PORT_ACC] || (acc_rd && (rd_region == REGION_W'(r)));
      port_addr[r][PORT_ACC] = port_we[r][PORT_ACC] ? wr_addr_r : word;

      port_req[r][PORT_DMA]  = i_dma_req && !acc_use[i_dma_bank] && (dma_region == REGION_W'(r));
      port_we[r][PORT_DMA]   = 1'b0;
      port_addr[r][PORT_DMA] = CH_ADDR_W'(i_dma_addr);
    end
  end

  assign o_dma_gnt = port_gnt[dma_region][PORT_DMA];

  // Region ports, lowest port first
  logic [REGIONS-1:0]                ram_en;
  logic [REGIONS-1:0]                ram_we;
  logic [REGIONS-1:0][CH_ADDR_W-1:0] ram_addr;

  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      port_gnt[r] = port_req[r] & ~(port_req[r] - PORTS'(1));
      ram_en[r]   = i_rst_n && (port_req[r] != '0);
      ram_we[r]   = 1'b0;
      ram_addr[r] = '0;
      for (int p = 0; p < PORTS; p++) begin
        if (port_gnt[r][p]) begin
          ram_we[r]   = port_we[r][p];
          ram_addr[r] = port_addr[r][p];
        end
      end
    end
  end

  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    clm_ram_1rw #(
        .DEPTH (REGION_DEPTH),
        .WIDTH (WORD_W),
        .ADDR_W(CH_ADDR_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[r]),
        .i_we   (ram_we[r]),
        .i_addr (ram_addr[r]),
        .i_wdata(wr_data_r),
        .o_rdata(rdata[r])
    );
  end

  // Read data return, two cycles after the grant
  logic                dma_rd_r;
  logic [REGION_W-1:0] dma_rd_region_r;
  logic                dma_valid_r;
  logic [  WORD_W-1:0] dma_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dma_rd_r    <= 1'b0;
      dma_valid_r <= 1'b0;
    end else begin
      dma_rd_r    <= o_dma_gnt;
      dma_valid_r <= dma_rd_r;
    end
  end

  always_ff @(posedge i_clk) begin
    dma_rd_region_r <= dma_region;
    if (dma_rd_r) begin
      dma_data_r <= rdata[dma_rd_region_r];
    end
  end

  assign o_dma_valid = dma_valid_r;
  assign o_dma_data  = dma_data_r;

  // Readable banks
  // A bank opens for the readout once the zone decision has taken the last
  // tap word of its last row, and closes at the first coarse gate of the
  // next line of its parity, which is always a row 0 gate.
  logic [BANKS-1:0] readable_r;
  logic [BANKS-1:0] lost_r;
  logic [BANKS-1:0] reclaim;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      reclaim[b] = acc_beat && event_r.first && event_r.phase.first && (event_r.phase.row == '0)
          && (event_r.phase.parity == 1'(b));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readable_r <= '0;
      lost_r     <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        lost_r[b] <= reclaim[b] && readable_r[b];
        if (reclaim[b]) begin
          readable_r[b] <= 1'b0;
        end else if (tap_last && wr_final_r && (wr_bank_r == 1'(b))) begin
          readable_r[b] <= 1'b1;
        end
      end
    end
  end

  assign o_bank_readable = readable_r;
  assign o_bank_lost     = lost_r;

  // Checks
  logic [CH_ADDR_W-1:0] next_word_r;
  logic                 shot_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_word_r <= '0;
      shot_open_r <= 1'b0;
    end else if (wr_valid_r) begin
      next_word_r <= (wr_addr_r == LAST_WORD) ? '0 : wr_addr_r + 1'b1;
      shot_open_r <= (wr_addr_r != LAST_WORD);
    end
  end

  a_dma_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dma_gnt |-> !acc_use[i_dma_bank])
  else $error("clm_chist: readout granted on a busy bank");

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_valid_r && acc_rd))
  else $error("clm_chist: accumulator read and write in one cycle");

  a_word_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_r |-> (wr_addr_r == next_word_r))
  else $error("clm_chist: word %0d written out of order", wr_addr_r);

  a_tap_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap_valid && (o_tap_addr != LAST_WORD) |=> !o_tap_valid [* 7] ##1 o_tap_valid && (o_tap_addr == $past(
      o_tap_addr, 8
  ) + 1'b1))
  else $error("clm_chist: tap out of order");

  a_tap_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_valid && !shot_open_r |-> (o_tap_addr == '0))
  else $error("clm_chist: tap does not start at word 0");

  a_mask_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_beat && (slot != '0) |-> $past(
      acc_beat
  ) && ($past(
      slot
  ) == slot - 1'b1))
  else $error("clm_chist: coarse beats not consecutive");

endmodule
