// Cover points of flash mode, from the top-level testbench
module clm_cover_flash
  import clm_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_change_pending,
    input logic             i_tvalid,
    input logic             i_held,
    input logic             i_fire,
    input logic             i_flash,
    input logic [ROW_W-1:0] i_row,
    input logic             i_last_coarse,
    input logic             i_last_fine,
    input logic             i_fm3
);

  covergroup cg_flash @(posedge i_clk);
    cp_last_coarse: coverpoint i_row iff (i_rst_n && i_fire && i_flash && i_last_coarse) {
      bins row[] = {[0 : ROWS - 1]};
    }
    cp_last_fine: coverpoint i_row iff (i_rst_n && i_fire && i_flash && i_last_fine) {
      bins row[] = {[0 : ROWS - 1]};
    }
  endgroup

  cg_flash cg_flash_inst = new();

  c_change_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_change_pending && i_tvalid);

  c_settle_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_held);

  c_fm3_pattern :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fire && i_fm3);

endmodule
