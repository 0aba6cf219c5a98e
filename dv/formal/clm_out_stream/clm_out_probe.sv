// Record packer with its write, slot, read, queue and credit state brought
// out, and the buffer words of every line-mode slot
module clm_out_probe
  import clm_pkg::*;
#(
    localparam int unsigned SLOT_W = (FIFO_BEATS > 1) ? $clog2(FIFO_BEATS) : 1,
    localparam int unsigned BANKS = (NUM_CH > 1) ? LANES : 1,
    localparam int unsigned RAM_ADDR_W = $clog2(2 * ROWS * ((NUM_CH + 1) / 2) * ZONES),
    localparam int unsigned QUEUE_DEPTH = 3,
    localparam int unsigned QUEUE_PTR_W = 2
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic                                                   i_port_rst_n,
    input  cfg_t                                                   i_cfg,
    input  logic      [      LANES-1:0]                            i_res_valid,
    input  lane_res_t [      LANES-1:0]                            i_res,
    input  logic                                                   i_final_valid,
    input  bl_final_t                                              i_final,
    output logic                                                   o_credit,
    output logic                                                   o_line_written,
    output logic                                                   o_line_sent,
    output logic                                                   o_tvalid,
    input  logic                                                   i_tready,
    output logic      [     BEAT_W-1:0]                            o_tdata,
    output logic                                                   o_tlast,
    output logic                                                   o_tuser,
    output logic      [      LANES-1:0]                            o_wr_en,
    output logic      [      LANES-1:0]                            o_wr_parity,
    output logic      [      LANES-1:0][    SLOT_W-1:0]            o_wr_slot,
    output logic      [      LANES-1:0][RAM_ADDR_W-1:0]            o_wr_addr,
    output beat_t     [      LANES-1:0]                            o_wr_beat,
    output logic                                                   o_final_valid,
    output logic      [     SLOT_W-1:0]                            o_final_slot,
    output logic      [      ZONES-1:0]                            o_final_mark,
    output logic                                                   o_final_clear,
    output logic      [ FIFO_BEATS-1:0]                            o_written,
    output logic      [ FIFO_BEATS-1:0]                            o_final,
    output logic      [ FIFO_BEATS-1:0]                            o_mark,
    output logic      [ FIFO_BEATS-1:0]                            o_clear,
    output logic      [     SLOT_W-1:0]                            o_rd_slot,
    output logic                                                   o_rd_parity,
    output logic      [      ROW_W-1:0]                            o_rd_row,
    output logic      [       CH_W-1:0]                            o_rd_chan,
    output logic      [            1:0]                            o_rd_echo,
    output logic                                                   o_inflight,
    output logic                                                   o_inflight_last,
    output logic                                                   o_inflight_bank,
    output logic                                                   o_inflight_mark,
    output logic                                                   o_inflight_clear,
    output beat_t     [      BANKS-1:0]                            o_bank_data,
    output beat_t     [QUEUE_DEPTH-1:0]                            o_queue_data,
    output logic      [QUEUE_DEPTH-1:0]                            o_queue_last,
    output logic      [QUEUE_DEPTH-1:0]                            o_queue_user,
    output logic      [QUEUE_PTR_W-1:0]                            o_queue_head,
    output logic      [QUEUE_PTR_W-1:0]                            o_queue_tail,
    output logic      [QUEUE_PTR_W-1:0]                            o_queue_cnt,
    output logic                                                   o_credit_pending,
    output beat_t     [            1:0][    NUM_CH-1:0][ZONES-1:0] o_line_word
);

  clm_out u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_rst_n  (i_port_rst_n),
      .i_cfg         (i_cfg),
      .i_res_valid   (i_res_valid),
      .i_res         (i_res),
      .i_final_valid (i_final_valid),
      .i_final       (i_final),
      .o_credit      (o_credit),
      .o_line_written(o_line_written),
      .o_line_sent   (o_line_sent),
      .o_tvalid      (o_tvalid),
      .i_tready      (i_tready),
      .o_tdata       (o_tdata),
      .o_tlast       (o_tlast),
      .o_tuser       (o_tuser)
  );

  // Lane writes and hand-overs
  assign o_wr_en          = u_dut.wr_en_r;
  assign o_wr_parity      = u_dut.wr_parity_r;
  assign o_wr_slot        = u_dut.wr_slot_r;
  assign o_wr_addr        = u_dut.wr_addr_r;
  assign o_wr_beat        = u_dut.wr_beat_r;
  assign o_final_valid    = u_dut.final_valid_r;
  assign o_final_slot     = u_dut.final_slot_r;
  assign o_final_mark     = u_dut.final_mark_r;
  assign o_final_clear    = u_dut.final_clear_r;

  // Slot flags
  assign o_written        = u_dut.written_r;
  assign o_final          = u_dut.final_r;
  assign o_mark           = u_dut.mark_r;
  assign o_clear          = u_dut.clear_r;

  // Read side and output queue
  assign o_rd_slot        = u_dut.rd_slot_r;
  assign o_rd_parity      = u_dut.rd_parity_r;
  assign o_rd_row         = u_dut.rd_row_r;
  assign o_rd_chan        = u_dut.rd_chan_r;
  assign o_rd_echo        = u_dut.rd_echo_r;
  assign o_inflight       = u_dut.inflight_r;
  assign o_inflight_last  = u_dut.inflight_last_r;
  assign o_inflight_bank  = u_dut.inflight_bank_r;
  assign o_inflight_mark  = u_dut.inflight_mark_r;
  assign o_inflight_clear = u_dut.inflight_clear_r;
  assign o_bank_data      = u_dut.bank_data;
  assign o_queue_data     = u_dut.queue_data_r;
  assign o_queue_last     = u_dut.queue_last_r;
  assign o_queue_user     = u_dut.queue_user_r;
  assign o_queue_head     = u_dut.queue_head_r;
  assign o_queue_tail     = u_dut.queue_tail_r;
  assign o_queue_cnt      = u_dut.queue_cnt_r;
  assign o_credit_pending = u_dut.credit_r;

  // Buffer word of each row 0 slot, at its bank address
  for (genvar parity = 0; parity < 2; parity++) begin : g_parity
    for (genvar chan = 0; chan < NUM_CH; chan++) begin : g_chan
      for (genvar echo = 0; echo < ZONES; echo++) begin : g_echo
        localparam int unsigned BANK = (BANKS > 1) ? chan % 2 : 0;
        localparam int unsigned PER_ROW = ((NUM_CH + 1 - BANK) / 2) * ZONES;
        localparam int unsigned ADDR = parity * ROWS * PER_ROW + (chan / 2) * ZONES + echo;

        assign o_line_word[parity][chan][echo] = u_dut.g_bank[BANK].u_ram.g_flops.mem_r[ADDR];
      end
    end
  end

endmodule
