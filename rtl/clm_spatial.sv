// Spatial coincidence stage of one channel
//
// We raise a raw flag at every gate fine bin where SP_N SPADs hit inside the
// coincidence window, and send the eight flags of each beat to both
// neighbours two cycles after the beat. Each neighbour's flags are kept in a
// short history addressed by the low bits of the coarse index. Our own beats
// wait SP_DELAY cycles in a shift register, and in the cycle before a beat
// leaves we look up the flags of the neighbours' beats j - 1 to j + 1 and
// register the confirmations of its eight positions, which then leave
// together with the beat.
module clm_spatial
  import clm_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  cfg_t                     i_cfg,
    input  logic     [ROWS-1:0][1:0] i_usable,
    input  gate_t                    i_gate,
    output sp_flag_t                 o_flag,
    input  sp_flag_t                 i_flag_lo,
    input  sp_flag_t                 i_flag_hi,
    output gate_t                    o_gate,
    output logic     [ SUB-1:0]      o_confirm
);

  // Earlier cycles a window can reach into
  localparam int unsigned HIST = (WIN_MAX + SUB - 2) / SUB;
  localparam int unsigned SPAN = (HIST + 1) * SUB;
  localparam int unsigned SLOT_W = $clog2(SP_HIST);
  localparam int unsigned TAG_W = COARSE_W - SLOT_W;
  localparam int unsigned SIDES = 2;
  // Neighbour beats j - 1, j and j + 1 side by side, and the reach around a position
  localparam int unsigned LOOK_BEATS = 3;
  localparam int unsigned LOOK_BINS = LOOK_BEATS * SUB;
  localparam int unsigned REACH_BINS = 2 * SP_WIN_MAX + 1;
  localparam int unsigned REACH_BASE = SUB - SP_WIN_MAX;
  localparam int unsigned NEED_W = 2;

  // Hits as one word of SPADS bits per position, so that the window moves
  // whole positions and the count takes one word
  typedef logic [SUB-1:0][SPADS-1:0] columns_t;
  typedef logic [SPAN-1:0][SPADS-1:0] column_line_t;

  // The reach of a position must stay inside beats j - 1 to j + 1
  if (SP_WIN_MAX > SUB) begin : g_refuse_reach
    $error("clm_spatial: SP_WIN_MAX is %0d, above one beat of %0d bins", SP_WIN_MAX, SUB);
  end

  // Own hits by position
  columns_t gate_columns;
  columns_t beat_columns;

  for (genvar p = 0; p < SUB; p++) begin : g_position
    for (genvar s = 0; s < SPADS; s++) begin : g_spad
      assign gate_columns[p][s] = i_gate.hits[s][p];
    end
  end

  assign beat_columns = i_gate.valid ? gate_columns : '0;

  // Own hit history
  // The history is cleared as the first beat goes in, and masked while the
  // first beat is evaluated, so hits of earlier gates never count.
  columns_t               column_hist_r[HIST];
  logic     [WIN_MAX-1:0] win_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int h = 0; h < HIST; h++) begin
        column_hist_r[h] <= '0;
      end
    end else begin
      column_hist_r[0] <= beat_columns;
      for (int h = 1; h < HIST; h++) begin
        column_hist_r[h] <= i_gate.first ? '0 : column_hist_r[h-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    win_mask_r <= ~({WIN_MAX{1'b1}} << i_cfg.window);
  end

  // Window OR per SPAD and position
  columns_t window_columns;

  always_comb begin
    column_line_t line;
    line[SPAN-1-:SUB] = beat_columns;
    for (int h = 0; h < HIST; h++) begin
      line[SPAN-1-(h+1)*SUB-:SUB] = i_gate.first ? '0 : column_hist_r[h];
    end
    window_columns = '0;
    for (int d = 0; d < WIN_MAX; d++) begin
      window_columns = window_columns | ({SUB * SPADS{win_mask_r[d]}} & line[HIST*SUB-d+:SUB]);
    end
  end

  // Flag stage 1
  logic                    in_window_valid_r;
  logic     [COARSE_W-1:0] in_window_coarse_r;
  columns_t                window_columns_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_window_valid_r  <= 1'b0;
      in_window_coarse_r <= '0;
    end else begin
      in_window_valid_r  <= i_gate.valid;
      in_window_coarse_r <= i_gate.valid ? i_gate.coarse : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    window_columns_r <= window_columns;
  end

  // Flag stage 2, SPAD count against SP_N
  sp_flag_t flag_nxt;

  always_comb begin
    flag_nxt        = '0;
    flag_nxt.valid  = in_window_valid_r;
    flag_nxt.coarse = in_window_coarse_r;
    for (int p = 0; p < SUB; p++) begin
      logic [SPAD_CNT_W-1:0] count;
      count = SPAD_CNT_W'($countones(window_columns_r[p]));
      flag_nxt.flag[p] = in_window_valid_r && (int'(count) >= int'(i_cfg.sp_n));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_flag <= '0;
    end else begin
      o_flag <= flag_nxt;
    end
  end

  // Neighbour flag histories
  // Slot j mod SP_HIST holds beat j. The tag is the rest of the coarse
  // index, so a hit names the full index and an entry of an earlier gate
  // or a beat outside the gate can never match.
  sp_flag_t [SIDES-1:0]                         nbr_in;
  logic     [SIDES-1:0][SP_HIST-1:0]            nbr_valid_r;
  logic     [SIDES-1:0][SP_HIST-1:0][TAG_W-1:0] nbr_tag_r;
  logic     [SIDES-1:0][SP_HIST-1:0][  SUB-1:0] nbr_flag_r;

  assign nbr_in[NBR_LO] = i_flag_lo;
  assign nbr_in[NBR_HI] = i_flag_hi;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nbr_valid_r <= '0;
    end else begin
      for (int n = 0; n < SIDES; n++) begin
        if (nbr_in[n].valid) begin
          nbr_valid_r[n][nbr_in[n].coarse[SLOT_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < SIDES; n++) begin
      if (nbr_in[n].valid) begin
        nbr_tag_r[n][nbr_in[n].coarse[SLOT_W-1:0]]  <= nbr_in[n].coarse[COARSE_W-1:SLOT_W];
        nbr_flag_r[n][nbr_in[n].coarse[SLOT_W-1:0]] <= nbr_in[n].flag;
      end
    end
  end

  // Delay line
  // It shifts in every cycle, so it holds only idle beats by the time an
  // apply can switch SP_MODE on.
  gate_t [SP_DELAY-1:0] delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r <= '0;
    end else begin
      delay_r <= {delay_r[SP_DELAY-2:0], i_gate};
    end
  end

  // Lookup
  // Beat j is on i_gate in cycle u and is looked up in cycle u + 8, from
  // delay_r[SP_DELAY-2]. A neighbour four cycles late has beat j + 1 on its
  // own i_gate in cycle u + 5 and its flags in u + 7, which we can read
  // from u + 8, just in time. A neighbour four cycles early sends the flags
  // of beat j - 1 in u - 3 and of beat j + 9 in u + 7, so the lookup needs
  // 11 slots and the slot of j - 1 is still intact with 16. The delay
  // line's neighbouring stages carry the coarse indices of beats j - 1 and
  // j + 1.
  logic                                  look_valid;
  logic                                  look_first;
  logic                                  look_last;
  logic [     ROW_W-1:0]                 look_row;
  logic [LOOK_BEATS-1:0]                 look_present;
  logic [LOOK_BEATS-1:0][  COARSE_W-1:0] look_coarse;
  logic [     SIDES-1:0][LOOK_BEATS-1:0] look_hit;
  logic [     SIDES-1:0][ LOOK_BINS-1:0] look_line;

  assign look_valid      = delay_r[SP_DELAY-2].valid;
  assign look_first      = delay_r[SP_DELAY-2].first;
  assign look_last       = delay_r[SP_DELAY-2].last;
  assign look_row        = delay_r[SP_DELAY-2].phase.row;

  assign look_present[0] = look_valid && !look_first;
  assign look_present[1] = look_valid;
  assign look_present[2] = look_valid && !look_last;
  assign look_coarse[0]  = delay_r[SP_DELAY-1].coarse;
  assign look_coarse[1]  = delay_r[SP_DELAY-2].coarse;
  assign look_coarse[2]  = delay_r[SP_DELAY-3].coarse;

  always_comb begin
    for (int n = 0; n < SIDES; n++) begin
      for (int b = 0; b < LOOK_BEATS; b++) begin
        logic [SLOT_W-1:0] slot;
        slot = look_coarse[b][SLOT_W-1:0];
        look_hit[n][b] = look_present[b] && nbr_valid_r[n][slot]
            && (nbr_tag_r[n][slot] == look_coarse[b][COARSE_W-1:SLOT_W]);
        look_line[n][b*SUB+:SUB] = look_hit[n][b] ? nbr_flag_r[n][slot] : '0;
      end
    end
  end

  // Reach of a position, |d| <= SP_WIN
  logic [SP_WIN_MAX-1:0] reach_before;
  logic [SP_WIN_MAX-1:0] reach_after;
  logic [REACH_BINS-1:0] reach_mask_r;

  assign reach_before = ~({SP_WIN_MAX{1'b1}} >> i_cfg.sp_win);
  assign reach_after  = ~({SP_WIN_MAX{1'b1}} << i_cfg.sp_win);

  always_ff @(posedge i_clk) begin
    reach_mask_r <= {reach_after, 1'b1, reach_before};
  end

  // Neighbour confirmations of each position
  logic [SIDES-1:0][SUB-1:0] nbr_confirm;

  always_comb begin
    for (int n = 0; n < SIDES; n++) begin
      nbr_confirm[n] = '0;
      for (int d = 0; d < REACH_BINS; d++) begin
        nbr_confirm[n] = nbr_confirm[n]
            | ({SUB{reach_mask_r[d]}} & look_line[n][REACH_BASE+d+:SUB]);
      end
    end
  end

  // Confirmations needed, m = min(SP_MODE, usable count)
  logic [ SIDES-1:0] usable;
  logic [NEED_W-1:0] usable_count;
  logic [NEED_W-1:0] need;

  always_comb begin
    usable = i_usable[0];
    for (int r = 1; r < ROWS; r++) begin
      if (look_row == ROW_W'(r)) begin
        usable = i_usable[r];
      end
    end
    usable_count = NEED_W'(usable[NBR_LO]) + NEED_W'(usable[NBR_HI]);
    need = (NEED_W'(i_cfg.sp_mode) < usable_count) ? NEED_W'(i_cfg.sp_mode) : usable_count;
  end

  // Positions that at least m usable neighbours confirm
  logic [SIDES-1:0][SUB-1:0] usable_confirm;
  logic [  SUB-1:0]          confirm;
  logic [  SUB-1:0]          confirm_r;

  assign usable_confirm[NBR_LO] = usable[NBR_LO] ? nbr_confirm[NBR_LO] : '0;
  assign usable_confirm[NBR_HI] = usable[NBR_HI] ? nbr_confirm[NBR_HI] : '0;

  always_comb begin
    case (need)
      NEED_W'(0): confirm = '1;
      NEED_W'(1): confirm = usable_confirm[NBR_LO] | usable_confirm[NBR_HI];
      NEED_W'(2): confirm = usable_confirm[NBR_LO] & usable_confirm[NBR_HI];
      default:    confirm = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      confirm_r <= '0;
    end else begin
      confirm_r <= confirm;
    end
  end

  // Bypass on the active mode
  logic bypass;

  assign bypass    = (i_cfg.sp_mode == '0);
  assign o_gate    = bypass ? i_gate : delay_r[SP_DELAY-1];
  assign o_confirm = bypass ? '1 : confirm_r;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned RECENT = 16;

  // Cycles since reset, to keep the delay checks out of the reset shadow
  logic [4:0] settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else if (settled_r != '1) begin
      settled_r <= settled_r + 1'b1;
    end
  end

  // A neighbour that sent a flag in the last 16 cycles is running a gate,
  // and a usable one runs the same shot at most four cycles from ours
  logic [SIDES-1:0][4:0] nbr_recent_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < SIDES; n++) begin
      if (!i_rst_n) begin
        nbr_recent_r[n] <= '0;
      end else if (nbr_in[n].valid) begin
        nbr_recent_r[n] <= 5'(RECENT);
      end else if (nbr_recent_r[n] != '0) begin
        nbr_recent_r[n] <= nbr_recent_r[n] - 1'b1;
      end
    end
  end

  for (genvar n = 0; n < SIDES; n++) begin : g_side_check
    a_nbr_in_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !bypass && usable[n] && (nbr_recent_r[n] != '0) |-> ((look_hit[n] & look_present) == look_present))
    else
      $error(
          "clm_spatial: flags of neighbour %0d for beat %0d missing at the lookup",
          n,
          look_coarse[1]
      );
  end

  a_look_neighbours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    look_valid |-> (look_first || (delay_r[SP_DELAY-1].valid && (look_coarse[0] == look_coarse[1] - 1'b1)))
                && (look_last || (delay_r[SP_DELAY-3].valid && (look_coarse[2] == look_coarse[1] + 1'b1))))
  else $error("clm_spatial: gate beats around beat %0d not contiguous", look_coarse[1]);

  a_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (settled_r >= 5'(SP_DELAY)) && !bypass |-> (o_gate == $past(
      i_gate, SP_DELAY
  )))
  else $error("clm_spatial: delayed beat differs from the gate beat %0d cycles before", SP_DELAY);

  a_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bypass |-> (o_gate == i_gate) && (o_confirm == '1))
  else $error("clm_spatial: gate or confirmation not passed through with SP_MODE 0");

  a_flag_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (settled_r >= 5'd2) |-> (o_flag.valid == $past(
      i_gate.valid, 2
  )) && (!o_flag.valid || (o_flag.coarse == $past(
      i_gate.coarse, 2
  ))))
  else $error("clm_spatial: flag out of step with its gate beat");

  a_flag_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_flag.valid |-> (o_flag == '0))
  else $error("clm_spatial: flag outside a gate beat");

  a_settings_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_gate.valid |-> (int'(i_cfg.sp_mode) <= 2) && (int'(i_cfg.sp_win) <= SP_WIN_MAX)
                     && (int'(i_cfg.sp_n) >= 1) && (int'(i_cfg.sp_n) <= SPADS))
  else $error("clm_spatial: spatial settings out of range");
`endif

endmodule
