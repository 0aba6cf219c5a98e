// Stage A of a ranging lane
//
// We serve the channels of the lane in turn and stream each valid zone from
// the fine histogram, four data bins a cycle, keeping the dead-time sum as we
// go. Every bin becomes a pileup-corrected rate r for the zone buffer, while
// the ambient groups, the saturation flag and the running peak are collected
// into the zone summary for stage B. An invalid zone takes one token and
// leaves an empty summary.
module clm_rng_stage_a
  import clm_pkg::*;
  import clm_rng_pkg::*;
#(
    parameter int unsigned NCH = 1
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  cfg_t                                                  i_cfg,
    input  logic       [       NCH-1:0]                           i_ready,
    input  fine_info_t [       NCH-1:0]                           i_info,
    output logic       [       NCH-1:0]                           o_done,
    output logic       [    ZONE_W-1:0]                           o_rd_zone,
    output logic       [ZONE_IDX_W-1:0]                           o_rd_idx_a,
    output logic       [ZONE_IDX_W-1:0]                           o_rd_idx_b,
    input  logic       [       NCH-1:0][LANE_BINS-1:0][BIN_W-1:0] i_rd_bins_a,
    input  logic       [       NCH-1:0][LANE_BINS-1:0][BIN_W-1:0] i_rd_bins_b,
    output logic                                                  o_rate_we,
    output logic                                                  o_rate_half,
    output logic       [BEAT_IDX_W-1:0]                           o_rate_beat,
    output logic       [ LANE_BINS-1:0][      R_W-1:0]            o_rates,
    output logic                                                  o_push,
    output summary_t                                              o_summary,
    input  logic       [           1:0]                           i_held,
    input  logic                                                  i_taken,
    input  logic                                                  i_taken_half,
    input  logic                                                  i_result
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned DTS_W = 11;
  localparam int unsigned POS_W = BASE_W + 2;
  localparam logic [R_W-1:0] LN2 = R_W'(2839);
  localparam int unsigned SLOTS = 2 ** LCH_W;
  localparam int unsigned ZONE_SLOTS = 2 ** ZONE_W;

  typedef struct packed {
    logic                  valid;
    logic                  inv;
    logic                  chan_last;
    logic [BEAT_IDX_W-1:0] k;
    logic [LCH_W-1:0]      lch;
    logic [ZONE_W-1:0]     z;
    logic                  half;
    logic                  flash;
    logic [ROW_W-1:0]      row;
    logic                  parity;
    logic [BIN_W-1:0]      guard;
    logic [BASE_W-1:0]     base;
    logic [1:0]            grp_in;
  } tok_t;

  // Inputs padded to the full range of their index, so no read passes the end
  logic       [     SLOTS-1:0]                           ready_all;
  fine_info_t [     SLOTS-1:0]                           info_all;
  logic       [     SLOTS-1:0][LANE_BINS-1:0][BIN_W-1:0] bins_a_all;
  logic       [     SLOTS-1:0][LANE_BINS-1:0][BIN_W-1:0] bins_b_all;
  logic       [     SLOTS-1:0]                           served_all;
  logic       [ZONE_SLOTS-1:0]                           zone_valid;
  logic       [ZONE_SLOTS-1:0][   BASE_W-1:0]            zone_base;
  logic       [ZONE_SLOTS-1:0][    BIN_W-1:0]            zone_guard;

  // Scheduler and issue
  logic       [     LCH_W-1:0]                           ptr_r;
  logic       [     LCH_W-1:0]                           ptr_nxt;
  logic                                                  run_r;
  logic                                                  run_nxt;
  fine_info_t                                            info_r;
  logic       [    ZONE_W-1:0]                           zone_r;
  logic       [    ZONE_W-1:0]                           zone_nxt;
  logic       [BEAT_IDX_W-1:0]                           beat_r;
  logic       [BEAT_IDX_W-1:0]                           beat_nxt;
  logic                                                  half_r;
  logic                                                  half_nxt;
  logic       [       NCH-1:0]                           served_r;
  logic       [       NCH-1:0][      ROW_W:0]            served_id_r;
  logic       [     SLOTS-1:0][      ROW_W:0]            served_id_all;
  logic       [     SLOTS-1:0]                           blocked;
  logic       [           1:0]                           pend_r;
  logic       [   QUEUE_W-1:0]                           inflight_r;
  logic                                                  start;
  logic                                                  issue;
  logic                                                  zone_start;
  logic                                                  zone_end;
  logic                                                  chan_end;
  logic                                                  zone_ok;
  logic       [           1:0]                           half_free;
  logic       [     LCH_W-1:0]                           next_ptr;
  tok_t                                                  tok_nxt;
  tok_t       [    STAGES-1:0]                           tok_r;

  logic       [           5:0]                           dead;
  logic       [     POS_W-1:0]                           zone_pos;
  logic       [           1:0]                           grp_static;

  // Rate pipeline
  logic       [ LANE_BINS-1:0][    BIN_W-1:0]            a2_ha_r;
  logic       [ LANE_BINS-1:0][    BIN_W-1:0]            a2_hb_r;
  logic       [     DTS_W-1:0]                           dts_r;
  logic       [   LANE_BINS:0][    DTS_W-1:0]            dts_pre;
  logic       [ LANE_BINS-1:0][    DTS_W-1:0]            a3_live_r;
  logic       [ LANE_BINS-1:0][    BIN_W-1:0]            a3_h_r;
  logic       [ LANE_BINS-1:0][    BIN_W-1:0]            live;
  logic       [ LANE_BINS-1:0][    BIN_W-1:0]            rest;
  logic       [ LANE_BINS-1:0][      R_W-1:0]            ln_live;
  logic       [ LANE_BINS-1:0][      R_W-1:0]            ln_rest;
  logic       [ LANE_BINS-1:0][      R_W-1:0]            a4_ln_live_r;
  logic       [ LANE_BINS-1:0][      R_W-1:0]            a4_ln_rest_r;
  logic       [ LANE_BINS-1:0]                           a4_dead_r;
  logic       [ LANE_BINS-1:0]                           a4_sat_r;
  logic       [ LANE_BINS-1:0]                           a4_elig_r;
  logic       [ LANE_BINS-1:0][      R_W-1:0]            a5_r_r;
  logic       [ LANE_BINS-1:0]                           a5_live_r;
  logic       [ LANE_BINS-1:0]                           a5_sat_r;
  logic       [ LANE_BINS-1:0]                           a5_elig_r;

  // Zone summary
  logic       [           1:0][    GRP_W-1:0]            grp_sum_r;
  logic       [           1:0]                           grp_ok_r;
  logic                                                  sat_r;
  logic       [     GRP_W-1:0]                           beat_sum;
  logic                                                  best4_found;
  logic       [       R_W-1:0]                           best4_val;
  logic       [    DATA_W-1:0]                           best4_idx;
  logic                                                  a6_found_r;
  logic       [       R_W-1:0]                           a6_val_r;
  logic       [    DATA_W-1:0]                           a6_idx_r;
  logic                                                  best_found_r;
  logic       [       R_W-1:0]                           best_val_r;
  logic       [    DATA_W-1:0]                           best_idx_r;
  logic                                                  best_found_nxt;
  logic       [       R_W-1:0]                           best_val_nxt;
  logic       [    DATA_W-1:0]                           best_idx_nxt;

  logic                                                  unused_ok;

  assign dead = i_cfg.holdoff - 6'd1;

  // Settings of other units
  assign unused_ok = ^{i_cfg.kc, i_cfg.period, i_cfg.line_count, i_cfg.seed, i_cfg.dither_en,
                       i_cfg.coinc_n, i_cfg.window, i_cfg.boxcar, i_cfg.cfar_k, i_cfg.min_sep};

  // Padded views
  assign ready_all = SLOTS'(i_ready);
  assign info_all = $bits(info_all)'(i_info);
  assign bins_a_all = $bits(bins_a_all)'(i_rd_bins_a);
  assign bins_b_all = $bits(bins_b_all)'(i_rd_bins_b);
  assign served_all = SLOTS'(served_r);
  assign served_id_all = $bits(served_id_all)'(served_id_r);
  assign zone_valid = ZONE_SLOTS'(info_r.zones.valid);
  assign zone_base = $bits(zone_base)'(info_r.zones.base);
  assign zone_guard = $bits(zone_guard)'(info_r.guard_sum);

  // Scheduler
  // A channel can present the buffer of its next row while it still holds
  // the ready flag of the one just served, so a channel counts as served
  // only while it shows the same row and parity.
  always_comb begin
    for (int c = 0; c < SLOTS; c++) begin
      blocked[c] = served_all[c] && (served_id_all[c] == {info_all[c].row, info_all[c].parity});
    end
  end

  assign next_ptr = (ptr_r == LCH_W'(NCH - 1)) ? '0 : ptr_r + LCH_W'(1);
  assign half_free[0] = !pend_r[0] && !i_held[0];
  assign half_free[1] = !pend_r[1] && !i_held[1];
  assign zone_ok = (inflight_r < QUEUE_W'(CREDITS)) && (!zone_valid[zone_r] || half_free[half_r]);
  assign zone_start = run_r && (beat_r == '0) && zone_ok;
  assign issue = run_r && ((beat_r != '0) || zone_ok);
  assign zone_end = issue && (!zone_valid[zone_r] || (beat_r == BEAT_IDX_W'(BEATS - 1)));
  assign chan_end = zone_end && (zone_r == ZONE_W'(ZONES - 1));
  assign start = (!run_r || chan_end) && ready_all[run_r ? next_ptr : ptr_r] &&
      !blocked[run_r ? next_ptr : ptr_r];

  always_comb begin
    ptr_nxt  = ptr_r;
    run_nxt  = run_r;
    zone_nxt = zone_r;
    beat_nxt = beat_r;
    half_nxt = half_r;
    if (issue) begin
      beat_nxt = zone_end ? '0 : beat_r + BEAT_IDX_W'(1);
      if (zone_end && zone_valid[zone_r]) begin
        half_nxt = !half_r;
      end
      if (zone_end) begin
        zone_nxt = chan_end ? '0 : zone_r + ZONE_W'(1);
      end
    end
    if (chan_end) begin
      run_nxt = 1'b0;
      ptr_nxt = next_ptr;
    end
    if (start) begin
      run_nxt  = 1'b1;
      zone_nxt = '0;
      beat_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r       <= '0;
      run_r       <= 1'b0;
      zone_r      <= '0;
      beat_r      <= '0;
      half_r      <= 1'b0;
      served_r    <= '0;
      served_id_r <= '0;
      info_r      <= '0;
    end else begin
      ptr_r  <= ptr_nxt;
      run_r  <= run_nxt;
      zone_r <= zone_nxt;
      beat_r <= beat_nxt;
      half_r <= half_nxt;
      for (int c = 0; c < NCH; c++) begin
        if (!i_ready[c]) begin
          served_r[c] <= 1'b0;
        end
      end
      if (start) begin
        served_r[ptr_nxt]    <= 1'b1;
        served_id_r[ptr_nxt] <= {info_all[ptr_nxt].row, info_all[ptr_nxt].parity};
        info_r               <= info_all[ptr_nxt];
      end
    end
  end

  // Gate and blanking check of the ambient groups
  assign zone_pos = POS_W'($signed(zone_base[zone_r]));
  assign grp_static[0] = ($signed(
      zone_pos + POS_W'(GUARD_BINS)
  ) >= $signed(
      POS_W'(i_cfg.blank)
  )) && ($signed(
      zone_pos + POS_W'(GUARD_BINS + 7)
  ) <= $signed(
      POS_W'(GATE_BINS - 1)
  ));
  assign grp_static[1] = ($signed(
      zone_pos + POS_W'(ZONE_BINS - 8)
  ) >= $signed(
      POS_W'(i_cfg.blank)
  )) && ($signed(
      zone_pos + POS_W'(ZONE_BINS - 1)
  ) <= $signed(
      POS_W'(GATE_BINS - 1)
  ));

  always_comb begin
    tok_nxt           = '0;
    tok_nxt.valid     = issue;
    tok_nxt.inv       = !zone_valid[zone_r];
    tok_nxt.chan_last = chan_end;
    tok_nxt.k         = beat_r;
    tok_nxt.lch       = ptr_r;
    tok_nxt.z         = zone_r;
    tok_nxt.half      = half_r;
    tok_nxt.flash     = info_r.flash;
    tok_nxt.row       = info_r.row;
    tok_nxt.parity    = info_r.parity;
    tok_nxt.guard     = zone_guard[zone_r];
    tok_nxt.base      = zone_base[zone_r];
    tok_nxt.grp_in    = grp_static;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_r <= '0;
    end else begin
      tok_r[0] <= tok_nxt;
      for (int s = 1; s < STAGES; s++) begin
        tok_r[s] <= tok_r[s-1];
      end
    end
  end

  // Half and credit bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r     <= '0;
      inflight_r <= '0;
    end else begin
      if (i_taken) begin
        pend_r[i_taken_half] <= 1'b0;
      end
      if (zone_start && zone_valid[zone_r]) begin
        pend_r[half_r] <= 1'b1;
      end
      inflight_r <= inflight_r + QUEUE_W'(zone_start) - QUEUE_W'(i_result);
    end
  end

  // Read addresses, shared by the channels of the lane
  assign o_rd_zone  = tok_r[0].z;
  assign o_rd_idx_a = ZONE_IDX_W'(GUARD_BINS) + ZONE_IDX_W'({tok_r[0].k, 2'b00});
  assign o_rd_idx_b = o_rd_idx_a - ZONE_IDX_W'(dead);

  always_comb begin
    for (int c = 0; c < NCH; c++) begin
      o_done[c] = tok_r[1].valid && tok_r[1].chan_last && (tok_r[1].lch == LCH_W'(c));
    end
  end

  // A1: bins of the active channel
  always_ff @(posedge i_clk) begin
    a2_ha_r <= bins_a_all[tok_r[1].lch];
    a2_hb_r <= bins_b_all[tok_r[1].lch];
  end

  // A2: dead-time sums and live shots
  always_comb begin
    logic [DTS_W-1:0] acc;
    acc = (tok_r[2].k == '0) ? DTS_W'(tok_r[2].guard) : dts_r;
    for (int j = 0; j < LANE_BINS; j++) begin
      dts_pre[j] = acc;
      acc = acc + DTS_W'(a2_ha_r[j]) - DTS_W'(a2_hb_r[j]);
    end
    dts_pre[LANE_BINS] = acc;
  end

  always_ff @(posedge i_clk) begin
    if (tok_r[2].valid) begin
      dts_r <= dts_pre[LANE_BINS];
    end
    for (int j = 0; j < LANE_BINS; j++) begin
      a3_live_r[j] <= DTS_W'(i_cfg.kf) - dts_pre[j];
      a3_h_r[j]    <= a2_ha_r[j];
    end
  end

  // A3: logarithm lookups
  // Live counts are clamped to 0 .. 255, which only matters for a histogram
  // that no gate can produce.
  always_comb begin
    for (int j = 0; j < LANE_BINS; j++) begin
      if (a3_live_r[j][DTS_W-1]) begin
        live[j] = '0;
      end else if (a3_live_r[j][DTS_W-2:BIN_W] != '0) begin
        live[j] = '1;
      end else begin
        live[j] = a3_live_r[j][BIN_W-1:0];
      end
      rest[j] = live[j] - a3_h_r[j];
    end
  end

  for (genvar j = 0; j < LANE_BINS; j++) begin : g_ln
    clm_ln_table u_ln_live (
        .i_n (live[j]),
        .o_ln(ln_live[j])
    );
    clm_ln_table u_ln_rest (
        .i_n (rest[j]),
        .o_ln(ln_rest[j])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANE_BINS; j++) begin
      a4_ln_live_r[j] <= ln_live[j];
      a4_ln_rest_r[j] <= ln_rest[j];
      a4_dead_r[j] <= (live[j] == '0);
      a4_sat_r[j] <= (live[j] != '0) && (a3_h_r[j] >= live[j]);
      a4_elig_r[j]    <= ({live[j], 4'b0000} >= {4'b0000, i_cfg.kf}) &&
          (({tok_r[3].k, 2'(j)}) >= DATA_W'(2)) && (({tok_r[3].k, 2'(j)}) <= DATA_W'(61));
    end
  end

  // A4: rates
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANE_BINS; j++) begin
      if (a4_dead_r[j]) begin
        a5_r_r[j] <= '0;
      end else if (a4_sat_r[j]) begin
        a5_r_r[j] <= a4_ln_live_r[j] + LN2;
      end else begin
        a5_r_r[j] <= a4_ln_live_r[j] - a4_ln_rest_r[j];
      end
      a5_live_r[j] <= !a4_dead_r[j];
      a5_sat_r[j]  <= a4_sat_r[j];
      a5_elig_r[j] <= a4_elig_r[j];
    end
  end

  // A5: zone buffer, ambient groups, saturation, best of four
  assign o_rate_we   = tok_r[5].valid && !tok_r[5].inv;
  assign o_rate_half = tok_r[5].half;
  assign o_rate_beat = tok_r[5].k;
  assign o_rates     = a5_r_r;

  always_comb begin
    beat_sum = '0;
    for (int j = 0; j < LANE_BINS; j++) begin
      beat_sum = beat_sum + GRP_W'(a5_r_r[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grp_sum_r <= '0;
      grp_ok_r  <= '0;
      sat_r     <= 1'b0;
    end else if (tok_r[5].valid && !tok_r[5].inv) begin
      case (tok_r[5].k)
        BEAT_IDX_W'(0): begin
          grp_sum_r[0] <= beat_sum;
          grp_ok_r[0]  <= tok_r[5].grp_in[0] && (&a5_live_r);
        end
        BEAT_IDX_W'(1): begin
          grp_sum_r[0] <= grp_sum_r[0] + beat_sum;
          grp_ok_r[0]  <= grp_ok_r[0] && (&a5_live_r);
        end
        BEAT_IDX_W'(BEATS - 2): begin
          grp_sum_r[1] <= beat_sum;
          grp_ok_r[1]  <= tok_r[5].grp_in[1] && (&a5_live_r);
        end
        BEAT_IDX_W'(BEATS - 1): begin
          grp_sum_r[1] <= grp_sum_r[1] + beat_sum;
          grp_ok_r[1]  <= grp_ok_r[1] && (&a5_live_r);
        end
        default: ;
      endcase
      sat_r <= ((tok_r[5].k == '0) ? 1'b0 : sat_r) || (|a5_sat_r);
    end
  end

  // Lowest bin wins a tie
  // The four bins are compared as two pairs and then the pair winners, to
  // keep the compare-and-select depth at two levels.
  logic [1:0]          pair_found;
  logic [1:0][R_W-1:0] pair_val;
  logic [1:0]          pair_upper;

  always_comb begin
    for (int pair = 0; pair < 2; pair++) begin
      pair_upper[pair] = a5_elig_r[2*pair+1]
          && (!a5_elig_r[2*pair] || (a5_r_r[2*pair+1] > a5_r_r[2*pair]));
      pair_found[pair] = a5_elig_r[2*pair] || a5_elig_r[2*pair+1];
      pair_val[pair] = pair_upper[pair] ? a5_r_r[2*pair+1] : a5_r_r[2*pair];
    end

    if (pair_found[1] && (!pair_found[0] || (pair_val[1] > pair_val[0]))) begin
      best4_found = 1'b1;
      best4_val   = pair_val[1];
      best4_idx   = {tok_r[5].k, 1'b1, pair_upper[1]};
    end else begin
      best4_found = pair_found[0];
      best4_val   = pair_found[0] ? pair_val[0] : '0;
      best4_idx   = pair_found[0] ? {tok_r[5].k, 1'b0, pair_upper[0]} : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    a6_found_r <= best4_found;
    a6_val_r   <= best4_val;
    a6_idx_r   <= best4_idx;
  end

  // A6: running peak and the zone summary
  always_comb begin
    best_found_nxt = best_found_r;
    best_val_nxt   = best_val_r;
    best_idx_nxt   = best_idx_r;
    if (tok_r[6].k == '0) begin
      best_found_nxt = a6_found_r;
      best_val_nxt   = a6_val_r;
      best_idx_nxt   = a6_idx_r;
    end else if (a6_found_r && (!best_found_r || a6_val_r > best_val_r)) begin
      best_found_nxt = 1'b1;
      best_val_nxt   = a6_val_r;
      best_idx_nxt   = a6_idx_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_found_r <= 1'b0;
      best_val_r   <= '0;
      best_idx_r   <= '0;
    end else if (tok_r[6].valid && !tok_r[6].inv) begin
      best_found_r <= best_found_nxt;
      best_val_r   <= best_val_nxt;
      best_idx_r   <= best_idx_nxt;
    end
  end

  assign o_push = tok_r[6].valid && (tok_r[6].inv || tok_r[6].k == BEAT_IDX_W'(BEATS - 1));

  always_comb begin
    o_summary         = '0;
    o_summary.inv     = tok_r[6].inv;
    o_summary.lch     = tok_r[6].lch;
    o_summary.z       = tok_r[6].z;
    o_summary.half    = tok_r[6].half;
    o_summary.flash   = tok_r[6].flash;
    o_summary.row     = tok_r[6].row;
    o_summary.parity  = tok_r[6].parity;
    o_summary.base    = tok_r[6].base;
    o_summary.grp_ok  = grp_ok_r;
    o_summary.grp_sum = grp_sum_r;
    o_summary.sat     = sat_r;
    o_summary.found   = best_found_nxt;
    o_summary.peak    = best_idx_nxt;
  end

  // Assertions
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r <= QUEUE_W'(CREDITS))
  else $error("more zones in flight than credits");

  a_ready_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tok_r[0].valid || tok_r[1].valid) |-> ready_all[tok_r[0].valid ? tok_r[0].lch : tok_r[1].lch])
  else $error("channel released while the lane reads it");

  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tok_r[0].valid && !tok_r[0].inv && tok_r[0].k != '0) |-> tok_r[1].valid)
  else $error("zone stream interrupted");

endmodule
