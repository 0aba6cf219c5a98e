// Usable neighbours of every pixel, from the active pixel settings. Each
// adjacent pair of a row shares one T0 comparison. The bits are registered,
// so they follow an apply in the second cycle after it.
module clm_regs_usable
  import clm_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_port_rst_n,
    input  cfg_t                                i_cfg,
    input  ch_cfg_t [ROWS-1:0][NUM_CH-1:0]      i_pix_cfg,
    output logic    [ROWS-1:0][NUM_CH-1:0][1:0] o_usable
);

  function automatic logic within_skew(logic [T0_W-1:0] first, logic [T0_W-1:0] second);
    logic [T0_W-1:0] gap;
    gap = (first >= second) ? first - second : second - first;
    return gap <= T0_W'(SKEW_MAX);
  endfunction

  // Reset settings: every SPAD enabled and every T0 equal
  function automatic logic [ROWS-1:0][NUM_CH-1:0][1:0] reset_usable();
    logic [ROWS-1:0][NUM_CH-1:0][1:0] result;
    result = '0;
    for (int row = 0; row < ROWS; row++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        result[row][ch][NBR_LO] = (ch > 0) && (SPADS >= RST_SP_N);
        result[row][ch][NBR_HI] = (ch + 1 < NUM_CH) && (SPADS >= RST_SP_N);
      end
    end
    return result;
  endfunction

  localparam logic [ROWS-1:0][NUM_CH-1:0][1:0] RST_USABLE = reset_usable();

  logic [ROWS-1:0][NUM_CH-1:0][1:0] sp_usable;
  logic [ROWS-1:0][NUM_CH-1:0][1:0] sp_usable_r;

  if (NUM_CH > 1) begin : g_sp
    logic [ROWS-1:0][NUM_CH-1:0] enough;
    logic [ROWS-1:0][NUM_CH-2:0] near;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_pix
        assign enough[row][ch] = ($countones(i_pix_cfg[row][ch].mask) >= 32'(i_cfg.sp_n));

        if (ch < NUM_CH - 1) begin : g_upper
          assign near[row][ch] = within_skew(i_pix_cfg[row][ch].t0, i_pix_cfg[row][ch+1].t0);
          assign sp_usable[row][ch][NBR_HI] = near[row][ch] && enough[row][ch+1];
        end else begin : g_last
          assign sp_usable[row][ch][NBR_HI] = 1'b0;
        end

        if (ch > 0) begin : g_lower
          assign sp_usable[row][ch][NBR_LO] = near[row][ch-1] && enough[row][ch-1];
        end else begin : g_first
          assign sp_usable[row][ch][NBR_LO] = 1'b0;
        end
      end
    end
  end else begin : g_sp_single
    assign sp_usable = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_usable_r <= RST_USABLE;
    end else begin
      sp_usable_r <= sp_usable;
    end
  end

  assign o_usable = sp_usable_r;

  // Assertions
  for (genvar row = 0; row < ROWS; row++) begin : g_sp_check
    a_sp_edges :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        !sp_usable_r[row][0][NBR_LO] && !sp_usable_r[row][NUM_CH-1][NBR_HI]);
  end

endmodule
