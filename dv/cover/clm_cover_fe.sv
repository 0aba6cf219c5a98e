// Cover points of the channel front end
module clm_cover_fe
  import clm_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_active,
    input logic                         i_start,
    input logic    [SUB_W-1:0]          i_shift,
    input logic    [SPADS-1:0][SUB-1:0] i_hit,
    input logic    [SPADS-1:0][SUB-1:0] i_hit_prev,
    input logic    [  SUB-1:0]          i_keep,
    input ch_cfg_t [ ROWS-1:0]          i_pix_cfg
);

  // A SPAD enabled in every row is enabled in the gate's row, whose mask
  // the front end keeps inside
  logic [SPADS-1:0] mask;

  always_comb begin
    mask = '1;
    for (int r = 0; r < ROWS; r++) mask &= i_pix_cfg[r].mask;
  end

  // Hits of the beat before and after blanking
  logic [SPADS-1:0][SUB-1:0] shifted;
  logic [SPADS-1:0][SUB-1:0] from_next;
  logic                      blanked_hit;
  logic                      moved_hit;

  always_comb begin
    blanked_hit = 1'b0;
    moved_hit   = 1'b0;
    for (int s = 0; s < SPADS; s++) begin
      shifted[s]   = SUB'({i_hit[s], i_hit_prev[s]} >> i_shift);
      from_next[s] = SUB'({i_hit[s], SUB'(0)} >> i_shift);
      if (mask[s]) begin
        blanked_hit = blanked_hit | (|(shifted[s] & ~i_keep));
        moved_hit   = moved_hit | (|(from_next[s] & i_keep));
      end
    end
  end

  covergroup cg_fe @(posedge i_clk);
    cp_shift: coverpoint i_shift iff (i_rst_n && i_start) {bins shift[] = {[0 : SUB - 1]};}
  endgroup

  cg_fe cg_fe_inst = new();

  c_t0_prev_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_active && (i_shift != '0) && moved_hit);

  c_blank_return :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_active && blanked_hit);

endmodule
