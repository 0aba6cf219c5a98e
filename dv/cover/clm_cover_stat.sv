// Cover points of the statistics unit
module clm_cover_stat
  import clm_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_line_written,
    input logic [STAT_PERIOD_W-1:0] i_period,
    input logic [STAT_PERIOD_W-1:0] i_lines,
    input logic                     i_period_done,
    input logic                     i_restart,
    input logic [       NUM_CH-1:0] i_alarm_noret,
    input logic [       NUM_CH-1:0] i_alarm_sat,
    input logic [       NUM_CH-1:0] i_alarm_clr_noret,
    input logic [       NUM_CH-1:0] i_alarm_clr_sat
);

  logic [NUM_CH-1:0] noret_prev_r;
  logic [NUM_CH-1:0] sat_prev_r;

  always_ff @(posedge i_clk) begin
    noret_prev_r <= i_alarm_noret;
    sat_prev_r   <= i_alarm_sat;
  end

  c_period_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_period_done);

  c_noret_alarm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_alarm_noret & ~noret_prev_r) != '0);

  c_sat_alarm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_alarm_sat & ~sat_prev_r) != '0);

  c_alarm_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_alarm_clr_noret & i_alarm_noret) | (i_alarm_clr_sat & i_alarm_sat)) != '0);

  c_restart_mid_period :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_restart && (i_lines != '0));

  c_period_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_line_written && (i_period == '0));

endmodule
