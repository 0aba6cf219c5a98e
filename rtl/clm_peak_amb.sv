// Ambient level and detection threshold of one channel
//
// Word sums come straight from the final coarse-shot tap into an insertion
// list of the 2 * ZONES largest and a running remainder of the sums that the
// list does not hold, which is the trimmed total. After the last word we
// scale it by the reciprocal in two steps (two half products, then their
// sum) and by the boxcar length, and finish with a bit-serial square root
// and the threshold in two steps (its product, then its sum).
module clm_peak_amb
  import clm_pkg::*;
  import clm_peak_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  cfg_t                 i_cfg,
    input  logic                 i_tap_valid,
    input  logic [CH_ADDR_W-1:0] i_tap_addr,
    input  logic [   WORD_W-1:0] i_tap_data,
    output logic                 o_thr_load,
    output logic [    THR_W-1:0] o_thr,
    output logic [    AMB_W-1:0] o_ambient
);

  localparam int unsigned TOP = 2 * ZONES;
  localparam int unsigned ROOT_STEPS = THR_W / 2;
  localparam int unsigned PROD_W = TOTAL_W + AMB_SHIFT;
  localparam int unsigned RECIP_W = $clog2(AMB_RECIP + 1);
  localparam int unsigned REM_LO_W = TOTAL_W / 2;
  localparam int unsigned REM_HI_W = TOTAL_W - REM_LO_W;
  localparam logic [CH_ADDR_W-1:0] LAST_WORD = CH_ADDR_W'(CH_WORDS - 1);

  logic [2:0] box_len;

  assign box_len = i_cfg.boxcar;

  // Word sums, the largest of them and the remainder without them
  logic [WORD_SUM_W-1:0]                 wsum;
  logic [WORD_SUM_W-1:0]                 wsum_r;
  logic                                  wsum_valid_r;
  logic                                  wsum_first_r;
  logic                                  wsum_last_r;
  logic [   TOTAL_W-1:0]                 rem_r;
  logic [   TOTAL_W-1:0]                 rem_keep;
  logic [   TOTAL_W-1:0]                 rem_swap;
  logic [       TOP-1:0][WORD_SUM_W-1:0] top_r;
  logic [       TOP-1:0][WORD_SUM_W-1:0] top_base;
  logic [       TOP-1:0]                 above;

  always_comb begin
    wsum = '0;
    for (int b = 0; b < WORD_BINS; b++) begin
      wsum = wsum + WORD_SUM_W'(i_tap_data[b*BIN_W+:BIN_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wsum_valid_r <= 1'b0;
      wsum_first_r <= 1'b0;
      wsum_last_r  <= 1'b0;
    end else begin
      wsum_valid_r <= i_tap_valid;
      wsum_first_r <= i_tap_valid && (i_tap_addr == '0);
      wsum_last_r  <= i_tap_valid && (i_tap_addr == LAST_WORD);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tap_valid) begin
      wsum_r <= wsum;
    end
  end

  always_comb begin
    top_base = wsum_first_r ? '0 : top_r;
    for (int i = 0; i < TOP; i++) begin
      above[i] = wsum_r > top_base[i];
    end
  end

  // The remainder gains the new sum if it stays out of the list, or the
  // smallest sum of the list if the new one enters, both added beside the
  // test. The list starts empty, so what leaves it at the first word is zero.
  assign rem_keep = rem_r + TOTAL_W'(wsum_r);
  assign rem_swap = rem_r + TOTAL_W'(top_r[TOP-1]);

  always_ff @(posedge i_clk) begin
    if (wsum_valid_r) begin
      rem_r <= wsum_first_r ? '0 : (wsum_r > top_r[TOP-1]) ? rem_swap : rem_keep;
      for (int i = 0; i < TOP; i++) begin
        if (i > 0 && above[i-1]) begin
          top_r[i] <= top_base[i-1];
        end else if (above[i]) begin
          top_r[i] <= wsum_r;
        end else begin
          top_r[i] <= top_base[i];
        end
      end
    end
  end

  // Ambient and threshold
  logic                            amb_go_r;
  logic                            a8_go_r;
  logic                            box_go_r;
  logic [    REM_LO_W+RECIP_W-1:0] prod_lo_r;
  logic [    REM_HI_W+RECIP_W-1:0] prod_hi_r;
  logic [              PROD_W-1:0] amb_prod;
  logic [               AMB_W-1:0] a8_r;
  logic [               THR_W-1:0] box_amb_r;
  logic [               THR_W-1:0] root_op_r;
  logic [               THR_W-1:0] root_res_r;
  logic [               THR_W-1:0] root_one_r;
  logic [               THR_W-1:0] root_try;
  logic [$clog2(ROOT_STEPS+1)-1:0] root_left_r;
  logic                            root_busy_r;
  logic                            mul_go_r;
  logic [               THR_W-1:0] k_root_r;
  logic                            thr_go_r;
  logic [               THR_W-1:0] thr_r;

  // The product by the reciprocal from its two halves, each no wider than
  // a 16 x 16 multiply
  assign amb_prod = (PROD_W'(prod_hi_r) << REM_LO_W) + PROD_W'(prod_lo_r);
  assign root_try = root_res_r + root_one_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      amb_go_r    <= 1'b0;
      a8_go_r     <= 1'b0;
      box_go_r    <= 1'b0;
      root_busy_r <= 1'b0;
      root_left_r <= '0;
      mul_go_r    <= 1'b0;
      thr_go_r    <= 1'b0;
    end else begin
      amb_go_r <= wsum_valid_r && wsum_last_r;
      a8_go_r  <= amb_go_r;
      box_go_r <= a8_go_r;
      mul_go_r <= root_busy_r && (root_left_r == 1);
      thr_go_r <= mul_go_r;
      if (box_go_r) begin
        root_busy_r <= 1'b1;
        root_left_r <= $bits(root_left_r)'(ROOT_STEPS);
      end else if (root_busy_r) begin
        root_left_r <= root_left_r - 1'b1;
        if (root_left_r == 1) begin
          root_busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (amb_go_r) begin
      prod_lo_r <= (REM_LO_W + RECIP_W)'(rem_r[REM_LO_W-1:0]) * (REM_LO_W + RECIP_W)'(AMB_RECIP);
      prod_hi_r <= (REM_HI_W + RECIP_W)'(rem_r[TOTAL_W-1:REM_LO_W]) * (REM_HI_W + RECIP_W)'(AMB_RECIP);
    end
    if (a8_go_r) begin
      a8_r <= AMB_W'(amb_prod >> AMB_SHIFT);
    end
    if (box_go_r) begin
      box_amb_r <= THR_W'(a8_r) * THR_W'(box_len);
    end
  end

  // Bit-serial integer square root of A8
  always_ff @(posedge i_clk) begin
    if (box_go_r) begin
      root_op_r  <= THR_W'(a8_r) * THR_W'(box_len);
      root_res_r <= '0;
      root_one_r <= THR_W'(1) << (THR_W - 2);
    end else if (root_busy_r) begin
      if (root_op_r >= root_try) begin
        root_op_r  <= root_op_r - root_try;
        root_res_r <= (root_res_r >> 1) + root_one_r;
      end else begin
        root_res_r <= root_res_r >> 1;
      end
      root_one_r <= root_one_r >> 2;
    end
  end

  // Threshold, the product in one step and the sum in the next
  always_ff @(posedge i_clk) begin
    if (mul_go_r) begin
      k_root_r <= THR_W'(i_cfg.cfar_k) * root_res_r;
    end
    if (thr_go_r) begin
      thr_r <= box_amb_r + k_root_r;
    end
  end

  assign o_thr_load = thr_go_r;
  assign o_thr      = thr_r;
  assign o_ambient  = a8_r;

endmodule
