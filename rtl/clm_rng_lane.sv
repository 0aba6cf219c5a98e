// Ranging lane, serving its channels one after the other
//
// Stage A streams the 64 data bins of a zone from the fine histogram, four
// bins a cycle, keeps the dead-time sum, turns every bin into a pileup
// corrected rate r and writes it into one half of a double zone buffer,
// while summing the ambient groups and tracking the peak. Stage B works on
// the previous zone from the other half and produces the echo over 16 cycles,
// so both stages take a new zone every 16 cycles.
module clm_rng_lane
  import clm_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned NCH  = 1
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  cfg_t                                                  i_cfg,
    input  walk_t                                                 i_walk,
    input  logic       [       NCH-1:0][    CAL_W-1:0]            i_cal,
    input  logic       [       NCH-1:0]                           i_ready,
    input  fine_info_t [       NCH-1:0]                           i_info,
    output logic       [       NCH-1:0]                           o_done,
    output logic       [    ZONE_W-1:0]                           o_rd_zone,
    output logic       [ZONE_IDX_W-1:0]                           o_rd_idx_a,
    output logic       [ZONE_IDX_W-1:0]                           o_rd_idx_b,
    input  logic       [       NCH-1:0][LANE_BINS-1:0][BIN_W-1:0] i_rd_bins_a,
    input  logic       [       NCH-1:0][LANE_BINS-1:0][BIN_W-1:0] i_rd_bins_b,
    output logic                                                  o_res_valid,
    output lane_res_t                                             o_res,
    output logic                                                  o_busy
);

  localparam int unsigned LCH_W = (NCH > 1) ? $clog2(NCH) : 1;
  localparam int unsigned BEATS = DATA_BINS / LANE_BINS;
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS);
  localparam int unsigned DATA_W = $clog2(DATA_BINS);
  localparam int unsigned STAGES = 7;
  // Two valid zones in flight plus the invalid zones of up to two channels
  localparam int unsigned CREDITS = 6;
  localparam int unsigned QUEUE_W = $clog2(CREDITS + 1);
  localparam int unsigned FIFO_W = $clog2(CREDITS);
  localparam int unsigned DTS_W = 11;
  localparam int unsigned GRP_W = 19;
  localparam int unsigned POS_W = BASE_W + 2;
  localparam int unsigned DEN_W = INTENSITY_W;
  localparam int unsigned NUM_W = 19;
  localparam int unsigned DIV_W = DEN_W + 10;
  localparam int unsigned QUO_W = 10;
  localparam int unsigned DIFF_W = WALK_W + 1;
  localparam int unsigned PROD_W = DIFF_W + 9;
  localparam int unsigned WALKC_W = WALK_W + 2;
  localparam int unsigned SUM_W = RANGE_W + 2;
  localparam logic [R_W-1:0] LN2 = R_W'(2839);
  // Stage B reads its half up to step 10, and stage A writes a zone's first
  // bins five cycles after issuing it, so a zone may take over the half that
  // stage B is reading once B has reached this step.
  localparam int unsigned B_HANDOVER = 7;
  localparam int unsigned B_LAST_READ = 10;
  localparam int unsigned B_RESULT = 14;
  localparam int unsigned B_STEPS = 16;

  typedef struct packed {
    logic                  valid;
    logic                  inv;
    logic                  chan_last;
    logic [BEAT_IDX_W-1:0] k;
    logic [LCH_W-1:0]      lch;
    logic [ZONE_W-1:0]     z;
    logic                  half;
    logic                  parity;
    logic [BIN_W-1:0]      guard;
    logic [BASE_W-1:0]     base;
    logic [1:0]            grp_in;
  } tok_t;

  typedef struct packed {
    logic                  inv;
    logic [LCH_W-1:0]      lch;
    logic [ZONE_W-1:0]     z;
    logic                  half;
    logic                  parity;
    logic [BASE_W-1:0]     base;
    logic [1:0]            grp_ok;
    logic [1:0][GRP_W-1:0] grp_sum;
    logic                  sat;
    logic                  found;
    logic [DATA_W-1:0]     peak;
  } summary_t;

  // Scheduler and issue
  logic        [          LCH_W-1:0]                         ptr_r;
  logic        [          LCH_W-1:0]                         ptr_nxt;
  logic                                                      run_r;
  logic                                                      run_nxt;
  fine_info_t                                                info_r;
  logic        [         ZONE_W-1:0]                         zone_r;
  logic        [         ZONE_W-1:0]                         zone_nxt;
  logic        [     BEAT_IDX_W-1:0]                         beat_r;
  logic        [     BEAT_IDX_W-1:0]                         beat_nxt;
  logic                                                      half_r;
  logic                                                      half_nxt;
  logic        [            NCH-1:0]                         served_r;
  logic        [                1:0]                         pend_r;
  logic        [        QUEUE_W-1:0]                         inflight_r;
  logic                                                      start;
  logic                                                      issue;
  logic                                                      zone_start;
  logic                                                      zone_end;
  logic                                                      chan_end;
  logic                                                      zone_ok;
  logic        [                1:0]                         half_free;
  logic        [          LCH_W-1:0]                         next_ptr;
  tok_t                                                      tok_nxt;
  tok_t        [         STAGES-1:0]                         tok_r;

  logic        [                5:0]                         dead;
  logic        [          POS_W-1:0]                         zone_pos;
  logic        [                1:0]                         grp_static;

  // Stage A
  logic        [      LANE_BINS-1:0][    BIN_W-1:0]          a2_ha_r;
  logic        [      LANE_BINS-1:0][    BIN_W-1:0]          a2_hb_r;
  logic        [          DTS_W-1:0]                         dts_r;
  logic        [        LANE_BINS:0][    DTS_W-1:0]          dts_pre;
  logic        [      LANE_BINS-1:0][    DTS_W-1:0]          a3_live_r;
  logic        [      LANE_BINS-1:0][    BIN_W-1:0]          a3_h_r;
  logic        [      LANE_BINS-1:0][    BIN_W-1:0]          live;
  logic        [      LANE_BINS-1:0][    BIN_W-1:0]          rest;
  logic        [      LANE_BINS-1:0][      R_W-1:0]          ln_live;
  logic        [      LANE_BINS-1:0][      R_W-1:0]          ln_rest;
  logic        [      LANE_BINS-1:0][      R_W-1:0]          a4_ln_live_r;
  logic        [      LANE_BINS-1:0][      R_W-1:0]          a4_ln_rest_r;
  logic        [      LANE_BINS-1:0]                         a4_dead_r;
  logic        [      LANE_BINS-1:0]                         a4_sat_r;
  logic        [      LANE_BINS-1:0]                         a4_elig_r;
  logic        [      LANE_BINS-1:0][      R_W-1:0]          a5_r_r;
  logic        [      LANE_BINS-1:0]                         a5_live_r;
  logic        [      LANE_BINS-1:0]                         a5_sat_r;
  logic        [      LANE_BINS-1:0]                         a5_elig_r;
  logic        [                1:0][DATA_BINS-1:0][R_W-1:0] zbuf_r;
  logic        [                1:0][    GRP_W-1:0]          grp_sum_r;
  logic        [                1:0]                         grp_ok_r;
  logic                                                      sat_r;
  logic        [          GRP_W-1:0]                         beat_sum;
  logic                                                      best4_found;
  logic        [            R_W-1:0]                         best4_val;
  logic        [         DATA_W-1:0]                         best4_idx;
  logic                                                      a6_found_r;
  logic        [            R_W-1:0]                         a6_val_r;
  logic        [         DATA_W-1:0]                         a6_idx_r;
  logic                                                      best_found_r;
  logic        [            R_W-1:0]                         best_val_r;
  logic        [         DATA_W-1:0]                         best_idx_r;
  logic                                                      best_found_nxt;
  logic        [            R_W-1:0]                         best_val_nxt;
  logic        [         DATA_W-1:0]                         best_idx_nxt;

  // Summary queue
  summary_t    [        CREDITS-1:0]                         fifo_r;
  logic        [         FIFO_W-1:0]                         fifo_wr_r;
  logic        [         FIFO_W-1:0]                         fifo_rd_r;
  logic        [        QUEUE_W-1:0]                         fifo_cnt_r;
  logic                                                      push;
  logic                                                      pop;
  summary_t                                                  push_data;

  // Stage B
  logic                                                      b_busy_r;
  logic        [$clog2(B_STEPS)-1:0]                         b_step_r;
  summary_t                                                  b_sum_r;
  logic                                                      b_end;
  logic                                                      b_reading;
  logic        [            R_W-1:0]                         amb_r;
  logic        [                4:0][      R_W-1:0]          win_r;
  logic        [                4:0][      R_W-1:0]          s_r;
  logic        [          DEN_W-1:0]                         den_r;
  logic signed [          NUM_W-1:0]                         num_r;
  logic        [            R_W-1:0]                         sp_r;
  logic        [            R_W+1:0]                         thr_r;
  logic        [                7:0]                         wflags_r;
  logic        [        WIDTH_W-1:0]                         width_r;
  logic        [          DIV_W-1:0]                         rem_r;
  logic        [          DIV_W-1:0]                         dsh_r;
  logic        [          QUO_W-1:0]                         quo_r;
  logic                                                      neg_r;
  logic signed [         WALK_W-1:0]                         wlo_r;
  logic signed [         WALK_W-1:0]                         whi_r;
  logic        [                7:0]                         frac_r;
  logic signed [         DIFF_W-1:0]                         wdiff_r;
  logic signed [         PROD_W-1:0]                         wprod_r;
  logic signed [        WALKC_W-1:0]                         walk_r;
  logic signed [          SUM_W-1:0]                         pre_r;
  logic        [                2:0]                         b_step_win;
  logic        [            R_W-1:0]                         amb_nxt;
  logic        [                4:0]                         walk_idx;
  logic signed [          SUM_W-1:0]                         off;
  logic        [          NUM_W-1:0]                         num_abs;
  logic                                                      res_valid_r;
  lane_res_t                                                 res_r;

  logic                                                      unused_ok;

  assign dead = i_cfg.holdoff - 6'd1;

  // Settings of other units
  assign unused_ok = ^{i_cfg.kc, i_cfg.period, i_cfg.line_count, i_cfg.seed, i_cfg.dither_en,
                       i_cfg.coinc_n, i_cfg.window, i_cfg.boxcar, i_cfg.cfar_k, i_cfg.min_sep};

  // Scheduler
  assign next_ptr = (ptr_r == LCH_W'(NCH - 1)) ? '0 : ptr_r + LCH_W'(1);
  assign half_free[0] = !pend_r[0] &&
      !(b_busy_r && !b_sum_r.inv && !b_sum_r.half && b_step_r < 4'(B_HANDOVER));
  assign half_free[1] = !pend_r[1] &&
      !(b_busy_r && !b_sum_r.inv && b_sum_r.half && b_step_r < 4'(B_HANDOVER));
  assign zone_ok = (inflight_r < QUEUE_W'(CREDITS)) &&
      (!info_r.zones.valid[zone_r] || half_free[half_r]);
  assign zone_start = run_r && (beat_r == '0) && zone_ok;
  assign issue = run_r && ((beat_r != '0) || zone_ok);
  assign zone_end = issue && (!info_r.zones.valid[zone_r] || (beat_r == BEAT_IDX_W'(BEATS - 1)));
  assign chan_end = zone_end && (zone_r == ZONE_W'(ZONES - 1));
  assign start = (!run_r || chan_end) && i_ready[run_r ? next_ptr : ptr_r] &&
      !served_r[run_r ? next_ptr : ptr_r];

  always_comb begin
    ptr_nxt  = ptr_r;
    run_nxt  = run_r;
    zone_nxt = zone_r;
    beat_nxt = beat_r;
    half_nxt = half_r;
    if (issue) begin
      beat_nxt = zone_end ? '0 : beat_r + BEAT_IDX_W'(1);
      if (zone_end && info_r.zones.valid[zone_r]) begin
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
      ptr_r    <= '0;
      run_r    <= 1'b0;
      zone_r   <= '0;
      beat_r   <= '0;
      half_r   <= 1'b0;
      served_r <= '0;
      info_r   <= '0;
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
        served_r[ptr_nxt] <= 1'b1;
        info_r            <= i_info[ptr_nxt];
      end
    end
  end

  // Gate and blanking check of the ambient groups
  assign zone_pos = POS_W'($signed(info_r.zones.base[zone_r]));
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
    tok_nxt.inv       = !info_r.zones.valid[zone_r];
    tok_nxt.chan_last = chan_end;
    tok_nxt.k         = beat_r;
    tok_nxt.lch       = ptr_r;
    tok_nxt.z         = zone_r;
    tok_nxt.half      = half_r;
    tok_nxt.parity    = info_r.parity;
    tok_nxt.guard     = info_r.guard_sum[zone_r];
    tok_nxt.base      = info_r.zones.base[zone_r];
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
      if (pop && !fifo_r[fifo_rd_r].inv) begin
        pend_r[fifo_r[fifo_rd_r].half] <= 1'b0;
      end
      if (zone_start && info_r.zones.valid[zone_r]) begin
        pend_r[half_r] <= 1'b1;
      end
      inflight_r <= inflight_r + QUEUE_W'(zone_start) - QUEUE_W'(res_valid_r);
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
    a2_ha_r <= i_rd_bins_a[tok_r[1].lch];
    a2_hb_r <= i_rd_bins_b[tok_r[1].lch];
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
  always_ff @(posedge i_clk) begin
    if (tok_r[5].valid && !tok_r[5].inv) begin
      for (int j = 0; j < LANE_BINS; j++) begin
        zbuf_r[tok_r[5].half][{tok_r[5].k, 2'(j)}] <= a5_r_r[j];
      end
    end
  end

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

  assign push = tok_r[6].valid && (tok_r[6].inv || tok_r[6].k == BEAT_IDX_W'(BEATS - 1));

  always_comb begin
    push_data         = '0;
    push_data.inv     = tok_r[6].inv;
    push_data.lch     = tok_r[6].lch;
    push_data.z       = tok_r[6].z;
    push_data.half    = tok_r[6].half;
    push_data.parity  = tok_r[6].parity;
    push_data.base    = tok_r[6].base;
    push_data.grp_ok  = grp_ok_r;
    push_data.grp_sum = grp_sum_r;
    push_data.sat     = sat_r;
    push_data.found   = best_found_nxt;
    push_data.peak    = best_idx_nxt;
  end

  // Summary queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_r  <= '0;
      fifo_rd_r  <= '0;
      fifo_cnt_r <= '0;
    end else begin
      if (push) begin
        fifo_wr_r <= (fifo_wr_r == FIFO_W'(CREDITS - 1)) ? '0 : fifo_wr_r + FIFO_W'(1);
      end
      if (pop) begin
        fifo_rd_r <= (fifo_rd_r == FIFO_W'(CREDITS - 1)) ? '0 : fifo_rd_r + FIFO_W'(1);
      end
      fifo_cnt_r <= fifo_cnt_r + QUEUE_W'(push) - QUEUE_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      fifo_r[fifo_wr_r] <= push_data;
    end
  end

  // Stage B sequencing
  assign b_end = b_busy_r && (b_sum_r.inv ? 1'b1 : (b_step_r == 4'(B_STEPS - 1)));
  assign pop = (fifo_cnt_r != '0) && (!b_busy_r || b_end);
  assign b_reading = b_busy_r && !b_sum_r.inv && (b_step_r <= 4'(B_LAST_READ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_busy_r <= 1'b0;
      b_step_r <= '0;
    end else if (pop) begin
      b_busy_r <= 1'b1;
      b_step_r <= '0;
    end else if (b_end) begin
      b_busy_r <= 1'b0;
    end else if (b_busy_r) begin
      b_step_r <= b_step_r + 4'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      b_sum_r <= fifo_r[fifo_rd_r];
    end
  end

  // B0: ambient and the window around the peak
  always_comb begin
    unique case (b_sum_r.grp_ok)
      2'b11:   amb_nxt = R_W'((b_sum_r.grp_sum[0] + b_sum_r.grp_sum[1]) >> 4);
      2'b01:   amb_nxt = R_W'(b_sum_r.grp_sum[0] >> 3);
      2'b10:   amb_nxt = R_W'(b_sum_r.grp_sum[1] >> 3);
      default: amb_nxt = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (b_busy_r && b_step_r == 4'd0) begin
      amb_r <= amb_nxt;
      for (int j = 0; j < 5; j++) begin
        win_r[j] <= zbuf_r[b_sum_r.half][DATA_W'(b_sum_r.peak+DATA_W'(j)-DATA_W'(2))];
      end
    end
  end

  // B1: ambient removed
  always_ff @(posedge i_clk) begin
    if (b_busy_r && b_step_r == 4'd1) begin
      for (int j = 0; j < 5; j++) begin
        s_r[j] <= (win_r[j] > amb_r) ? win_r[j] - amb_r : '0;
      end
    end
  end

  // B2: intensity and centroid numerator
  always_ff @(posedge i_clk) begin
    if (b_busy_r && b_step_r == 4'd2) begin
      den_r <= DEN_W'(s_r[0]) + DEN_W'(s_r[1]) + DEN_W'(s_r[2]) + DEN_W'(s_r[3]) + DEN_W'(s_r[4]);
      num_r <= NUM_W'({s_r[4], 1'b0}) + NUM_W'(s_r[3]) - NUM_W'(s_r[1]) - NUM_W'({s_r[0], 1'b0});
      sp_r  <= s_r[2];
      thr_r <= (R_W + 2)'(s_r[2]) + (R_W + 2)'({amb_r, 1'b0});
    end
  end

  // B3 to B11: width, eight bins a step
  assign b_step_win = 3'(b_step_r - 4'd3);

  always_ff @(posedge i_clk) begin
    if (b_busy_r && b_step_r >= 4'd3 && b_step_r <= 4'(B_LAST_READ)) begin
      for (int j = 0; j < 8; j++) begin
        if (zbuf_r[b_sum_r.half][{b_step_win, 3'(j)}] > amb_r) begin
          wflags_r[j] <= {1'b0, zbuf_r[b_sum_r.half][{b_step_win, 3'(j)}], 1'b0} >= thr_r;
        end else begin
          wflags_r[j] <= (sp_r == '0);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_busy_r && b_step_r == 4'd2) begin
      width_r <= '0;
    end else if (b_busy_r && b_step_r >= 4'd4 && b_step_r <= 4'(B_LAST_READ + 1)) begin
      width_r <= width_r + WIDTH_W'($countones(wflags_r));
    end
  end

  // B3 to B13: centroid division, one quotient bit a step
  assign num_abs = num_r[NUM_W-1] ? NUM_W'(-num_r) : NUM_W'(num_r);

  always_ff @(posedge i_clk) begin
    if (b_busy_r && b_step_r == 4'd3) begin
      neg_r <= num_r[NUM_W-1];
      rem_r <= DIV_W'(num_abs) << 8;
      dsh_r <= DIV_W'(den_r) << (QUO_W - 1);
      quo_r <= '0;
    end else if (b_busy_r && b_step_r >= 4'd4 && b_step_r < 4'd4 + 4'(QUO_W)) begin
      if (rem_r >= dsh_r) begin
        rem_r <= rem_r - dsh_r;
        quo_r <= {quo_r[QUO_W-2:0], 1'b1};
      end else begin
        quo_r <= {quo_r[QUO_W-2:0], 1'b0};
      end
      dsh_r <= dsh_r >> 1;
    end
  end

  // B3 to B7: walk interpolation and the range sum
  assign walk_idx = den_r[DEN_W-1:LN_FRAC];

  always_ff @(posedge i_clk) begin
    if (b_busy_r && b_step_r == 4'd3) begin
      wlo_r <= i_walk[walk_idx];
      if (walk_idx == 5'd31) begin
        whi_r  <= i_walk[WALK_ENTRIES-1];
        frac_r <= '0;
      end else begin
        whi_r  <= i_walk[walk_idx+5'd1];
        frac_r <= den_r[LN_FRAC-1:4];
      end
    end
    if (b_busy_r && b_step_r == 4'd4) begin
      wdiff_r <= DIFF_W'(whi_r) - DIFF_W'(wlo_r);
    end
    if (b_busy_r && b_step_r == 4'd5) begin
      wprod_r <= wdiff_r * $signed({1'b0, frac_r});
    end
    if (b_busy_r && b_step_r == 4'd6) begin
      walk_r <= WALKC_W'(wlo_r) + WALKC_W'(wprod_r >>> 8);
    end
    if (b_busy_r && b_step_r == 4'd7) begin
      pre_r <= SUM_W'((SUM_W'($signed(b_sum_r.base)) + SUM_W'(GUARD_BINS) + SUM_W'(b_sum_r.peak)) <<
                      RANGE_FRAC) + SUM_W'(walk_r) + SUM_W'($signed(i_cal[b_sum_r.lch]));
    end
  end

  // B14: result
  assign off = neg_r ? -SUM_W'(quo_r) : SUM_W'(quo_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= b_busy_r && (b_sum_r.inv || b_step_r == 4'(B_RESULT));
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_busy_r && (b_sum_r.inv || b_step_r == 4'(B_RESULT))) begin
      res_r           <= '0;
      res_r.chan      <= CH_W'(2 * b_sum_r.lch + LANE);
      res_r.echo      <= 2'(b_sum_r.z);
      res_r.parity    <= b_sum_r.parity;
      res_r.saturated <= !b_sum_r.inv && b_sum_r.sat;
      if (!b_sum_r.inv && b_sum_r.found && den_r != '0) begin
        res_r.valid     <= 1'b1;
        res_r.range     <= RANGE_W'(pre_r + off);
        res_r.intensity <= den_r;
        res_r.width     <= width_r;
        res_r.conf      <= sp_r[R_W-1:R_W-CONF_W];
      end
    end
  end

  assign o_res_valid = res_valid_r;
  assign o_res       = res_r;
  assign o_busy      = run_r || (inflight_r != '0);

  // Assertions
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> (fifo_cnt_r < QUEUE_W'(CREDITS)) || pop)
  else $error("zone summary queue overflow");

  a_half_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tok_r[5].valid && !tok_r[5].inv) |-> !(b_reading && b_sum_r.half == tok_r[5].half))
  else $error("zone buffer half written while stage B reads it");

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r <= QUEUE_W'(CREDITS))
  else $error("more zones in flight than credits");

  a_ready_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tok_r[0].valid || tok_r[1].valid) |-> i_ready[tok_r[0].valid ? tok_r[0].lch : tok_r[1].lch])
  else $error("channel released while the lane reads it");

  a_beat_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tok_r[0].valid && !tok_r[0].inv && tok_r[0].k != '0) |-> tok_r[1].valid)
  else $error("zone stream interrupted");

endmodule
