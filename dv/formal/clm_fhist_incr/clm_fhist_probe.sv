// Fine histogram with its zone set and one chosen bin brought out
module clm_fhist_probe
  import clm_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  cfg_t                                   i_cfg,
    input  event_t                                 i_event,
    input  logic                                   i_zone_load,
    input  logic       [     ROW_W-1:0]            i_zone_row,
    input  zone_set_t                              i_zones,
    output logic                                   o_ready,
    output fine_info_t                             o_info,
    input  logic                                   i_done,
    input  logic       [    ZONE_W-1:0]            i_rd_zone,
    input  logic       [ZONE_IDX_W-1:0]            i_rd_idx_a,
    input  logic       [ZONE_IDX_W-1:0]            i_rd_idx_b,
    output logic       [ LANE_BINS-1:0][BIN_W-1:0] o_rd_bins_a,
    output logic       [ LANE_BINS-1:0][BIN_W-1:0] o_rd_bins_b,
    input  logic       [     ROW_W-1:0]            i_probe_buf,
    input  logic       [    ZONE_W-1:0]            i_probe_zone,
    input  logic       [ZONE_IDX_W-1:0]            i_probe_bin,
    output logic       [     BIN_W-1:0]            o_probe_count,
    output zone_set_t                              o_probe_zones,
    output logic                                   o_probe_bufs,
    output zone_set_t                              o_probe_buf_zones,
    output logic                                   o_probe_flash_bufs,
    output logic                                   o_probe_once,
    output logic       [      ROWS-1:0]            o_probe_waiting
);

  clm_fhist u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_event    (i_event),
      .i_zone_load(i_zone_load),
      .i_zone_row (i_zone_row),
      .i_zones    (i_zones),
      .o_ready    (o_ready),
      .o_info     (o_info),
      .i_done     (i_done),
      .i_rd_zone  (i_rd_zone),
      .i_rd_idx_a (i_rd_idx_a),
      .i_rd_idx_b (i_rd_idx_b),
      .o_rd_bins_a(o_rd_bins_a),
      .o_rd_bins_b(o_rd_bins_b)
  );

  // In line mode the presented and the queued buffers are those of their
  // parities. A queue longer than its entries holds only written ones.
  localparam int unsigned BUFS = (ROWS > 2) ? ROWS : 2;

  always_comb begin
    o_probe_bufs = !u_dut.info_r.flash && (32'(u_dut.ready_buf_r) == 32'(u_dut.info_r.parity));
    for (int q = 0; q < BUFS; q++) begin
      if (q < 32'(u_dut.queue_count_r)) begin
        o_probe_bufs &= !u_dut.queue_info_r[q].flash
            && (32'(u_dut.queue_buf_r[q]) == 32'(u_dut.queue_info_r[q].parity));
      end
    end
  end

  // In flash mode the presented and the queued buffers are those of their
  // rows, and each buffer waits at most once. The presented info is cleared
  // by reset and names no flash buffer then.
  always_comb begin
    o_probe_flash_bufs = !u_dut.info_r.flash || (32'(u_dut.ready_buf_r) == 32'(u_dut.info_r.row));
    o_probe_once = 1'b1;
    o_probe_waiting = '0;
    for (int q = 0; q < BUFS; q++) begin
      if (q < 32'(u_dut.queue_count_r)) begin
        o_probe_flash_bufs &= u_dut.queue_info_r[q].flash
            && (32'(u_dut.queue_buf_r[q]) == 32'(u_dut.queue_info_r[q].row));
        o_probe_once &= !o_probe_waiting[u_dut.queue_buf_r[q]];
        o_probe_waiting[u_dut.queue_buf_r[q]] = 1'b1;
      end
    end
  end

  // The buffer is the parity in line mode and the row in flash mode
  assign o_probe_count = u_dut.bins_r[i_probe_buf][i_probe_zone][i_probe_bin];
  assign o_probe_zones = u_dut.zones_r[0];
  assign o_probe_buf_zones = u_dut.zones_r[i_probe_buf];

endmodule
