// Fine histogram increments, and in flash mode the hand-over of each row's buffer
//
// One harness serves the line-mode and flash-mode jobs. FLASH selects flash
// mode, with a tracked row instead of a tracked buffer parity, and
// CHECK_BINS and CHECK_HANDOVER select the checks of a flash-mode job.

// Line mode has no hand-over to check, so its job always checks the bins
`ifndef FLASH
`define CHECK_BINS
`endif

module clm_fhist_proof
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

  // One mode only, with the row of every event and zone load free
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
`ifdef FLASH
    assume (i_event.phase.flash);
`else
    assume (!i_event.phase.flash);
`endif
  end

  // Tracked buffer, zone and bin, free but constant
  // The buffer is a row's in flash mode and a parity's in line mode.
`ifdef FLASH
  logic [ROW_W-1:0] track_row_r;
`else
  logic track_parity_r;
`endif
  logic [    ZONE_W-1:0] track_zone_r;
  logic [ZONE_IDX_W-1:0] track_bin_r;
  logic [     ROW_W-1:0] track_buf;

  always_ff @(posedge i_clk) begin
`ifdef FLASH
    track_row_r <= track_row_r;
`else
    track_parity_r <= track_parity_r;
`endif
    track_zone_r <= track_zone_r;
    track_bin_r  <= track_bin_r;
  end

`ifdef FLASH
  assign track_buf = track_row_r;
`else
  assign track_buf = ROW_W'(track_parity_r);
`endif

  // Unit
  logic                                  ready;
  fine_info_t                            info;
  logic       [LANE_BINS-1:0][BIN_W-1:0] bins_a;
  logic       [LANE_BINS-1:0][BIN_W-1:0] bins_b;

  logic       [    BIN_W-1:0]            bin_count;
  zone_set_t                             line_zones;
  zone_set_t                             buf_zones;
  zone_set_t                             unit_zones;
  logic                                  line_bufs_ok;
  logic                                  flash_bufs_ok;
  logic                                  bufs_ok;
  logic                                  waits_once;
  logic       [     ROWS-1:0]            waiting;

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
      .i_probe_buf       (track_buf),
      .i_probe_zone      (track_zone_r),
      .i_probe_bin       (track_bin_r),
      .o_probe_count     (bin_count),
      .o_probe_zones     (line_zones),
      .o_probe_bufs      (line_bufs_ok),
      .o_probe_buf_zones (buf_zones),
      .o_probe_flash_bufs(flash_bufs_ok),
      .o_probe_once      (waits_once),
      .o_probe_waiting   (waiting)
  );

`ifdef FLASH
  assign unit_zones = buf_zones;
  assign bufs_ok    = flash_bufs_ok;
`else
  assign unit_zones = line_zones;
  assign bufs_ok    = line_bufs_ok;
`endif

  // Fine beats
  logic fine_beat;

  assign fine_beat = i_event.valid && !i_event.phase.coarse;

`ifdef FLASH
  // Buffers completed and not yet released, and those presented
  // A row's buffer is held from the last beat of the row's last fine gate to
  // its release. The sequencer fires no fine shot of a row whose buffer is
  // held, which the unit asserts in simulation, and a lane releases only a
  // presented buffer.
  logic            row_end;
  logic            handover;
  logic            ready_r;
  logic [ROWS-1:0] held_r;
  logic [ROWS-1:0] shown_r;
  logic [ROWS-1:0] ending_r;

  assign row_end  = fine_beat && i_event.last && i_event.phase.last;
  assign handover = ready && !ready_r;

  always_comb begin
    if (fine_beat) begin
      assume (!held_r[i_event.phase.row]);
    end
    if (i_done) begin
      assume (ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r  <= 1'b0;
      held_r   <= '0;
      shown_r  <= '0;
      ending_r <= '0;
    end else begin
      ready_r  <= ready;
      ending_r <= '0;
      if (row_end) begin
        held_r[i_event.phase.row]   <= 1'b1;
        ending_r[i_event.phase.row] <= 1'b1;
      end
      if (handover) begin
        shown_r[info.row] <= 1'b1;
      end
      if (i_done) begin
        held_r[info.row]  <= 1'b0;
        shown_r[info.row] <= 1'b0;
      end
    end
  end
`endif

  // Zone set of the tracked row, row 0's in line mode
  logic      [ROW_W-1:0] zone_row;
  zone_set_t             zones_r;

