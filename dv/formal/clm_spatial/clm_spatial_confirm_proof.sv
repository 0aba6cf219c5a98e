// Confirmation of each position of the spatial stage from the neighbours' flags
//
// Shots come at any time once the previous one has left the stage. Our gate
// starts four cycles after the shot and each usable neighbour's gate 0 to 8
// cycles after it, chosen afresh at every shot, so a usable neighbour runs up
// to four cycles early or late, the most that SKEW_MAX allows. A usable
// neighbour sends the flags of its beat k two cycles after that beat, with
// gate cycle k and any flag bits. A neighbour that is not usable sends
// anything at any time. The model keeps the last 12 cycles of each side's
// flags, the oldest a lookup can reach, and confirms bin q when at least
// m = min(SP_MODE, usable count) usable neighbours sent a flag at a bin within
// SP_WIN of q. Hits, settings, usable bits and rows are free, and the
// settings (clm_gate_env) and usable bits are constant.
module clm_spatial_confirm_proof
  import clm_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_shot,
    input phase_t                            i_phase,
    input logic     [      SUB_W:0]          i_lo_start,
    input logic     [      SUB_W:0]          i_hi_start,
    input logic     [    SPADS-1:0][SUB-1:0] i_hits,
    input logic     [          5:0]          i_window,
    input logic     [          4:0]          i_coinc_n,
    input logic     [          5:0]          i_holdoff,
    input logic     [SP_MODE_W-1:0]          i_sp_mode,
    input logic     [          4:0]          i_sp_n,
    input logic     [ SP_WIN_W-1:0]          i_sp_win,
    input logic     [     ROWS-1:0][    1:0] i_usable,
    input sp_flag_t                          i_flag_lo,
    input sp_flag_t                          i_flag_hi
);

  localparam int unsigned SIDES = 2;
  localparam int unsigned COUNT_W = 10;
  localparam int unsigned FLAG_LAG = 2;
  localparam int unsigned SKEW_CYCLES = SKEW_MAX / SUB;
  localparam int unsigned OWN_START = SKEW_CYCLES;
  localparam int unsigned START_MAX = 2 * SKEW_CYCLES;
  // Our beat j leaves in cycle OWN_START + SP_DELAY + j of the shot
  localparam int unsigned OUT_START = OWN_START + SP_DELAY;
  localparam int unsigned SHOT_END = OUT_START + GATE_CYCLES;
  // A neighbour's flags of beat j + 1 arrive at least 2 cycles, and of beat
  // j - 1 at most 12 cycles, before our beat j leaves
  localparam int unsigned AGES = OUT_START + 1 - FLAG_LAG;
  localparam int unsigned LINE_BEATS = 3;
  localparam int unsigned LINE_BINS = LINE_BEATS * SUB;

  typedef logic [SIDES-1:0] side_t;

  // Shot and its gates
  logic                          busy_r;
  logic   [COUNT_W-1:0]          count_r;
  logic   [  SIDES-1:0][SUB_W:0] start_r;
  phase_t                        phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      count_r <= '0;
    end else if (!busy_r) begin
      busy_r  <= i_shot;
      count_r <= '0;
    end else begin
      busy_r  <= (count_r != COUNT_W'(SHOT_END - 1));
      count_r <= count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!busy_r) begin
      start_r[NBR_LO] <= i_lo_start;
      start_r[NBR_HI] <= i_hi_start;
      phase_r         <= i_phase;
    end
  end

  // Our gate
  logic  [COUNT_W-1:0] own_beat;
  logic                own_valid;
  gate_t               gate;

  assign own_beat = count_r - COUNT_W'(OWN_START);
  assign own_valid = busy_r && (count_r >= COUNT_W'(OWN_START)) && (own_beat < COUNT_W'(GATE_CYCLES));

  always_comb begin
    gate        = '0;
    gate.valid  = own_valid;
    gate.first  = own_valid && (own_beat == '0);
    gate.last   = own_valid && (own_beat == COUNT_W'(GATE_CYCLES - 1));
    gate.coarse = own_valid ? own_beat : '0;
    gate.hits   = own_valid ? i_hits : '0;
    gate.phase  = own_valid ? phase_r : '0;
  end

  // Settings and gate stream
  cfg_t cfg;
  logic init_r;
  cfg_t cfg_r;

  always_comb begin
    cfg         = '0;
    cfg.window  = i_window;
    cfg.coinc_n = i_coinc_n;
    cfg.holdoff = i_holdoff;
    cfg.sp_mode = i_sp_mode;
    cfg.sp_n    = i_sp_n;
    cfg.sp_win  = i_sp_win;
  end

  clm_gate_env u_env (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (cfg),
      .i_gate (gate),
      .o_init (init_r),
      .o_cfg  (cfg_r)
  );

  // Usable bits constant, rows of the build only
  logic  [ROWS-1:0][1:0] usable_r;
  side_t                 usable;

  always_ff @(posedge i_clk) begin
    usable_r <= i_usable;
  end

  assign usable = i_usable[phase_r.row];

  always_comb begin
    if (!init_r) begin
      assume (i_usable == usable_r);
    end
    assume (32'(i_phase.row) < ROWS);
    assume (32'(phase_r.row) < ROWS);
    assume (i_lo_start <= (SUB_W + 1)'(START_MAX));
    assume (i_hi_start <= (SUB_W + 1)'(START_MAX));
    for (int n = 0; n < SIDES; n++) begin
      assume (start_r[n] <= (SUB_W + 1)'(START_MAX));
    end
  end

  // Flags of a usable neighbour, two cycles after each of its beats
  sp_flag_t [SIDES-1:0] flag_in;

  assign flag_in[NBR_LO] = i_flag_lo;
  assign flag_in[NBR_HI] = i_flag_hi;

  always_comb begin
    for (int n = 0; n < SIDES; n++) begin
      logic [COUNT_W-1:0] beat;
      logic               valid;
      beat = count_r - COUNT_W'(start_r[n]) - COUNT_W'(FLAG_LAG);
      valid = busy_r && (count_r >= COUNT_W'(start_r[n]) + COUNT_W'(FLAG_LAG))
              && (beat < COUNT_W'(GATE_CYCLES));
      if (i_rst_n && usable[n]) begin
        assume (flag_in[n].valid == valid);
        if (valid) begin
          assume (flag_in[n].coarse == beat);
        end else begin
          assume (flag_in[n].flag == '0);
        end
      end
    end
  end

  // Stage under proof
  sp_flag_t           dut_flag;
  gate_t              dut_gate;
  logic     [SUB-1:0] dut_confirm;

  clm_spatial u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (cfg),
      .i_usable (i_usable),
      .i_gate   (gate),
      .o_flag   (dut_flag),
      .i_flag_lo(i_flag_lo),
      .i_flag_hi(i_flag_hi),
      .o_gate   (dut_gate),
      .o_confirm(dut_confirm)
  );

  // Flags each side sent in the last AGES cycles
  sp_flag_t [SIDES-1:0][AGES-1:0] sent_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < SIDES; n++) begin
      sent_r[n] <= {sent_r[n][AGES-2:0], flag_in[n]};
    end
  end

  // Beat leaving now
  logic [COUNT_W-1:0] out_beat;
  logic               out_valid;

  assign out_beat = count_r - COUNT_W'(OUT_START);
  assign out_valid = busy_r && (count_r >= COUNT_W'(OUT_START)) && (out_beat < COUNT_W'(GATE_CYCLES));

  // Neighbour flags of bins 8j - 8 to 8j + 15, by the gate cycle they were sent with
  logic [SIDES-1:0][LINE_BINS-1:0] line;

  always_comb begin
    for (int n = 0; n < SIDES; n++) begin
      line[n] = '0;
      for (int b = 0; b < LINE_BEATS; b++) begin
        logic [COUNT_W:0] beat;
        beat = {1'b0, out_beat} + (COUNT_W + 1)'(b) - 1'b1;
        for (int a = 0; a < AGES; a++) begin
          if (sent_r[n][a].valid && ({1'b0, sent_r[n][a].coarse} == beat)) begin
            line[n][b*SUB+:SUB] = line[n][b*SUB+:SUB] | sent_r[n][a].flag;
          end
        end
      end
    end
  end

  // Confirmation by the rule
  logic [SUB-1:0] expect_confirm;

  always_comb begin
    logic [1:0] usable_count;
    logic [1:0] need;
    usable_count = 2'(usable[NBR_LO]) + 2'(usable[NBR_HI]);
    need = (2'(cfg_r.sp_mode) < usable_count) ? 2'(cfg_r.sp_mode) : usable_count;
    for (int p = 0; p < SUB; p++) begin
      logic [1:0] count;
      count = '0;
      for (int n = 0; n < SIDES; n++) begin
        logic near;
        near = 1'b0;
        for (int offset = -int'(SP_WIN_MAX); offset <= int'(SP_WIN_MAX); offset++) begin
          if (cfg_r.sp_win >= SP_WIN_W'((offset < 0) ? -offset : offset)) begin
            near = near | line[n][SUB+p+offset];
          end
        end
        count = count + 2'(usable[n] && near);
      end
      expect_confirm[p] = (count >= need);
    end
  end

  // Checks
  always_comb begin
    if (!init_r && i_rst_n && out_valid) begin
      if (cfg_r.sp_mode == '0) begin
        assert (dut_confirm == '1);
      end else begin
        assert (dut_gate.valid && (dut_gate.coarse == out_beat));
        assert (dut_confirm == expect_confirm);
      end
    end
  end

endmodule
