// Stage B of a ranging lane
//
// Zone summaries from stage A wait in a small queue, and the rates of each
// valid zone sit in one half of a double zone buffer. We take one zone every
// 16 cycles and range it from its half: ambient, the five-bin window around
// the peak, intensity, width, a bit-serial centroid division and the walk and
// calibration sum. An invalid zone leaves as an empty result in one cycle.
module clm_rng_stage_b
  import clm_pkg::*;
  import clm_rng_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned NCH  = 1
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  walk_t                                           i_walk,
    input  logic      [       NCH-1:0][ROWS-1:0][CAL_W-1:0] i_cal,
    input  logic                                            i_rate_we,
    input  logic                                            i_rate_half,
    input  logic      [BEAT_IDX_W-1:0]                      i_rate_beat,
    input  logic      [ LANE_BINS-1:0][ R_W-1:0]            i_rates,
    input  logic                                            i_push,
    input  summary_t                                        i_summary,
    output logic      [           1:0]                      o_held,
    output logic                                            o_taken,
    output logic                                            o_taken_half,
    output logic                                            o_res_valid,
    output lane_res_t                                       o_res
);

  localparam int unsigned FIFO_W = $clog2(CREDITS);
  localparam int unsigned FIFO_SLOTS = 2 ** FIFO_W;
  localparam int unsigned SLOTS = 2 ** LCH_W;
  localparam int unsigned ROW_SLOTS = 2 ** ROW_W;
  localparam int unsigned DEN_W = INTENSITY_W;
  localparam int unsigned NUM_W = 19;
  localparam int unsigned DIV_W = DEN_W + 10;
  localparam int unsigned QUO_W = 10;
  localparam int unsigned DIFF_W = WALK_W + 1;
  localparam int unsigned PROD_W = DIFF_W + 9;
  localparam int unsigned WALKC_W = WALK_W + 2;
  localparam int unsigned SUM_W = RANGE_W + 2;
  // Stage B reads its half up to step 10, and stage A writes a zone's first
  // bins five cycles after issuing it, so a zone may take over the half that
  // stage B is reading once B has reached this step.
  localparam int unsigned B_HANDOVER = 7;
  localparam int unsigned B_LAST_READ = 10;
  localparam int unsigned B_RESULT = 14;
  localparam int unsigned B_STEPS = 16;

  // Zone buffer
  logic        [                1:0][DATA_BINS-1:0][  R_W-1:0] zbuf_r;

  // Summary queue
  summary_t    [        CREDITS-1:0]                           fifo_r;
  summary_t    [     FIFO_SLOTS-1:0]                           fifo_all;
  summary_t                                                    fifo_head;
  logic        [         FIFO_W-1:0]                           fifo_wr_r;
  logic        [         FIFO_W-1:0]                           fifo_rd_r;
  logic        [        QUEUE_W-1:0]                           fifo_cnt_r;
  logic                                                        pop;

  // Ranging steps
  logic        [          SLOTS-1:0][ROW_SLOTS-1:0][CAL_W-1:0] cal_all;
  logic                                                        b_busy_r;
  logic        [$clog2(B_STEPS)-1:0]                           b_step_r;
  summary_t                                                    b_sum_r;
  logic                                                        b_end;
  logic                                                        b_reading;
  logic        [            R_W-1:0]                           amb_r;
  logic        [                4:0][      R_W-1:0]            win_r;
  logic        [                4:0][      R_W-1:0]            s_r;
  logic        [          DEN_W-1:0]                           den_r;
  logic signed [          NUM_W-1:0]                           num_r;
  logic        [            R_W-1:0]                           sp_r;
  logic        [            R_W+1:0]                           thr_r;
  logic        [                7:0]                           wflags_r;
  logic        [        WIDTH_W-1:0]                           width_r;
  logic        [          DIV_W-1:0]                           rem_r;
  logic        [          DIV_W-1:0]                           dsh_r;
  logic        [          QUO_W-1:0]                           quo_r;
  logic                                                        neg_r;
  logic signed [         WALK_W-1:0]                           wlo_r;
  logic signed [         WALK_W-1:0]                           whi_r;
  logic        [                7:0]                           frac_r;
  logic signed [         DIFF_W-1:0]                           wdiff_r;
  logic signed [         PROD_W-1:0]                           wprod_r;
  logic signed [        WALKC_W-1:0]                           walk_r;
  logic signed [          SUM_W-1:0]                           pre_r;
  logic        [                2:0]                           b_step_win;
  logic        [            R_W-1:0]                           amb_nxt;
  logic        [                4:0]                           walk_idx;
  logic signed [          SUM_W-1:0]                           off;
  logic        [          NUM_W-1:0]                           num_abs;
  logic                                                        res_valid_r;
  lane_res_t                                                   res_r;

  // Zone buffer writes from stage A
  always_ff @(posedge i_clk) begin
    if (i_rate_we) begin
      for (int j = 0; j < LANE_BINS; j++) begin
        zbuf_r[i_rate_half][{i_rate_beat, 2'(j)}] <= i_rates[j];
      end
    end
  end

  // Summary queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_r  <= '0;
      fifo_rd_r  <= '0;
      fifo_cnt_r <= '0;
    end else begin
      if (i_push) begin
        fifo_wr_r <= (fifo_wr_r == FIFO_W'(CREDITS - 1)) ? '0 : fifo_wr_r + FIFO_W'(1);
      end
      if (pop) begin
        fifo_rd_r <= (fifo_rd_r == FIFO_W'(CREDITS - 1)) ? '0 : fifo_rd_r + FIFO_W'(1);
      end
      fifo_cnt_r <= fifo_cnt_r + QUEUE_W'(i_push) - QUEUE_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      fifo_r[fifo_wr_r] <= i_summary;
    end
  end

  // The read pointer wraps before the end, and the padding keeps its unused
  // codes inside the array.
  assign fifo_all     = $bits(fifo_all)'(fifo_r);
  assign fifo_head    = fifo_all[fifo_rd_r];

  // Returns to stage A
  assign o_taken      = pop && !fifo_head.inv;
  assign o_taken_half = fifo_head.half;
  assign o_held[0]    = b_busy_r && !b_sum_r.inv && !b_sum_r.half && b_step_r < 4'(B_HANDOVER);
  assign o_held[1]    = b_busy_r && !b_sum_r.inv && b_sum_r.half && b_step_r < 4'(B_HANDOVER);

  // Step sequencing
  assign b_end        = b_busy_r && (b_sum_r.inv ? 1'b1 : (b_step_r == 4'(B_STEPS - 1)));
  assign pop          = (fifo_cnt_r != '0) && (!b_busy_r || b_end);
  assign b_reading    = b_busy_r && !b_sum_r.inv && (b_step_r <= 4'(B_LAST_READ));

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
      b_sum_r <= fifo_head;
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
  // Rows padded to the width of the row field
  always_comb begin
    cal_all = '0;
    for (int c = 0; c < NCH; c++) begin
      for (int r = 0; r < ROWS; r++) begin
        cal_all[c][r] = i_cal[c][r];
      end
    end
  end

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
                      RANGE_FRAC) + SUM_W'(walk_r) +
          SUM_W'($signed(cal_all[b_sum_r.lch][b_sum_r.row]));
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
      res_r.flash     <= b_sum_r.flash;
      res_r.row       <= b_sum_r.row;
      res_r.chan      <= CH_W'(2 * b_sum_r.lch + LANE);
      res_r.echo      <= 2'(b_sum_r.z);
      res_r.parity    <= b_sum_r.parity;
      res_r.saturated <= !b_sum_r.inv && b_sum_r.sat;
      if (!b_sum_r.inv && b_sum_r.found && den_r != '0) begin
        res_r.valid     <= 1'b1;
        res_r.range     <= RANGE_W'(pre_r + off);
        res_r.intensity <= den_r;
        res_r.width     <= width_r;
        res_r.conf      <= sp_r[R_W-2:R_W-1-CONF_W];
      end
    end
  end

  assign o_res_valid = res_valid_r;
  assign o_res       = res_r;

  // Assertions
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> (fifo_cnt_r < QUEUE_W'(CREDITS)) || pop)
  else $error("zone summary queue overflow");

  // The peak rate is at most LN[255] + LN2, so its top bit is clear and the
  // confidence is the rate over 256, below 128
  a_conf_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_busy_r && !b_sum_r.inv && b_step_r == 4'(B_RESULT) |-> !sp_r[R_W-1])
  else $error("peak rate of %0d above the confidence range", sp_r);

  a_half_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rate_we |-> !(b_reading && b_sum_r.half == i_rate_half))
  else $error("zone buffer half written while stage B reads it");

endmodule
