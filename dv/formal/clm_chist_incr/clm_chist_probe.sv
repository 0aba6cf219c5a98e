// Coarse accumulator with its bank ports and tracked words brought out
module clm_chist_probe
  import clm_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  event_t                                        i_event,
    output logic                                          o_tap_valid,
    output logic   [      CH_ADDR_W-1:0]                  o_tap_addr,
    output logic   [          ROW_W-1:0]                  o_tap_row,
    output logic   [         WORD_W-1:0]                  o_tap_data,
    input  logic                                          i_dma_req,
    input  logic                                          i_dma_bank,
    input  logic   [    BANK_ADDR_W-1:0]                  i_dma_addr,
    output logic                                          o_dma_gnt,
    output logic                                          o_dma_valid,
    output logic   [         WORD_W-1:0]                  o_dma_data,
    output logic   [                1:0]                  o_bank_readable,
    output logic   [                1:0]                  o_bank_lost,
    output logic   [                1:0]                  o_ram_en,
    output logic   [                1:0]                  o_ram_we,
    output logic   [                1:0][BANK_ADDR_W-1:0] o_ram_addr,
    output logic   [                1:0][     WORD_W-1:0] o_ram_wdata,
    output logic   [                1:0][BANK_ADDR_W-1:0] o_track_addr,
    output logic   [                1:0][     WORD_W-1:0] o_track_data,
    output logic                                          o_row0_stages,
    output event_t                                        o_event,
    output logic   [CH_ADDR_W+ROW_W+3:0]                  o_sum_stage,
    output logic   [CH_ADDR_W+ROW_W+3:0]                  o_wr_stage
);

  clm_chist u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_event        (i_event),
      .o_tap_valid    (o_tap_valid),
      .o_tap_addr     (o_tap_addr),
      .o_tap_row      (o_tap_row),
      .o_tap_data     (o_tap_data),
      .i_dma_req      (i_dma_req),
      .i_dma_bank     (i_dma_bank),
      .i_dma_addr     (i_dma_addr),
      .o_dma_gnt      (o_dma_gnt),
      .o_dma_valid    (o_dma_valid),
      .o_dma_data     (o_dma_data),
      .o_bank_readable(o_bank_readable),
      .o_bank_lost    (o_bank_lost)
  );

  // Every valid stage of the pipeline holds a row 0 line-mode word
  assign o_row0_stages = (!u_dut.event_r.valid || (!u_dut.event_r.phase.flash
      && (u_dut.event_r.phase.row == '0))) && (!u_dut.sum_valid_r || ((u_dut.sum_row_r == '0)
      && u_dut.sum_final_r)) && (!u_dut.wr_valid_r || ((u_dut.wr_row_r == '0) && u_dut.wr_final_r));

  // Stage registers, each as {valid, word, bank, last, row, final}
  assign o_event = u_dut.event_r;
  assign o_sum_stage = {
    u_dut.sum_valid_r,
    u_dut.sum_addr_r,
    u_dut.sum_bank_r,
    u_dut.sum_last_r,
    u_dut.sum_row_r,
    u_dut.sum_final_r
  };
  assign o_wr_stage = {
    u_dut.wr_valid_r,
    u_dut.wr_addr_r,
    u_dut.wr_bank_r,
    u_dut.wr_last_r,
    u_dut.wr_row_r,
    u_dut.wr_final_r
  };

  // Tracked region of each bank, free but constant
  // Every row region has a RAM model of its own, each keeping one word. The
  // bank's tracked word is the one of the region picked here, and the bank
  // port seen by the proofs is that region's port, with its row put back
  // above the word address.
  localparam int unsigned REGIONS = 2 * ROWS;

  logic [REGIONS-1:0]                region_en;
  logic [REGIONS-1:0]                region_we;
  logic [REGIONS-1:0][CH_ADDR_W-1:0] region_addr;
  logic [REGIONS-1:0][   WORD_W-1:0] region_wdata;
  logic [REGIONS-1:0][CH_ADDR_W-1:0] region_track_addr;
  logic [REGIONS-1:0][   WORD_W-1:0] region_track_data;
  logic [        1:0][    ROW_W-1:0] track_row_r;
  logic [        1:0][    ROW_W-1:0] track_row;

  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    assign region_en[r] = u_dut.g_region[r].u_ram.i_en;
    assign region_we[r] = u_dut.g_region[r].u_ram.i_we;
    assign region_addr[r] = u_dut.g_region[r].u_ram.i_addr;
    assign region_wdata[r] = u_dut.g_region[r].u_ram.i_wdata;
    assign region_track_addr[r] = u_dut.g_region[r].u_ram.track_addr_r;
    assign region_track_data[r] = u_dut.g_region[r].u_ram.track_data_r;
  end

  always_ff @(posedge i_clk) begin
    track_row_r <= track_row_r;
  end

  int unsigned tracked[2];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign track_row[b] = ROW_W'(32'(track_row_r[b]) % ROWS);
    assign tracked[b] = b * ROWS + 32'(track_row[b]);
    assign o_ram_en[b] = region_en[tracked[b]];
    assign o_ram_we[b] = region_we[tracked[b]];
    assign o_ram_addr[b] = BANK_ADDR_W'((32'(track_row[b]) << CH_ADDR_W)
        + 32'(region_addr[tracked[b]]));
    assign o_ram_wdata[b] = region_wdata[tracked[b]];
    assign o_track_addr[b] = BANK_ADDR_W'((32'(track_row[b]) << CH_ADDR_W)
        + 32'(region_track_addr[tracked[b]]));
    assign o_track_data[b] = region_track_data[tracked[b]];
  end

endmodule