`ifdef FLASH
  assign zone_row = track_row_r;
`else
  assign zone_row = '0;
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zones_r <= '0;
    end else if (i_zone_load && (i_zone_row == zone_row)) begin
      zones_r <= i_zones;
    end
  end

  // Does this accept of the tracked buffer fall into the tracked bin
  logic buf_beat;
  logic track_inc;
  logic track_clear;
  int   offset;

`ifdef FLASH
  assign buf_beat = fine_beat && (i_event.phase.row == track_row_r);
`else
  assign buf_beat = fine_beat && (i_event.phase.parity == track_parity_r);
`endif
  assign offset = int'({i_event.coarse, i_event.sub}) - int'($signed(zones_r.base[track_zone_r]));
  assign track_inc = buf_beat && i_event.hit && (32'(track_zone_r) < ZONES)
      && zones_r.valid[track_zone_r] && (offset == int'(track_bin_r));
  assign track_clear = buf_beat && i_event.first && i_event.phase.first;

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

  // Reads of the tracked bin from the tracked buffer, checked a cycle later
  logic [LANE_BINS-1:0] hit_a;
  logic [LANE_BINS-1:0] hit_b;
  logic [LANE_BINS-1:0] hit_a_r;
  logic [LANE_BINS-1:0] hit_b_r;
  logic [    BIN_W-1:0] count_q;
  logic                 shown_buf;

`ifdef FLASH
  assign shown_buf = count_ok_r && info.flash && (info.row == track_row_r)
      && (i_rd_zone == track_zone_r) && (32'(track_bin_r) < ZONE_BINS);
`else
  assign shown_buf = count_ok_r && (info.parity == track_parity_r)
      && (i_rd_zone == track_zone_r) && (32'(track_bin_r) < ZONE_BINS);
`endif

  always_comb begin
    for (int j = 0; j < LANE_BINS; j++) begin
      hit_a[j] = shown_buf && ({1'b0, i_rd_idx_a} + READ_W'(j) == {1'b0, track_bin_r});
      hit_b[j] = shown_buf && ({1'b0, i_rd_idx_b} + READ_W'(j) == {1'b0, track_bin_r});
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
  // In flash mode the hand-over and the bins are proved in two jobs, because
  // each induction is far shorter alone. A buffer is handed over only after
  // its row's last fine gate and once for it. Every held buffer is
  // completing, waiting or presented, so none is lost. The bin and zone set
  // of the unit are checked as well, because the induction needs them.
  always_comb begin
    if (!init_r) begin
      assert (bufs_ok);
`ifdef CHECK_HANDOVER
      assert (waits_once);
      if (handover) begin
        assert (info.flash && held_r[info.row] && !shown_r[info.row]);
      end
      if (ready && ready_r) begin
        assert (held_r[info.row] && shown_r[info.row]);
      end
      for (int r = 0; r < ROWS; r++) begin
        assert (held_r[r] == (ending_r[r] || waiting[r] || (ready && (32'(info.row) == r))));
        if (ending_r[r] || waiting[r]) begin
          assert (!shown_r[r] && !(ready && (32'(info.row) == r)));
        end
        if (!(ready && ready_r && (32'(info.row) == r))) begin
          assert (!shown_r[r]);
        end
      end
`endif
`ifdef CHECK_BINS
      assert (unit_zones == zones_r);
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
`endif
    end
  end

endmodule
