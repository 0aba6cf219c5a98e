// Cover points of the sequencer
module clm_cover_seq
  import clm_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_enable,
    input logic  i_apply,
    input logic  i_flash,
    input logic  i_credit_hold,
    input logic  i_mode_wait,
    input logic  i_settle_hold,
    input logic  i_rise,
    input logic  i_final_line,
    input logic  i_final_wait,
    input logic  i_final_fire,
    input shot_t i_shot
);

  logic flash_fire;

  assign flash_fire = i_rst_n && i_shot.fire && i_shot.phase.flash && i_shot.phase.last;

  covergroup cg_seq @(posedge i_clk);
    cp_last_coarse: coverpoint i_shot.phase.row iff (flash_fire && i_shot.phase.coarse) {
      bins row[] = {[0 : ROWS - 1]};
    }
    cp_last_fine: coverpoint i_shot.phase.row iff (flash_fire && !i_shot.phase.coarse) {
      bins row[] = {[0 : ROWS - 1]};
    }
  endgroup

  cg_seq cg_seq_inst = new();

  c_credit_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_credit_hold && !i_flash);

  c_credit_hold_flash :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_credit_hold && i_flash);

  c_apply_running :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_apply && i_enable);

  c_mode_change_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_mode_wait);

  c_settle_hold_flash :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_settle_hold && i_flash);

  c_settle_hold_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_settle_hold && !i_flash);

  // EN rises in the last line of a counted run
  c_restart_last_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rise && i_final_line);

  c_restart_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rise && i_final_wait);

  c_restart_fire :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rise && i_final_fire);

endmodule
