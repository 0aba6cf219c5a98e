// Staging copies of the blooming settings in BLOOM and BLOOM_SRC. The
// clamped fields go to clm_regs_settings, which loads them into the active
// settings at the apply, and each staging word takes its clamped value back
// in the same cycle.
module clm_regs_bloom
  import clm_pkg::*;
  import clm_regs_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_port_rst_n,
    input  logic                    i_write,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic                    i_apply,
    output logic [  APB_DATA_W-1:0] o_stg_bloom,
    output logic [  APB_DATA_W-1:0] o_stg_bloom_src,
    output logic [   BL_MODE_W-1:0] o_mode,
    output logic [ BL_RADIUS_W-1:0] o_radius,
    output logic [  BL_SHIFT_W-1:0] o_shift,
    output logic [    BL_TOL_W-1:0] o_tol,
    output logic [ INTENSITY_W-1:0] o_src_min
);

  // Defined bits
  localparam word_t BLOOM_BITS = 32'h00FF_0F33;
  localparam word_t BLOOM_SRC_BITS = 32'h0001_FFFF;

  localparam word_t RST_BLOOM = {
    8'd0, RST_BL_TOL, 4'd0, RST_BL_SHIFT, 2'd0, RST_BL_RADIUS, 2'd0, RST_BL_MODE
  };
  localparam word_t RST_BLOOM_SRC = word_t'(RST_BL_SRC_MIN);

  // Clamping at the apply, BL_TOL takes any value
  function automatic word_t clamp_bloom(word_t value);
    word_t result;
    result        = '0;
    result[1:0]   = BL_MODE_W'(limit(16'(value[1:0]), 16'd0, 16'd2));
    result[5:4]   = BL_RADIUS_W'(limit(16'(value[5:4]), 16'd1, 16'(BL_RADIUS_MAX)));
    result[11:8]  = BL_SHIFT_W'(limit(16'(value[11:8]), 16'd1, 16'(BL_SHIFT_MAX)));
    result[23:16] = value[23:16];
    return result;
  endfunction

  word_t stg_bloom_r;
  word_t stg_bloom_src_r;
  word_t act_bloom;
  word_t act_bloom_src;

  assign act_bloom     = clamp_bloom(stg_bloom_r);
  assign act_bloom_src = stg_bloom_src_r & BLOOM_SRC_BITS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stg_bloom_r     <= RST_BLOOM;
      stg_bloom_src_r <= RST_BLOOM_SRC;
    end else begin
      stg_bloom_r <= staged(
          stg_bloom_r,
          act_bloom,
          i_apply,
          i_write && (i_paddr == REG_BLOOM),
          i_pwdata,
          i_pstrb,
          BLOOM_BITS
      );
      stg_bloom_src_r <= staged(
          stg_bloom_src_r,
          act_bloom_src,
          i_apply,
          i_write && (i_paddr == REG_BLOOM_SRC),
          i_pwdata,
          i_pstrb,
          BLOOM_SRC_BITS
      );
    end
  end

  assign o_stg_bloom     = stg_bloom_r;
  assign o_stg_bloom_src = stg_bloom_src_r;
  assign o_mode          = act_bloom[1:0];
  assign o_radius        = act_bloom[5:4];
  assign o_shift         = act_bloom[11:8];
  assign o_tol           = act_bloom[23:16];
  assign o_src_min       = act_bloom_src[INTENSITY_W-1:0];

  // Assertions
  a_bloom_bits :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      (stg_bloom_r & ~BLOOM_BITS) == '0 && (stg_bloom_src_r & ~BLOOM_SRC_BITS) == '0);
  a_bloom_clamped :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      act_bloom[1:0] <= 2'd2 && act_bloom[5:4] != '0 && act_bloom[5:4] <= 2'(BL_RADIUS_MAX)
      && act_bloom[11:8] != '0 && act_bloom[11:8] <= 4'(BL_SHIFT_MAX));

endmodule
