// Raw flags and gate delay of the spatial stage
//
// Every flag of a beat must be set exactly when SP_N SPADs have a hit in the
// WINDOW bins up to its position, counted in this gate only, and must leave
// two cycles after the beat with the beat's gate cycle. With SP_MODE 0 the
// beats must pass straight through with every position confirmed, and above
// 0 they must leave exactly SP_DELAY cycles later. Hits, neighbour flags,
// usable bits, the gate cycle index and the gate lengths are free, and the
// settings are free but constant (clm_gate_env). The window reaches one beat
// back, so WIN_MAX must be at most 8.
module clm_spatial_proof
  import clm_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_valid,
    input logic                              i_first,
    input logic                              i_last,
    input logic     [ COARSE_W-1:0]          i_coarse,
    input logic     [    SPADS-1:0][SUB-1:0] i_hits,
    input phase_t                            i_phase,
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

  localparam int unsigned LAG = 2;

  typedef logic [SPADS-1:0][SUB-1:0] hits_t;

  if (WIN_MAX > SUB) begin : g_refuse_window
    $error("clm_spatial_proof: WIN_MAX is %0d, above one beat", WIN_MAX);
  end

  cfg_t  cfg;
  gate_t gate;

  always_comb begin
    cfg         = '0;
    cfg.window  = i_window;
    cfg.coinc_n = i_coinc_n;
    cfg.holdoff = i_holdoff;
    cfg.sp_mode = i_sp_mode;
    cfg.sp_n    = i_sp_n;
    cfg.sp_win  = i_sp_win;
    gate        = '0;
    gate.valid  = i_valid;
    gate.first  = i_first;
    gate.last   = i_last;
    gate.coarse = i_coarse;
    gate.hits   = i_hits;
    gate.phase  = i_phase;
  end

  // Settings and gate stream
  logic init_r;
  cfg_t cfg_r;

  clm_gate_env u_env (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg  (cfg),
      .i_gate (gate),
      .o_init (init_r),
      .o_cfg  (cfg_r)
  );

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

  // Hits of the beat before in the same gate
  hits_t before_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_valid) begin
      before_r <= '0;
    end else begin
      before_r <= i_hits;
    end
  end

  // Raw flag of each position
  sp_flag_t flag;

  always_comb begin
    flag        = '0;
    flag.valid  = i_valid;
    flag.coarse = i_valid ? i_coarse : '0;
    for (int p = 0; p < SUB; p++) begin
      int count;
      count = 0;
      for (int s = 0; s < SPADS; s++) begin
        logic any;
        any = 1'b0;
        for (int d = 0; d < WIN_MAX; d++) begin
          if (d < int'(cfg_r.window)) begin
            if (p >= d) begin
              any = any | i_hits[s][p-d];
            end else if (!i_first) begin
              any = any | before_r[s][SUB+p-d];
            end
          end
        end
        count = count + int'(any);
      end
      flag.flag[p] = i_valid && (count >= int'(cfg_r.sp_n));
    end
  end

  sp_flag_t [LAG-1:0] flag_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_line_r <= '0;
    end else begin
      flag_line_r <= {flag_line_r[LAG-2:0], flag};
    end
  end

  // Our beats SP_DELAY cycles back
  gate_t [SP_DELAY-1:0] gate_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_line_r <= '0;
    end else begin
      gate_line_r <= {gate_line_r[SP_DELAY-2:0], gate};
    end
  end

  // Checks
  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (dut_flag == flag_line_r[LAG-1]);
      if (cfg_r.sp_mode == '0) begin
        assert (dut_gate == gate);
        assert (dut_confirm == '1);
      end else begin
        assert (dut_gate == gate_line_r[SP_DELAY-1]);
      end
    end
  end

endmodule
