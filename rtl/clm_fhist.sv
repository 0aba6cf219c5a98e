// Fine histogram of one channel, double buffered by line parity
//
// Accepts of the fine gates are counted into the 96 bins of every valid zone
// that contains them, over two stages: the zone offset and range check, then
// the bin decode and increment. The buffer of a completed line is handed to a
// ranging lane with its zone set and guard sums and stays readable until the
// lane releases it, while the other buffer counts the next line.
module clm_fhist
  import clm_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  cfg_t                                   i_cfg,
    input  event_t                                 i_event,
    input  logic                                   i_zone_load,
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

  typedef logic [ZONE_BINS-1:0][BIN_W-1:0] zone_bins_t;

  // Histogram buffers, indexed by parity and zone
  zone_bins_t [          1:0][     ZONES-1:0] bins_r;

  zone_set_t                                  zones_r;
  logic       [    ZONES-1:0][     BIN_W-1:0] guard_r;
  logic       [    ZONES-1:0][     BIN_W-1:0] guard_nxt;

  logic                                       s1_valid_r;
  logic                                       s1_clear_r;
  logic                                       s1_last_r;
  logic                                       s1_parity_r;
  logic       [    ZONES-1:0]                 s1_in_r;
  logic       [    ZONES-1:0]                 s1_guard_r;
  logic       [    ZONES-1:0][ZONE_IDX_W-1:0] s1_off_r;

  logic                                       unused_ok;
  logic                                       fine_beat;
  logic                                       accept;
  logic       [   GBIN_W-1:0]                 gate_bin;
  logic       [      H_W-1:0]                 dead;
  logic       [    ZONES-1:0]                 in_zone;
  logic       [    ZONES-1:0]                 in_guard;
  logic       [    ZONES-1:0][     OFF_W-1:0] offset;

  logic                                       ready_r;
  fine_info_t                                 info_r;
  logic       [LANE_BINS-1:0][     BIN_W-1:0] rd_a_r;
  logic       [LANE_BINS-1:0][     BIN_W-1:0] rd_b_r;

  // Zone set of the line being counted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zones_r <= '0;
    end else if (i_zone_load) begin
      zones_r <= i_zones;
    end
  end

  // Stage 1: zone offsets and range checks
  assign fine_beat = i_event.valid && !i_event.phase.coarse;
  assign accept = fine_beat && i_event.hit;
  assign gate_bin = {i_event.coarse, i_event.sub};
  assign dead = i_cfg.holdoff - 6'd1;
  assign unused_ok = ^{i_cfg.kc, i_cfg.kf, i_cfg.period, i_cfg.line_count, i_cfg.seed,
                       i_cfg.dither_en, i_cfg.coinc_n, i_cfg.window, i_cfg.blank, i_cfg.boxcar,
                       i_cfg.cfar_k, i_cfg.min_sep};

  always_comb begin
    for (int z = 0; z < ZONES; z++) begin
      offset[z] = OFF_W'(gate_bin) - OFF_W'($signed(zones_r.base[z]));
      in_zone[z]  = accept && zones_r.valid[z] && !offset[z][OFF_W-1] &&
          (offset[z] < OFF_W'(ZONE_BINS));
      in_guard[z] = in_zone[z] && (offset[z] < OFF_W'(GUARD_BINS)) &&
          (offset[z] >= OFF_W'(GUARD_BINS) - OFF_W'(dead));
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
    for (int z = 0; z < ZONES; z++) begin
      s1_off_r[z] <= offset[z][ZONE_IDX_W-1:0];
    end
  end

  // Stage 2: bin decode and increment
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int z = 0; z < ZONES; z++) begin
        for (int b = 0; b < ZONE_BINS; b++) begin
          if (s1_valid_r && (s1_parity_r == 1'(p))) begin
            if (s1_clear_r) begin
              bins_r[p][z][b] <= BIN_W'(s1_in_r[z] && (s1_off_r[z] == ZONE_IDX_W'(b)));
            end else if (s1_in_r[z] && (s1_off_r[z] == ZONE_IDX_W'(b))) begin
              bins_r[p][z][b] <= bins_r[p][z][b] + BIN_W'(1);
            end
          end
        end
      end
    end
  end

  // Guard sums
  always_comb begin
    for (int z = 0; z < ZONES; z++) begin
      guard_nxt[z] = (s1_clear_r ? '0 : guard_r[z]) + BIN_W'(s1_guard_r[z]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guard_r <= '0;
    end else if (s1_valid_r) begin
      guard_r <= guard_nxt;
    end
  end

  // Hand-off to the lane
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      info_r  <= '0;
    end else if (s1_valid_r && s1_last_r) begin
      ready_r          <= 1'b1;
      info_r.parity    <= s1_parity_r;
      info_r.zones     <= zones_r;
      info_r.guard_sum <= guard_nxt;
    end else if (i_done) begin
      ready_r <= 1'b0;
    end
  end

  assign o_ready = ready_r;
  assign o_info  = info_r;

  // Read ports on the ready buffer
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANE_BINS; j++) begin
      rd_a_r[j] <= read_bin(i_rd_zone, {1'b0, i_rd_idx_a} + (ZONE_IDX_W + 1)'(j));
      rd_b_r[j] <= read_bin(i_rd_zone, {1'b0, i_rd_idx_b} + (ZONE_IDX_W + 1)'(j));
    end
  end

  // The ready buffer padded with zero bins to the full index range, so that
  // indices past bin 95 read zero without leaving the array
  logic [ZONES-1:0][VIEW_BINS-1:0][BIN_W-1:0] view;

  always_comb begin
    view = '0;
    for (int z = 0; z < ZONES; z++) begin
      for (int b = 0; b < ZONE_BINS; b++) begin
        view[z][b] = bins_r[info_r.parity][z][b];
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
  a_ready_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s1_valid_r && s1_last_r) |-> !ready_r)
  else $error("fine buffer completed again before the previous one was released");

  a_done_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> ready_r)
  else $error("release without a ready buffer");

endmodule
