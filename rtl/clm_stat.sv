// Line and period statistics of every channel
//
// Singles and accepts are gathered in one line count per channel and line
// parity, over every row of a flash line, and the lane results give each
// line its pixels with no return and its saturated echoes. A written line is folded into the period counts one
// cycle later, the low part with its carry first and the high part in the
// cycle after, and a line that completes the period is copied to the
// snapshots in that second cycle. A restart follows the same two-cycle path,
// so the period counts are cleared exactly before a line written after it
// folds, and a line written before it still gives its snapshot.
module clm_stat
  import clm_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  stat_cnt_t  [       NUM_CH-1:0]            i_cnt,
    input  logic       [       NUM_CH-1:0]            i_zone_load,
    input  logic       [       NUM_CH-1:0][AMB_W-1:0] i_ambient,
    input  logic       [        LANES-1:0]            i_res_valid,
    input  lane_res_t  [        LANES-1:0]            i_res,
    input  logic                                      i_line_written,
    input  logic       [STAT_PERIOD_W-1:0]            i_period,
    input  logic                                      i_restart,
    input  stat_thr_t  [       NUM_CH-1:0]            i_thr,
    input  logic       [       NUM_CH-1:0]            i_alarm_clr_noret,
    input  logic       [       NUM_CH-1:0]            i_alarm_clr_sat,
    output stat_snap_t [       NUM_CH-1:0]            o_snap,
    output logic       [       NUM_CH-1:0][AMB_W-1:0] o_ambient,
    output logic       [       NUM_CH-1:0]            o_alarm_noret,
    output logic       [       NUM_CH-1:0]            o_alarm_sat,
    output logic       [ STAT_COUNT_W-1:0]            o_periods,
    output logic                                      o_irq_event
);

  // One line holds at most 510 shots of 768 beats per row, with up to 128
  // singles and one accept per beat
  localparam int unsigned LINE_SINGLES_W = 26 + ROW_BITS;
  localparam int unsigned LINE_ACCEPTS_W = 19 + ROW_BITS;
  localparam int unsigned LINE_SAT_W = (ROWS * ZONES > 3) ? $clog2(ROWS * ZONES + 1) : 2;
  localparam int unsigned LINE_NORET_W = ROW_W + 1;
  localparam int unsigned ROW_SLOTS = 2 ** ROW_W;
  localparam int unsigned SINGLES_HI_W = STAT_SINGLES_W - LINE_SINGLES_W;
  localparam int unsigned ACCEPTS_HI_W = STAT_ACCEPTS_W - LINE_ACCEPTS_W;

  // Input registers
  stat_cnt_t [NUM_CH-1:0]            cnt_r;
  logic      [ LANES-1:0]            res_valid_r;
  logic      [ LANES-1:0][ CH_W-1:0] res_chan_r;
  logic      [ LANES-1:0][ROW_W-1:0] res_row_r;
  logic      [ LANES-1:0]            res_parity_r;
  logic      [ LANES-1:0]            res_echo_r;
  logic      [ LANES-1:0]            res_sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r       <= '0;
      res_valid_r <= '0;
    end else begin
      cnt_r       <= i_cnt;
      res_valid_r <= i_res_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      res_chan_r[lane]   <= i_res[lane].chan;
      res_row_r[lane]    <= i_res[lane].row;
      res_parity_r[lane] <= i_res[lane].parity;
      res_echo_r[lane]   <= i_res[lane].valid;
      res_sat_r[lane]    <= i_res[lane].saturated;
    end
  end

  // Line end, period position and restart
  // A line written in the cycle of a restart is judged against the old
  // period. It gives its snapshot if it completes that period and is
  // dropped with the rest of the period otherwise.
  logic                     line_parity_r;
  logic [STAT_PERIOD_W-1:0] lines_r;
  logic [  STAT_PERIOD_W:0] lines_inc;
  logic                     period_on;
  logic                     period_done;
  logic                     line_counted;

  assign lines_inc    = {1'b0, lines_r} + 1'b1;
  assign period_on    = (i_period != '0);
  assign period_done  = i_line_written && period_on && (lines_inc >= {1'b0, i_period});
  assign line_counted = i_line_written && period_on && (period_done || !i_restart);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_parity_r <= 1'b0;
      lines_r       <= '0;
    end else begin
      if (i_line_written) begin
        line_parity_r <= ~line_parity_r;
      end
      if (i_restart || period_done || !period_on) begin
        lines_r <= '0;
      end else if (line_counted) begin
        lines_r <= lines_inc[STAT_PERIOD_W-1:0];
      end
    end
  end

  // Fold and snapshot steps
  logic fold_end_r;
  logic fold_parity_r;
  logic fold_r;
  logic fold_done_r;
  logic restart_r;
  logic snap_r;
  logic restart_snap_r;
  logic period_zero;
  // The clear and the fold select of each line parity, decoded a cycle
  // early, so that only a register drives their wide fan-out
  logic [1:0] clear_r;
  logic [1:0] fold_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_end_r     <= 1'b0;
      fold_parity_r  <= 1'b0;
      fold_r         <= 1'b0;
      fold_done_r    <= 1'b0;
      restart_r      <= 1'b0;
      snap_r         <= 1'b0;
      restart_snap_r <= 1'b0;
      clear_r        <= '0;
      fold_sel_r     <= '0;
    end else begin
      fold_end_r     <= i_line_written;
      fold_parity_r  <= line_parity_r;
      fold_r         <= line_counted;
      fold_done_r    <= period_done;
      restart_r      <= i_restart;
      snap_r         <= fold_done_r;
      restart_snap_r <= restart_r;
      for (int parity = 0; parity < 2; parity++) begin
        clear_r[parity]    <= i_line_written && (line_parity_r == parity[0]);
        fold_sel_r[parity] <= line_counted && (line_parity_r == parity[0]);
      end
    end
  end

  // The period counts restart in the cycle of the snapshot or of the
  // delayed restart, and a line folding in that cycle starts from zero
  assign period_zero = snap_r || restart_snap_r;

  // Line counts
  logic [NUM_CH-1:0][1:0][LINE_SINGLES_W-1:0] line_singles_r;
  logic [NUM_CH-1:0][1:0][LINE_ACCEPTS_W-1:0] line_accepts_r;
  logic [NUM_CH-1:0][1:0][     ROW_SLOTS-1:0] line_seen_r;
  logic [NUM_CH-1:0][1:0][     ROW_SLOTS-1:0] line_echo_r;
  logic [NUM_CH-1:0][1:0][    LINE_SAT_W-1:0] line_sat_r;

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int parity = 0; parity < 2; parity++) begin
        logic                      take;
        logic                      clear;
        logic [     ROW_SLOTS-1:0] seen;
        logic [     ROW_SLOTS-1:0] echo;
        logic [    LINE_SAT_W-1:0] sat;
        logic [LINE_SINGLES_W-1:0] singles;
        logic [LINE_ACCEPTS_W-1:0] accepts;

        take  = cnt_r[ch].valid && (cnt_r[ch].parity == parity[0]);
        clear = clear_r[parity];

        seen  = '0;
        echo  = '0;
        sat   = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (res_valid_r[lane] && (32'(res_chan_r[lane]) == ch) && (res_parity_r[lane] == parity[0])) begin
            seen[res_row_r[lane]] = 1'b1;
            echo[res_row_r[lane]] = echo[res_row_r[lane]] | res_echo_r[lane];
            sat = sat + LINE_SAT_W'(res_sat_r[lane]);
          end
        end

        singles = clear ? '0 : line_singles_r[ch][parity];
        accepts = clear ? '0 : line_accepts_r[ch][parity];
        if (take) begin
          singles = singles + LINE_SINGLES_W'(cnt_r[ch].singles);
          accepts = accepts + LINE_ACCEPTS_W'(cnt_r[ch].accept);
        end

        if (!i_rst_n) begin
          line_singles_r[ch][parity] <= '0;
          line_accepts_r[ch][parity] <= '0;
          line_seen_r[ch][parity]    <= '0;
          line_echo_r[ch][parity]    <= '0;
          line_sat_r[ch][parity]     <= '0;
        end else begin
          line_singles_r[ch][parity] <= singles;
          line_accepts_r[ch][parity] <= accepts;
          line_seen_r[ch][parity]    <= (clear ? '0 : line_seen_r[ch][parity]) | seen;
          line_echo_r[ch][parity]    <= (clear ? '0 : line_echo_r[ch][parity]) | echo;
          line_sat_r[ch][parity]     <= (clear ? '0 : line_sat_r[ch][parity]) + sat;
        end
      end
    end
  end

  // Period counts, snapshots and alarms
  logic       [NUM_CH-1:0][LINE_SINGLES_W-1:0] singles_lo_r;
  logic       [NUM_CH-1:0][  SINGLES_HI_W-1:0] singles_hi_r;
  logic       [NUM_CH-1:0]                     singles_carry_r;
  logic       [NUM_CH-1:0][LINE_ACCEPTS_W-1:0] accepts_lo_r;
  logic       [NUM_CH-1:0][  ACCEPTS_HI_W-1:0] accepts_hi_r;
  logic       [NUM_CH-1:0]                     accepts_carry_r;
  logic       [NUM_CH-1:0][  STAT_NORET_W-1:0] noret_r;
  logic       [NUM_CH-1:0][    STAT_SAT_W-1:0] sat_r;
  logic       [NUM_CH-1:0]                     cross_noret_r;
  logic       [NUM_CH-1:0]                     cross_sat_r;
  stat_snap_t [NUM_CH-1:0]                     snap_data_r;
  logic       [NUM_CH-1:0]                     alarm_noret_r;
  logic       [NUM_CH-1:0]                     alarm_sat_r;

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      logic [  LINE_SINGLES_W:0] singles_sum;
      logic [  LINE_ACCEPTS_W:0] accepts_sum;
      logic [  SINGLES_HI_W-1:0] singles_hi;
      logic [  ACCEPTS_HI_W-1:0] accepts_hi;
      logic [  STAT_NORET_W-1:0] noret_base;
      logic [  STAT_NORET_W-1:0] noret_sum;
      logic [    STAT_SAT_W-1:0] sat_base;
      logic [    STAT_SAT_W-1:0] sat_sum;
      logic [LINE_SINGLES_W-1:0] line_singles;
      logic [LINE_ACCEPTS_W-1:0] line_accepts;
      logic [  LINE_NORET_W-1:0] line_noret;
      logic [  LINE_NORET_W-1:0] noret_rows;
      logic [    LINE_SAT_W-1:0] line_sat;
      logic [LINE_SINGLES_W-1:0] fold_singles;
      logic [LINE_ACCEPTS_W-1:0] fold_accepts;
      logic [    LINE_SAT_W-1:0] fold_sat;

      // Pixels of the line with results but no valid echo, and the counts
      // of the folding line, zero outside a fold (at most one select is set)
      noret_rows = '0;
      fold_singles = '0;
      fold_accepts = '0;
      fold_sat = '0;
      for (int parity = 0; parity < 2; parity++) begin
        for (int r = 0; r < ROWS; r++) begin
          noret_rows = noret_rows + LINE_NORET_W'(fold_sel_r[parity] &&
              line_seen_r[ch][parity][r] && !line_echo_r[ch][parity][r]);
        end
        if (fold_sel_r[parity]) begin
          fold_singles = fold_singles | line_singles_r[ch][parity];
          fold_accepts = fold_accepts | line_accepts_r[ch][parity];
          fold_sat     = fold_sat | line_sat_r[ch][parity];
        end
      end

      line_singles = fold_singles;
      line_accepts = fold_accepts;
      line_noret   = noret_rows;
      line_sat     = fold_sat;

      singles_sum  = {1'b0, period_zero ? '0 : singles_lo_r[ch]} + {1'b0, line_singles};
      accepts_sum  = {1'b0, period_zero ? '0 : accepts_lo_r[ch]} + {1'b0, line_accepts};
      singles_hi   = singles_hi_r[ch] + SINGLES_HI_W'(singles_carry_r[ch]);
      accepts_hi   = accepts_hi_r[ch] + ACCEPTS_HI_W'(accepts_carry_r[ch]);
      noret_base   = period_zero ? '0 : noret_r[ch];
      sat_base     = period_zero ? '0 : sat_r[ch];
      noret_sum    = noret_base + STAT_NORET_W'(line_noret);
      sat_sum      = sat_base + STAT_SAT_W'(line_sat);

      if (!i_rst_n) begin
        singles_lo_r[ch]    <= '0;
        singles_hi_r[ch]    <= '0;
        singles_carry_r[ch] <= 1'b0;
        accepts_lo_r[ch]    <= '0;
        accepts_hi_r[ch]    <= '0;
        accepts_carry_r[ch] <= 1'b0;
        noret_r[ch]         <= '0;
        sat_r[ch]           <= '0;
        cross_noret_r[ch]   <= 1'b0;
        cross_sat_r[ch]     <= 1'b0;
        snap_data_r[ch]     <= '0;
        alarm_noret_r[ch]   <= 1'b0;
        alarm_sat_r[ch]     <= 1'b0;
      end else begin
        singles_lo_r[ch] <= singles_sum[LINE_SINGLES_W-1:0];
        singles_carry_r[ch] <= singles_sum[LINE_SINGLES_W];
        singles_hi_r[ch] <= period_zero ? '0 : singles_hi;
        accepts_lo_r[ch] <= accepts_sum[LINE_ACCEPTS_W-1:0];
        accepts_carry_r[ch] <= accepts_sum[LINE_ACCEPTS_W];
        accepts_hi_r[ch] <= period_zero ? '0 : accepts_hi;
        noret_r[ch] <= noret_sum;
        sat_r[ch] <= sat_sum;

        cross_noret_r[ch] <= fold_r && (i_thr[ch].noret != '0) &&
            (noret_base < STAT_NORET_W'(i_thr[ch].noret)) &&
            (noret_sum >= STAT_NORET_W'(i_thr[ch].noret));
        cross_sat_r[ch] <= fold_r && (i_thr[ch].sat != '0) &&
            (sat_base < STAT_SAT_W'(i_thr[ch].sat)) && (sat_sum >= STAT_SAT_W'(i_thr[ch].sat));

        if (snap_r) begin
          snap_data_r[ch].singles <= {singles_hi, singles_lo_r[ch]};
          snap_data_r[ch].accepts <= {accepts_hi, accepts_lo_r[ch]};
          snap_data_r[ch].noret   <= noret_r[ch];
          snap_data_r[ch].sat     <= sat_r[ch];
        end

        // A new alarm wins over a clear in the same cycle
        alarm_noret_r[ch] <= (alarm_noret_r[ch] && !i_alarm_clr_noret[ch]) || cross_noret_r[ch];
        alarm_sat_r[ch]   <= (alarm_sat_r[ch] && !i_alarm_clr_sat[ch]) || cross_sat_r[ch];
      end
    end
  end

  // Completed periods and the interrupt event
  logic [STAT_COUNT_W-1:0] periods_r;
  logic                    irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      periods_r <= '0;
      irq_r     <= 1'b0;
    end else begin
      if (snap_r) begin
        periods_r <= periods_r + 1'b1;
      end
      irq_r <= snap_r || (|cross_noret_r) || (|cross_sat_r);
    end
  end

  // Latest ambient of each channel
  logic [NUM_CH-1:0][AMB_W-1:0] ambient_r;

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!i_rst_n) begin
        ambient_r[ch] <= '0;
      end else if (i_zone_load[ch]) begin
        ambient_r[ch] <= i_ambient[ch];
      end
    end
  end

  assign o_snap        = snap_data_r;
  assign o_ambient     = ambient_r;
  assign o_alarm_noret = alarm_noret_r;
  assign o_alarm_sat   = alarm_sat_r;
  assign o_periods     = periods_r;
  assign o_irq_event   = irq_r;

  // Lane result fields that statistics do not use
  logic unused_ok;
  assign unused_ok = ^{i_res[0].flash, i_res[LANES-1].flash, i_res[0].echo, i_res[0].range, i_res[0].intensity, i_res[0].width, i_res[0].conf,
                       i_res[LANES-1].echo, i_res[LANES-1].range, i_res[LANES-1].intensity,
                       i_res[LANES-1].width, i_res[LANES-1].conf};

  // Assertions
`ifndef SYNTHESIS
  logic last_res_parity_r;
  logic res_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_seen_r <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_res_valid[lane]) begin
          res_seen_r        <= 1'b1;
          last_res_parity_r <= i_res[lane].parity;
        end
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch_sva
    a_fold_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fold_end_r && cnt_r[ch].valid |-> cnt_r[ch].parity != fold_parity_r)
    else $error("clm_stat: channel %0d counts into the line being folded", ch);

    a_alarm_noret_thr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alarm_noret[ch] && !$past(
        o_alarm_noret[ch]
    ) |-> $past(
        i_thr[ch].noret, 2
    ) != '0)
    else $error("clm_stat: NORET alarm of channel %0d with a zero threshold", ch);

    a_alarm_sat_thr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alarm_sat[ch] && !$past(
        o_alarm_sat[ch]
    ) |-> $past(
        i_thr[ch].sat, 2
    ) != '0)
    else $error("clm_stat: SAT alarm of channel %0d with a zero threshold", ch);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_sva
    a_fold_no_result :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fold_end_r && res_valid_r[lane] |-> res_parity_r[lane] != fold_parity_r)
    else $error("clm_stat: lane %0d result for the line being folded", lane);
  end

  for (genvar parity = 0; parity < 2; parity++) begin : g_parity_sva
    a_early_decode :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (clear_r[parity] == (fold_end_r && (fold_parity_r == parity[0]))) &&
        (fold_sel_r[parity] == (fold_r && (fold_parity_r == parity[0]))))
    else $error("clm_stat: early clear or fold select of parity %0d wrong", parity);
  end

  a_line_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_written && res_seen_r |-> last_res_parity_r == line_parity_r)
  else $error("clm_stat: line written out of parity order");

  a_snap_with_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_snap != $past(
      o_snap
  ) |-> o_irq_event && o_periods == $past(
      o_periods
  ) + 1'b1)
  else $error("clm_stat: snapshot changed without a period end");

  a_periods_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_periods != $past(
      o_periods
  ) |-> o_periods == $past(
      o_periods
  ) + 1'b1)
  else $error("clm_stat: PERIODS moved by more than one");
`endif

endmodule
