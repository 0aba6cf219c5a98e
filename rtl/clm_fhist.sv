// Fine histogram of one channel, one buffer per row or line parity
//
// Accepts of the fine gates are counted into the 96 bins of every valid zone
// that contains them, over two stages: the zone offset, range check and
// one-hot bin decode, then the increment, with one adder per buffer and zone.
// In line mode buffers 0 and 1 take the lines by parity, and in flash mode
// buffer r takes row r with row r's zone set. A completed buffer is handed to
// a ranging lane with its zone set and guard sums and stays readable until
// the lane releases it. Completed buffers wait in order, so the oldest is
// always presented first.
module clm_fhist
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
    output logic       [ LANE_BINS-1:0][BIN_W-1:0] o_rd_bins_b
);

  localparam int unsigned OFF_W = BASE_W + 1;
  localparam int unsigned GBIN_W = COARSE_W + SUB_W;
  localparam int unsigned H_W = 6;
  localparam int unsigned VIEW_BINS = 2 ** ZONE_IDX_W;
  localparam int unsigned BUFS = (ROWS > 2) ? ROWS : 2;
  localparam int unsigned BUF_W = $clog2(BUFS);
  localparam int unsigned COUNT_W = $clog2(BUFS + 1);

  typedef logic [ZONE_BINS-1:0][BIN_W-1:0] zone_bins_t;

  // Histogram buffers, indexed by buffer and zone
  zone_bins_t [BUFS-1:0][ZONES-1:0] bins_r;

  // Zone sets, one per row
  zone_set_t [ROWS-1:0] zones_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zones_r <= '0;
    end else if (i_zone_load) begin
      for (int r = 0; r < ROWS; r++) begin
        if (i_zone_row == ROW_W'(r)) begin
          zones_r[r] <= i_zones;
        end
      end
    end
  end

  // Buffer and zone set of the beat
  logic                  fine_beat;
  logic                  flash;
  logic      [BUF_W-1:0] buf_sel;
  zone_set_t             zones;

  assign fine_beat = i_event.valid && !i_event.phase.coarse;
  assign flash = (ROWS > 1) && i_event.phase.flash;

  always_comb begin
    buf_sel = BUF_W'(i_event.phase.parity);
    zones   = zones_r[0];
    if (flash) begin
      buf_sel = '0;
      for (int r = 1; r < ROWS; r++) begin
        if (i_event.phase.row == ROW_W'(r)) begin
          buf_sel = BUF_W'(r);
          zones   = zones_r[r];
        end
      end
    end
  end

  // Stage 1: zone offsets and range checks
  logic                                  unused_ok;
  logic                                  accept;
  logic      [GBIN_W-1:0]                gate_bin;
  logic      [   H_W-1:0]                dead;
  logic      [ ZONES-1:0]                in_zone;
  logic      [ ZONES-1:0]                in_guard;
  logic      [ ZONES-1:0][    OFF_W-1:0] offset;

  logic                                  s1_valid_r;
  logic                                  s1_clear_r;
  logic                                  s1_last_r;
  logic                                  s1_parity_r;
  logic                                  s1_flash_r;
  logic      [ ROW_W-1:0]                s1_row_r;
  logic      [ BUF_W-1:0]                s1_buf_r;
  zone_set_t                             s1_zones_r;
  logic      [ ZONES-1:0]                s1_in_r;
  logic      [ ZONES-1:0]                s1_guard_r;
  logic      [  BUFS-1:0]                s1_buf_hit_r;
  logic      [ ZONES-1:0][ZONE_BINS-1:0] s1_bin_r;
  logic      [  BUFS-1:0]                buf_hit;
  logic      [ ZONES-1:0][ZONE_BINS-1:0] bin_hit;

  assign accept = fine_beat && i_event.hit;
  assign gate_bin = {i_event.coarse, i_event.sub};
  assign dead = i_cfg.holdoff - 6'd1;
  assign unused_ok = ^{i_cfg.kc, i_cfg.kf, i_cfg.period, i_cfg.line_count, i_cfg.seed,
                       i_cfg.dither_en, i_cfg.coinc_n, i_cfg.window, i_cfg.blank, i_cfg.boxcar,
                       i_cfg.cfar_k, i_cfg.min_sep, i_cfg.flash, i_cfg.row_settle};

  always_comb begin
    for (int z = 0; z < ZONES; z++) begin
      offset[z] = OFF_W'(gate_bin) - OFF_W'($signed(zones.base[z]));
      in_zone[z]  = accept && zones.valid[z] && !offset[z][OFF_W-1] &&
          (offset[z] < OFF_W'(ZONE_BINS));
      in_guard[z] = in_zone[z] && (offset[z] < OFF_W'(GUARD_BINS)) &&
          (offset[z] >= OFF_W'(GUARD_BINS) - OFF_W'(dead));
    end
  end

  // One-hot buffer and bin selects
  always_comb begin
    for (int p = 0; p < BUFS; p++) begin
      buf_hit[p] = (buf_sel == BUF_W'(p));
    end
    for (int z = 0; z < ZONES; z++) begin
      for (int b = 0; b < ZONE_BINS; b++) begin
        bin_hit[z][b] = (offset[z][ZONE_IDX_W-1:0] == ZONE_IDX_W'(b));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_clear_r <= 1'b0;
      s1_last_r  <= 1'b0;
      s1_in_r    <= '0;
      s1_guard_r <= '0;
    end else begin
      s1_valid_r <= fine_beat;
      s1_clear_r <= fine_beat && i_event.first && i_event.phase.first;
      s1_last_r  <= fine_beat && i_event.last && i_event.phase.last;
      s1_in_r    <= in_zone;
      s1_guard_r <= in_guard;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_parity_r <= i_event.phase.parity;
    s1_flash_r  <= flash;
    s1_row_r    <= flash ? i_event.phase.row : '0;
    s1_buf_r    <= buf_sel;
    s1_zones_r  <= zones;
    s1_buf_hit_r <= buf_hit;
    s1_bin_r <= bin_hit;
  end

  // Stage 2: increment
  // Each buffer reads its bin and adds on its own, and only the write picks
  // the buffer. One adder per zone behind a select over all buffers missed
  // the clock in the default build.
  logic [BUFS-1:0][ZONES-1:0][BIN_W-1:0] bin_old;
  logic [BUFS-1:0][ZONES-1:0][BIN_W-1:0] bin_new;
  logic [BUFS-1:0][ZONES-1:0]            bin_write;

  always_comb begin
    for (int p = 0; p < BUFS; p++) begin
      for (int z = 0; z < ZONES; z++) begin
        bin_old[p][z] = '0;
        for (int b = 0; b < ZONE_BINS; b++) begin
          bin_old[p][z] |= bins_r[p][z][b] & {BIN_W{s1_bin_r[z][b]}};
        end
        bin_new[p][z]   = (s1_clear_r ? '0 : bin_old[p][z]) + BIN_W'(1);
        bin_write[p][z] = s1_buf_hit_r[p] && s1_in_r[z];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < BUFS; p++) begin
      for (int z = 0; z < ZONES; z++) begin
        for (int b = 0; b < ZONE_BINS; b++) begin
          if (bin_write[p][z] && s1_bin_r[z][b]) begin
            bins_r[p][z][b] <= bin_new[p][z];
          end else if (s1_clear_r && s1_buf_hit_r[p]) begin
            bins_r[p][z][b] <= '0;
          end
        end
      end
    end
  end

  // Guard sums, one set per buffer
  logic [ BUFS-1:0][ZONES-1:0][BIN_W-1:0] guard_r;
  logic [ZONES-1:0][BIN_W-1:0]            guard_nxt;

  logic [ZONES-1:0][BIN_W-1:0]            guard_old;

  always_comb begin
    guard_old = '0;
    for (int p = 0; p < BUFS; p++) begin
      if (s1_buf_r == BUF_W'(p)) begin
        guard_old = guard_r[p];
      end
    end
    for (int z = 0; z < ZONES; z++) begin
      guard_nxt[z] = (s1_clear_r ? '0 : guard_old[z]) + BIN_W'(s1_guard_r[z]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guard_r <= '0;
    end else if (s1_valid_r) begin
      for (int p = 0; p < BUFS; p++) begin
        if (s1_buf_r == BUF_W'(p)) begin
          guard_r[p] <= guard_nxt;
        end
      end
    end
  end

  // Completed buffers wait here in order behind the presented one
  fine_info_t                          done_info;
  logic                                complete;
  logic       [   BUFS-1:0][BUF_W-1:0] queue_buf_r;
  fine_info_t [   BUFS-1:0]            queue_info_r;
  logic       [COUNT_W-1:0]            queue_count_r;
  logic                                ready_r;
  logic       [  BUF_W-1:0]            ready_buf_r;
  fine_info_t                          info_r;
  logic                                present_queued;
  logic                                present_new;
  logic       [   BUFS-1:0]            held;
  logic       [COUNT_W-1:0]            queue_tail;

  assign complete   = s1_valid_r && s1_last_r;
  assign queue_tail = queue_count_r - COUNT_W'(present_queued);

  always_comb begin
    done_info           = '0;
    done_info.flash     = s1_flash_r;
    done_info.row       = s1_row_r;
    done_info.parity    = s1_parity_r;
    done_info.zones     = s1_zones_r;
    done_info.guard_sum = guard_nxt;
  end

  // A release always leaves ready low for a cycle, so the next buffer is
  // presented as a new hand-over
  assign present_queued = !ready_r && (queue_count_r != '0);
  assign present_new    = !ready_r && (queue_count_r == '0) && complete;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r       <= 1'b0;
      ready_buf_r   <= '0;
      info_r        <= '0;
      queue_count_r <= '0;
    end else begin
      if (i_done) begin
        ready_r <= 1'b0;
      end else if (present_queued) begin
        ready_r     <= 1'b1;
        ready_buf_r <= queue_buf_r[0];
        info_r      <= queue_info_r[0];
      end else if (present_new) begin
        ready_r     <= 1'b1;
        ready_buf_r <= s1_buf_r;
        info_r      <= done_info;
      end

      if (present_queued) begin
        for (int q = 0; q + 1 < BUFS; q++) begin
          queue_buf_r[q]  <= queue_buf_r[q+1];
          queue_info_r[q] <= queue_info_r[q+1];
        end
      end
      for (int q = 0; q < BUFS; q++) begin
        if (complete && !present_new && (queue_tail == COUNT_W'(q))) begin
          queue_buf_r[q]  <= s1_buf_r;
          queue_info_r[q] <= done_info;
        end
      end
      queue_count_r <= queue_count_r + COUNT_W'(complete && !present_new)
          - COUNT_W'(present_queued);
    end
  end

  assign o_ready = ready_r;
  assign o_info  = info_r;

  // Read ports on the presented buffer
  logic [LANE_BINS-1:0][BIN_W-1:0] rd_a_r;
  logic [LANE_BINS-1:0][BIN_W-1:0] rd_b_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANE_BINS; j++) begin
      rd_a_r[j] <= read_bin(i_rd_zone, {1'b0, i_rd_idx_a} + (ZONE_IDX_W + 1)'(j));
      rd_b_r[j] <= read_bin(i_rd_zone, {1'b0, i_rd_idx_b} + (ZONE_IDX_W + 1)'(j));
    end
  end

  // The presented buffer padded with zero bins to the full index range, so
  // that indices past bin 95 read zero without leaving the array
  logic [ZONES-1:0][VIEW_BINS-1:0][BIN_W-1:0] view;

  always_comb begin
    view = '0;
    for (int p = 0; p < BUFS; p++) begin
      if (ready_buf_r == BUF_W'(p)) begin
        for (int z = 0; z < ZONES; z++) begin
          for (int b = 0; b < ZONE_BINS; b++) begin
            view[z][b] = bins_r[p][z][b];
          end
        end
      end
    end
  end

  function automatic logic [BIN_W-1:0] read_bin(logic [ZONE_W-1:0] zone, logic [ZONE_IDX_W:0] idx);
    read_bin = '0;
    for (int z = 0; z < ZONES; z++) begin
      if (zone == ZONE_W'(z) && !idx[ZONE_IDX_W]) begin
        read_bin = view[z][idx[ZONE_IDX_W-1:0]];
      end
    end
  endfunction

  assign o_rd_bins_a = rd_a_r;
  assign o_rd_bins_b = rd_b_r;

  // Assertions
  always_comb begin
    held = '0;
    for (int p = 0; p < BUFS; p++) begin
      if (ready_r && (ready_buf_r == BUF_W'(p))) begin
        held[p] = 1'b1;
      end
      for (int q = 0; q < BUFS; q++) begin
        if ((COUNT_W'(q) < queue_count_r) && (queue_buf_r[q] == BUF_W'(p))) begin
          held[p] = 1'b1;
        end
      end
    end
  end

  a_ready_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete |-> !(|(held & (BUFS'(1) << s1_buf_r))))
  else $error("fine buffer %0d completed again before it was released", s1_buf_r);

  a_clear_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s1_clear_r |-> !(|(held & (BUFS'(1) << s1_buf_r))))
  else $error("fine buffer %0d cleared before it was released", s1_buf_r);

  a_done_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> ready_r)
  else $error("release without a ready buffer");

endmodule
