// Zone decision of each row within its budget and before the next row's tap
module clm_peak_bound_proof
  import clm_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input cfg_t              i_cfg,
    input logic              i_start,
    input logic [ ROW_W-1:0] i_tap_row,
    input logic [ ROW_W-1:0] i_idle_row,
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
  // 0 and then counts one a cycle. A new pass may start after the previous
  // decision, or GAP cycles after the previous tap word 95 whether or not the
  // decision has come. GAP is the least spacing of a flash line: row r's
  // gate at dither 255 and T0 1023 starts 31 + 128 cycles after its slot, the
  // next row's at dither 0 and T0 0 in its slot 960 cycles later, so word 0
  // of the next row comes at least 960 - 159 + 16 - 776 = 41 cycles after
  // word 95. Lines and line mode keep passes much further apart.
  localparam int unsigned GAP = 41;
  localparam int unsigned POS_W = 10;
  localparam logic [POS_W-1:0] POS_TAP_LAST = POS_W'(GATE_CYCLES - WORD_BINS - 2);
  localparam logic [POS_W-1:0] POS_LIMIT = POS_TAP_LAST + POS_W'(BOUND);
  localparam logic [POS_W-1:0] POS_NEXT = POS_TAP_LAST + POS_W'(GAP);
  localparam logic [POS_W-1:0] POS_STEPS = POS_W'(GATE_CYCLES + 4);

  logic                 run_r;
  logic                 hold_r;
  logic                 done_r;
  logic [    POS_W-1:0] pos_r;
  logic [    ROW_W-1:0] row_r;
  logic                 start;
  logic                 open;
  logic                 tap_valid;
  logic [CH_ADDR_W-1:0] tap_addr;
  logic [    ROW_W-1:0] tap_row;
  logic                 zone_load;

  assign start = i_start && rst_n && (!run_r || done_r || (pos_r >= POS_NEXT));
  assign open = run_r && !done_r && (pos_r > POS_TAP_LAST);
  assign tap_valid = start
      || (run_r && !hold_r && (pos_r <= POS_TAP_LAST) && (pos_r[SUB_W-1:0] == SUB_W'(WORD_BINS - 2)));
  assign tap_addr = start ? '0 : CH_ADDR_W'((pos_r + POS_W'(2)) >> SUB_W);

  // The row of a pass is free and held for its words, and free between taps
  assign tap_row = start ? i_tap_row : (tap_valid ? row_r : i_idle_row);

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
      row_r  <= i_tap_row;
    end else begin
      hold_r <= 1'b0;
      if (zone_load) begin
        done_r <= 1'b1;
      end
      if (run_r && !hold_r && (pos_r != '1)) begin
        pos_r <= pos_r + 1'b1;
      end
    end
  end

  // Unit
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
      .i_tap_row  (tap_row),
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
      assert (!(open && (pos_r >= POS_LIMIT) && !zone_load));
      assert (!(start && open && !zone_load));
      assert (!zone_load || (open && (zone_row == row_r)));
    end
  end

endmodule
