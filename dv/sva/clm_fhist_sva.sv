// One increment per accept in the fine histogram, every bin of every buffer
module clm_fhist_sva
  import clm_pkg::*;
(
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input event_t                                 i_event,
    input logic                                   i_zone_load,
    input logic       [     ROW_W-1:0]            i_zone_row,
    input zone_set_t                              i_zones,
    input logic                                   i_ready,
    input fine_info_t                             i_info,
    input logic                                   i_done,
    input logic       [    ZONE_W-1:0]            i_rd_zone,
    input logic       [ZONE_IDX_W-1:0]            i_rd_idx_a,
    input logic       [ZONE_IDX_W-1:0]            i_rd_idx_b,
    input logic       [ LANE_BINS-1:0][BIN_W-1:0] i_rd_bins_a,
    input logic       [ LANE_BINS-1:0][BIN_W-1:0] i_rd_bins_b
);

  localparam int unsigned READ_W = ZONE_IDX_W + 1;
  localparam int unsigned BUFS = (ROWS > 2) ? ROWS : 2;

  // Zone set of each row, and the buffer and zone set of this beat
  zone_set_t zones_r   [ROWS];
  zone_set_t zones_now;
  int        buffer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < ROWS; r++) begin
        zones_r[r] <= '0;
      end
    end else if (i_zone_load && (32'(i_zone_row) < ROWS)) begin
      zones_r[i_zone_row] <= i_zones;
    end
  end

  function automatic int info_buffer(fine_info_t info);
    return (ROWS > 1 && info.flash) ? int'(info.row) : int'(info.parity);
  endfunction

  always_comb begin
    if (ROWS > 1 && i_event.phase.flash) begin
      buffer    = int'(i_event.phase.row);
      zones_now = zones_r[i_event.phase.row];
    end else begin
      buffer    = int'(i_event.phase.parity);
      zones_now = zones_r[0];
    end
  end

  // Bins hit by this beat, one per zone
  logic                             fine_beat;
  logic [ZONES-1:0]                 hit;
  logic [ZONES-1:0][ZONE_IDX_W-1:0] hit_bin;

  assign fine_beat = i_event.valid && !i_event.phase.coarse;

  always_comb begin
    for (int z = 0; z < ZONES; z++) begin
      int offset;
      offset = int'({i_event.coarse, i_event.sub}) - int'($signed(zones_now.base[z]));
      hit[z] = fine_beat && i_event.hit && zones_now.valid[z] && (offset >= 0)
          && (offset < ZONE_BINS);
      hit_bin[z] = ZONE_IDX_W'(offset);
    end
  end

  // Shadow counts, two cycles behind the events as the unit is
  logic                             valid_r;
  logic                             clear_r;
  int                               buffer_r;
  logic [ZONES-1:0]                 hit_r;
  logic [ZONES-1:0][ZONE_IDX_W-1:0] hit_bin_r;
  logic [BIN_W-1:0]                 count_r   [BUFS] [ZONES][ZONE_BINS];
  logic                             count_ok_r[BUFS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      clear_r <= 1'b0;
      hit_r   <= '0;
    end else begin
      valid_r <= fine_beat;
      clear_r <= fine_beat && i_event.first && i_event.phase.first;
      hit_r   <= hit;
    end
    buffer_r  <= buffer;
    hit_bin_r <= hit_bin;
  end

  // The shadow is emptied only up to the first reset, as in the proof. The
  // unit keeps its bins through a later reset, and so does the shadow.
  logic unknown;

  initial begin
    unknown = 1'b1;
    @(posedge i_clk iff !i_rst_n);
    unknown <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (unknown) begin
      for (int p = 0; p < BUFS; p++) begin
        count_ok_r[p] <= 1'b0;
      end
    end else if (valid_r && clear_r) begin
      count_ok_r[buffer_r] <= 1'b1;
    end
    if (valid_r) begin
      for (int z = 0; z < ZONES; z++) begin
        if (clear_r) begin
          for (int b = 0; b < ZONE_BINS; b++) begin
            count_r[buffer_r][z][b] <= BIN_W'(hit_r[z] && (hit_bin_r[z] == ZONE_IDX_W'(b)));
          end
        end else if (hit_r[z]) begin
          count_r[buffer_r][z][hit_bin_r[z]] <= count_r[buffer_r][z][hit_bin_r[z]] + 1'b1;
        end
      end
    end
  end

  // Reads, checked a cycle later
  logic [LANE_BINS-1:0]            check_a;
  logic [LANE_BINS-1:0]            check_b;
  logic [LANE_BINS-1:0][BIN_W-1:0] expect_a;
  logic [LANE_BINS-1:0][BIN_W-1:0] expect_b;
  logic [LANE_BINS-1:0]            check_a_r;
  logic [LANE_BINS-1:0]            check_b_r;
  logic [LANE_BINS-1:0][BIN_W-1:0] expect_a_r;
  logic [LANE_BINS-1:0][BIN_W-1:0] expect_b_r;

  int                              shown;

  assign shown = info_buffer(i_info);

  always_comb begin
    for (int j = 0; j < LANE_BINS; j++) begin
      logic [READ_W-1:0] idx_a;
      logic [READ_W-1:0] idx_b;
      idx_a = {1'b0, i_rd_idx_a} + READ_W'(j);
      idx_b = {1'b0, i_rd_idx_b} + READ_W'(j);
      check_a[j] = count_ok_r[shown] && (32'(i_rd_zone) < ZONES) && (32'(idx_a) < ZONE_BINS);
      check_b[j] = count_ok_r[shown] && (32'(i_rd_zone) < ZONES) && (32'(idx_b) < ZONE_BINS);
      expect_a[j] = check_a[j] ? count_r[shown][i_rd_zone][idx_a[ZONE_IDX_W-1:0]] : '0;
      expect_b[j] = check_b[j] ? count_r[shown][i_rd_zone][idx_b[ZONE_IDX_W-1:0]] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_a_r <= '0;
      check_b_r <= '0;
    end else begin
      check_a_r <= check_a;
      check_b_r <= check_b;
    end
    expect_a_r <= expect_a;
    expect_b_r <= expect_b;
  end

  // Buffers completed and not yet released, and those presented
  // A buffer is held from the last beat of its row's or line's last fine gate
  // to its release, and is handed over once in that time.
  logic            row_end;
  logic            handover;
  logic            ready_r;
  logic [BUFS-1:0] held_r;
  logic [BUFS-1:0] shown_r;

  assign row_end  = fine_beat && i_event.last && i_event.phase.last;
  assign handover = i_ready && !ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      held_r  <= '0;
      shown_r <= '0;
    end else begin
      ready_r <= i_ready;
      if (row_end) begin
        held_r[buffer] <= 1'b1;
      end
      if (handover) begin
        shown_r[shown] <= 1'b1;
      end
      if (i_done) begin
        held_r[shown]  <= 1'b0;
        shown_r[shown] <= 1'b0;
      end
    end
  end

  // Checks
  a_handover_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      handover |-> held_r[shown] && !shown_r[shown])
  else $error("clm_fhist: buffer %0d handed over before its last fine gate or twice", shown);

  for (genvar j = 0; j < LANE_BINS; j++) begin : g_read
    a_read_a_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        check_a_r[j] |-> i_rd_bins_a[j] == expect_a_r[j])
    else $error("clm_fhist: port A bin %0d read a wrong count", j);

    a_read_b_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        check_b_r[j] |-> i_rd_bins_b[j] == expect_b_r[j])
    else $error("clm_fhist: port B bin %0d read a wrong count", j);
  end

endmodule

bind clm_fhist clm_fhist_sva u_fhist_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_event    (i_event),
    .i_zone_load(i_zone_load),
    .i_zone_row (i_zone_row),
    .i_zones    (i_zones),
    .i_ready    (o_ready),
    .i_info     (o_info),
    .i_done     (i_done),
    .i_rd_zone  (i_rd_zone),
    .i_rd_idx_a (i_rd_idx_a),
    .i_rd_idx_b (i_rd_idx_b),
    .i_rd_bins_a(o_rd_bins_a),
    .i_rd_bins_b(o_rd_bins_b)
);
