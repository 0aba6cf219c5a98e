// One increment per accept in the fine histogram, across buffer swaps
module clm_fhist_incr_proof
  import clm_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input cfg_t                       i_cfg,
    input event_t                     i_event,
    input logic                       i_zone_load,
    input logic      [     ROW_W-1:0] i_zone_row,
    input zone_set_t                  i_zones,
    input logic                       i_done,
    input logic      [    ZONE_W-1:0] i_rd_zone,
    input logic      [ZONE_IDX_W-1:0] i_rd_idx_a,
    input logic      [ZONE_IDX_W-1:0] i_rd_idx_b
);

  localparam int unsigned READ_W = ZONE_IDX_W + 1;

  // Reset in the first step
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Line mode only. The row of an event and of a zone load stay free.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (!i_event.phase.flash);
  end

  // Tracked parity, zone and bin, free but constant
  logic                  track_parity_r;
  logic [    ZONE_W-1:0] track_zone_r;
  logic [ZONE_IDX_W-1:0] track_bin_r;

  always_ff @(posedge i_clk) begin
    track_parity_r <= track_parity_r;
    track_zone_r   <= track_zone_r;
    track_bin_r    <= track_bin_r;
  end

  // Unit
  logic                                  ready;
  fine_info_t                            info;
  logic       [LANE_BINS-1:0][BIN_W-1:0] bins_a;
  logic       [LANE_BINS-1:0][BIN_W-1:0] bins_b;

  logic       [    BIN_W-1:0]            bin_count;
  zone_set_t                             unit_zones;
  logic                                  bufs_ok;

  clm_fhist_probe u_probe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_event           (i_event),
      .i_zone_load       (i_zone_load),
      .i_zone_row        (i_zone_row),
      .i_zones           (i_zones),
      .o_ready           (ready),
      .o_info            (info),
      .i_done            (i_done),
      .i_rd_zone         (i_rd_zone),
      .i_rd_idx_a        (i_rd_idx_a),
      .i_rd_idx_b        (i_rd_idx_b),
      .o_rd_bins_a       (bins_a),
      .o_rd_bins_b       (bins_b),
      .i_probe_buf       (ROW_W'(track_parity_r)),
      .i_probe_zone      (track_zone_r),
      .i_probe_bin       (track_bin_r),
      .o_probe_count     (bin_count),
      .o_probe_zones     (unit_zones),
      .o_probe_bufs      (bufs_ok),
      .o_probe_buf_zones (),
      .o_probe_flash_bufs(),
      .o_probe_once      (),
      .o_probe_waiting   ()
  );

  // Zone set of the line being counted, row 0's
  zone_set_t zones_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zones_r <= '0;
    end else if (i_zone_load && (i_zone_row == '0)) begin
      zones_r <= i_zones;
    end
  end

  // Does this accept fall into the tracked bin
  logic fine_beat;
  logic track_inc;
  logic track_clear;
  int   offset;

  assign fine_beat = i_event.valid && !i_event.phase.coarse
      && (i_event.phase.parity == track_parity_r);
  assign offset = int'({i_event.coarse, i_event.sub}) - int'($signed(zones_r.base[track_zone_r]));
  assign track_inc = fine_beat && i_event.hit && (32'(track_zone_r) < ZONES)
      && zones_r.valid[track_zone_r] && (offset == int'(track_bin_r));
  assign track_clear = fine_beat && i_event.first && i_event.phase.first;

  // Shadow count, two cycles behind the events as the unit is
  logic             inc_r;
  logic             clear_r;
  logic [BIN_W-1:0] count_r;
  logic             count_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r   <= 1'b0;
      clear_r <= 1'b0;
    end else begin
      inc_r   <= track_inc;
      clear_r <= track_clear;
    end
    if (init_r) begin
      count_ok_r <= 1'b0;
    end else if (clear_r) begin
      count_ok_r <= 1'b1;
    end
    if (clear_r) begin
      count_r <= BIN_W'(inc_r);
    end else if (inc_r) begin
      count_r <= count_r + 1'b1;
    end
  end

  // Reads of the tracked bin, checked a cycle later
  logic [LANE_BINS-1:0] hit_a;
  logic [LANE_BINS-1:0] hit_b;
  logic [LANE_BINS-1:0] hit_a_r;
  logic [LANE_BINS-1:0] hit_b_r;
  logic [    BIN_W-1:0] count_q;

  always_comb begin
    for (int j = 0; j < LANE_BINS; j++) begin
      hit_a[j] = count_ok_r && (info.parity == track_parity_r) && (i_rd_zone == track_zone_r)
          && ({1'b0, i_rd_idx_a} + READ_W'(j) == {1'b0, track_bin_r})
          && (32'(track_bin_r) < ZONE_BINS);
      hit_b[j] = count_ok_r && (info.parity == track_parity_r) && (i_rd_zone == track_zone_r)
          && ({1'b0, i_rd_idx_b} + READ_W'(j) == {1'b0, track_bin_r})
          && (32'(track_bin_r) < ZONE_BINS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (init_r) begin
      hit_a_r <= '0;
      hit_b_r <= '0;
    end else begin
      hit_a_r <= hit_a;
      hit_b_r <= hit_b;
    end
    count_q <= count_r;
  end

  // Checks
  // The bin and zone set of the unit are checked as well, because the
  // induction needs them.
  always_comb begin
    if (!init_r) begin
      assert (unit_zones == zones_r);
      assert (bufs_ok);
      if (count_ok_r && (32'(track_zone_r) < ZONES) && (32'(track_bin_r) < ZONE_BINS)) begin
        assert (bin_count == count_r);
      end
      for (int j = 0; j < LANE_BINS; j++) begin
        if (hit_a_r[j]) begin
          assert (bins_a[j] == count_q);
        end
        if (hit_b_r[j]) begin
          assert (bins_b[j] == count_q);
        end
      end
    end
  end

endmodule
