// Raw flags and confirmations of the spatial stage against a direct reading of the rule
module clm_spatial_sva
  import clm_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input cfg_t                     i_cfg,
    input logic     [ROWS-1:0][1:0] i_usable,
    input gate_t                    i_gate,
    input sp_flag_t                 i_flag,
    input sp_flag_t                 i_flag_lo,
    input sp_flag_t                 i_flag_hi,
    input gate_t                    i_delayed,
    input logic     [ SUB-1:0]      i_confirm
);

  localparam int unsigned FLAG_LAG = 2;
  localparam int unsigned PAST = (WIN_MAX + SUB - 2) / SUB;
  localparam int unsigned BEATS = 1 << COARSE_W;
  localparam int unsigned SIDES = 2;
  // A usable neighbour's flags of beats j - 1 to j + 1 arrive at most 12
  // cycles before our beat j leaves the stage
  localparam int unsigned RECENT = 16;

  typedef logic [SPADS-1:0][SUB-1:0] hits_t;

  // Own hits of the earlier beats of the gate
  hits_t past_r[PAST];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_gate.valid) begin
      for (int b = 0; b < PAST; b++) begin
        past_r[b] <= '0;
      end
    end else begin
      past_r[0] <= i_gate.hits;
      for (int b = 1; b < PAST; b++) begin
        past_r[b] <= i_gate.first ? '0 : past_r[b-1];
      end
    end
  end

  // Raw flag of each bin q, SP_N SPADs with a hit in bins q - W + 1 to q
  // Each SPAD's hits of this beat and the earlier ones sit in one line, oldest
  // bin lowest. The flags are worked out only while spatial coincidence is
  // on, because no slice reads them otherwise.
  localparam int unsigned LINE_W = (PAST + 1) * SUB;

  logic [SUB-1:0] flag;

  always_comb begin
    flag = '0;
    if (i_gate.valid && (i_cfg.sp_mode != '0)) begin
      logic [SPADS-1:0][LINE_W-1:0] line;
      logic [LINE_W-1:0] window_mask;

      window_mask = (LINE_W'(1) << i_cfg.window) - 1'b1;
      for (int s = 0; s < SPADS; s++) begin
        line[s] = LINE_W'(i_gate.hits[s]) << (PAST * SUB);
        if (!i_gate.first) begin
          for (int b = 0; b < PAST; b++) begin
            line[s] = line[s] | (LINE_W'(past_r[b][s]) << ((PAST - 1 - b) * SUB));
          end
        end
      end
      for (int p = 0; p < SUB; p++) begin
        int count;
        count = 0;
        for (int s = 0; s < SPADS; s++) begin
          count = count + int'(|((line[s] >> (PAST * SUB + p + 1 - int'(i_cfg.window))) & window_mask));
        end
        flag[p] = (count >= int'(i_cfg.sp_n));
      end
    end
  end

  logic [FLAG_LAG-1:0][SUB-1:0] flag_line_r;

  always_ff @(posedge i_clk) begin
    flag_line_r <= {flag_line_r[FLAG_LAG-2:0], flag};
  end

  // Neighbour flags by gate cycle, with the cycle they arrived in
  sp_flag_t [SIDES-1:0] side_flag;
  logic     [     31:0] now_r;
  logic     [  SUB-1:0] flag_mem    [SIDES][BEATS];
  logic     [     31:0] flag_stamp  [SIDES][BEATS];
  logic                 flag_written[SIDES][BEATS];

  assign side_flag[NBR_LO] = i_flag_lo;
  assign side_flag[NBR_HI] = i_flag_hi;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
      for (int n = 0; n < SIDES; n++) begin
        for (int b = 0; b < BEATS; b++) begin
          flag_written[n][b] <= 1'b0;
        end
      end
    end else begin
      now_r <= now_r + 1'b1;
      for (int n = 0; n < SIDES; n++) begin
        if (side_flag[n].valid) begin
          flag_mem[n][side_flag[n].coarse]     <= side_flag[n].flag;
          flag_stamp[n][side_flag[n].coarse]   <= now_r;
          flag_written[n][side_flag[n].coarse] <= 1'b1;
        end
      end
    end
  end

  // Confirmation of each position of the beat leaving the stage
  // It is worked out only for the beats that the check reads, to keep its
  // cost out of the idle cycles and the runs with SP_MODE 0.
  // Each side's flags within SP_WIN of the eight positions are one word, the
  // three beats' flags shifted by each offset in reach and ORed.
  logic [      1:0]            usable;
  logic [      1:0]            need;
  logic [SIDES-1:0][3*SUB-1:0] near_line;
  logic [SIDES-1:0][  SUB-1:0] near;
  logic [  SUB-1:0]            confirm;

  always_comb begin
    usable    = '0;
    need      = '0;
    near_line = '0;
    near      = '0;
    confirm   = '0;
    if ((i_cfg.sp_mode != '0) && i_delayed.valid) begin
      usable = i_usable[0];
      for (int r = 1; r < ROWS; r++) begin
        if (i_delayed.phase.row == ROW_W'(r)) begin
          usable = i_usable[r];
        end
      end
      need = 2'(usable[NBR_LO]) + 2'(usable[NBR_HI]);
      if (2'(i_cfg.sp_mode) < need) begin
        need = 2'(i_cfg.sp_mode);
      end

      for (int n = 0; n < SIDES; n++) begin
        for (int k = 0; k < 3; k++) begin
          int   beat;
          logic in_gate;
          beat = int'(i_delayed.coarse) - 1 + k;
          in_gate = (k == 1) || ((k == 0) && !i_delayed.first) || ((k == 2) && !i_delayed.last);
          if (in_gate && (beat >= 0) && (beat < BEATS)) begin
            if (flag_written[n][beat] && (now_r - flag_stamp[n][beat] < 32'(RECENT))) begin
              near_line[n][k*SUB+:SUB] = flag_mem[n][beat];
            end
          end
        end
        for (int d = -int'(SP_WIN_MAX); d <= int'(SP_WIN_MAX); d++) begin
          if ((d >= -int'(i_cfg.sp_win)) && (d <= int'(i_cfg.sp_win))) begin
            near[n] = near[n] | near_line[n][SUB+d+:SUB];
          end
        end
      end

      for (int p = 0; p < SUB; p++) begin
        logic [1:0] seen;
        seen = 2'(usable[NBR_LO] && near[NBR_LO][p]) + 2'(usable[NBR_HI] && near[NBR_HI][p]);
        confirm[p] = (seen >= need);
      end
    end
  end

  // Checks
  a_flag_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cfg.sp_mode != '0) && i_flag.valid |-> i_flag.flag == flag_line_r[FLAG_LAG-1])
  else
    $error(
        "clm_spatial: raw flags %b of gate cycle %0d differ from the hits, %b expected",
        $sampled(
            i_flag.flag
        ),
        $sampled(
            i_flag.coarse
        ),
        $sampled(
            flag_line_r[FLAG_LAG-1]
        )
    );

  a_confirm_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cfg.sp_mode != '0) && i_delayed.valid |-> i_confirm == confirm)
  else
    $error(
        "clm_spatial: confirmations %b of gate cycle %0d differ from the neighbour flags, %b expected",
        $sampled(
            i_confirm
        ),
        $sampled(
            i_delayed.coarse
        ),
        $sampled(
            confirm
        )
    );

endmodule

bind clm_spatial clm_spatial_sva u_spatial_sva (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_cfg    (i_cfg),
    .i_usable (i_usable),
    .i_gate   (i_gate),
    .i_flag   (o_flag),
    .i_flag_lo(i_flag_lo),
    .i_flag_hi(i_flag_hi),
    .i_delayed(o_gate),
    .i_confirm(o_confirm)
);
