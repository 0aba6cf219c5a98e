// Zone decision within its budget after the last tap word, for any tap data
module clm_peak_bound_proof
  import clm_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input cfg_t              i_cfg,
    input logic              i_start,
    input logic [ ROW_W-1:0] i_tap_row,
    input logic [WORD_W-1:0] i_tap_data
);

  // Word 95 is tapped 8 or 9 cycles after the end of the gate, so the
  // 160-cycle budget leaves 151 cycles after it.
  localparam int unsigned BUDGET = 160;
  localparam int unsigned TAP_AFTER_GATE = 9;
  localparam int unsigned BOUND = BUDGET - TAP_AFTER_GATE;

  // Reset in the first step
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = i_rst_n && !init_r;

  // Tap passes
  // One counter places every tap of a pass. It holds for one cycle after word
  // 0 and then counts one a cycle. A new pass waits for the previous decision,
  // while a real line keeps them far further apart, so a trace that breaks the
  // bound with real spacing breaks it here as well.
  localparam int unsigned POS_W = 10;
  localparam logic [POS_W-1:0] POS_TAP_LAST = POS_W'(GATE_CYCLES - WORD_BINS - 2);
  localparam logic [POS_W-1:0] POS_LIMIT = POS_TAP_LAST + POS_W'(BOUND);
  localparam logic [POS_W-1:0] POS_STEPS = POS_W'(GATE_CYCLES + 4);

  logic                 run_r;
  logic                 hold_r;
  logic                 done_r;
  logic [    POS_W-1:0] pos_r;
  logic                 start;
  logic                 tap_valid;
  logic [CH_ADDR_W-1:0] tap_addr;
  logic                 zone_load;

  assign start = i_start && rst_n && (!run_r || done_r);
  assign tap_valid = start
      || (run_r && !hold_r && (pos_r <= POS_TAP_LAST) && (pos_r[SUB_W-1:0] == SUB_W'(WORD_BINS - 2)));
  assign tap_addr = start ? '0 : CH_ADDR_W'((pos_r + POS_W'(2)) >> SUB_W);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      run_r  <= 1'b0;
      hold_r <= 1'b0;
      done_r <= 1'b0;
      pos_r  <= '0;
    end else if (start) begin
      run_r  <= 1'b1;
      hold_r <= 1'b1;
      done_r <= 1'b0;
      pos_r  <= '0;
    end else begin
      hold_r <= 1'b0;
      if (zone_load) begin
        done_r <= 1'b1;
      end
      if (run_r && !hold_r && !done_r && (pos_r != '1)) begin
        pos_r <= pos_r + 1'b1;
      end
    end
  end

  // Unit
  // The tap row is left free. It only travels with the decision, so the
  // bound holds for a pass of any row, spaced as in line mode.
  zone_set_t             zones;
  logic      [ROW_W-1:0] zone_row;
  logic      [AMB_W-1:0] ambient;
  logic      [     15:0] step;

  clm_peak_probe u_probe (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_cfg      (i_cfg),
      .i_tap_valid(tap_valid),
      .i_tap_addr (tap_addr),
      .i_tap_row  (i_tap_row),
      .i_tap_data (i_tap_data),
      .o_zone_load(zone_load),
      .o_zone_row (zone_row),
      .o_zones    (zones),
      .o_ambient  (ambient),
      .o_step     (step)
  );

  // Checks
  // The first is a lemma for the proof engine: the serialiser emits one bin a
  // cycle from the second cycle after word 0 to the end of the padded stream.
  always_comb begin
    if (rst_n) begin
      if (run_r && !hold_r && (pos_r <= POS_STEPS)) begin
        assert (step == 16'(pos_r));
      end
      assert (!(run_r && !done_r && (pos_r >= POS_LIMIT) && !zone_load));
      assert (!zone_load || (run_r && !done_r && (pos_r > POS_TAP_LAST)));
    end
  end

endmodule
