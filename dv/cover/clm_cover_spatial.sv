// Cover points of the spatial stage, on its ports
module clm_cover_spatial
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
    input gate_t                    i_gate_out,
    input logic     [ SUB-1:0]      i_confirm
);

  localparam int unsigned SIDES = 2;
  localparam int unsigned NEAR_BINS = 3 * SUB;

  logic on;
  logic beat;

  assign on   = i_cfg.sp_mode != '0;
  assign beat = i_rst_n && i_gate_out.valid;

  // Usable pair of the beat being confirmed
  logic [1:0] usable_out;
  assign usable_out = i_usable[i_gate_out.phase.row];

  // Positions of the delayed beat with a hit of any SPAD
  logic [SUB-1:0] hit_out;

  always_comb begin
    hit_out = '0;
    for (int s = 0; s < SPADS; s++) begin
      hit_out |= i_gate_out.hits[s];
    end
  end

  // Row of the flags leaving now, taken from the last beat in
  logic [ROW_W-1:0] row_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_in_r <= '0;
    end else if (i_gate.valid) begin
      row_in_r <= i_gate.phase.row;
    end
  end

  logic [1:0] usable_in;
  assign usable_in = i_usable[row_in_r];

  // Sides that have never sent a flag are the edges of the chain
  logic [SIDES-1:0] side_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_seen_r <= '0;
    end else begin
      side_seen_r <= side_seen_r | {i_flag_hi.valid, i_flag_lo.valid};
    end
  end

  // Neighbour flags of the cycles before, to find those around the delayed beat
  sp_flag_t [SP_HIST-1:0] flag_hist_r[SIDES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int side = 0; side < SIDES; side++) begin
        flag_hist_r[side] <= '0;
      end
    end else begin
      flag_hist_r[NBR_LO] <= {flag_hist_r[NBR_LO][SP_HIST-2:0], i_flag_lo};
      flag_hist_r[NBR_HI] <= {flag_hist_r[NBR_HI][SP_HIST-2:0], i_flag_hi};
    end
  end

  // Flags of gate bins 8j - 8 to 8j + 15 around beat j, from the newest
  // entry of each coarse bin
  // The search is a function kept out of line, so that it runs only on the
  // beats that the cover point reads. Inlined, Verilator turned its guard
  // into a mask and searched in every cycle.
  function automatic logic [NEAR_BINS-1:0] near_of(sp_flag_t [SP_HIST-1:0] hist,
                                                   logic [COARSE_W-1:0] coarse);
    /* verilator no_inline_task */
    logic [NEAR_BINS-1:0] near;
    near = '0;
    for (int step = 0; step < 3; step++) begin
      for (int i = SP_HIST - 1; i >= 0; i--) begin
        if (hist[i].valid && int'(hist[i].coarse) == int'(coarse) + step - 1) begin
          near[step*SUB+:SUB] = hist[i].flag;
        end
      end
    end
    return near;
  endfunction

  logic [SIDES-1:0][NEAR_BINS-1:0] near_flags;

  always_comb begin
    near_flags = '0;
    if (beat && on) begin
      for (int side = 0; side < SIDES; side++) begin
        near_flags[side] = near_of(flag_hist_r[side], i_gate_out.coarse);
      end
    end
  end

  // A confirmed position whose nearest flag on a usable side lies exactly at the reach
  // The flags at the reach and those inside it are one word per side.
  logic edge_confirm;

  always_comb begin
    int reach;
    logic [SUB-1:0] edge_flag;
    logic [SUB-1:0] inner_flag;

    edge_confirm = 1'b0;
    reach        = int'(i_cfg.sp_win);
    if (beat && on && (reach > 0)) begin
      for (int side = 0; side < SIDES; side++) begin
        edge_flag  = '0;
        inner_flag = '0;
        for (int d = -int'(SP_WIN_MAX); d <= int'(SP_WIN_MAX); d++) begin
          if (d == -reach || d == reach) begin
            edge_flag |= near_flags[side][SUB+d+:SUB];
          end else if (d > -reach && d < reach) begin
            inner_flag |= near_flags[side][SUB+d+:SUB];
          end
        end
        if (usable_out[side] && ((i_confirm & edge_flag & ~inner_flag) != '0)) begin
          edge_confirm = 1'b1;
        end
      end
    end
  end

  covergroup cg_spatial @(posedge i_clk);
    cp_mode: coverpoint i_cfg.sp_mode iff (beat) {bins off = {0}; bins one = {1}; bins both = {2};}
    cp_sp_win: coverpoint i_cfg.sp_win iff (beat && on && (usable_out != '0)) {
      bins zero = {0}; bins between = {[1 : SP_WIN_MAX - 1]}; bins widest = {SP_WIN_MAX};
    }
  endgroup

  cg_spatial cg_spatial_inst = new();

  // Usable pairs as cover properties, because the points of a covergroup
  // keep one instance's counts in the coverage file, and the pair differs
  // from channel to channel
  logic one;
  logic both;

  assign one  = beat && (i_cfg.sp_mode == SP_MODE_W'(1));
  assign both = beat && (i_cfg.sp_mode == SP_MODE_W'(2));

  c_one_usable_none :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) one && (usable_out == 2'b00));

  c_one_usable_lo :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) one && (usable_out == 2'b01));

  c_one_usable_hi :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) one && (usable_out == 2'b10));

  c_one_usable_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) one && (usable_out == 2'b11));

  c_both_usable_none :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) both && (usable_out == 2'b00));

  c_both_usable_lo :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) both && (usable_out == 2'b01));

  c_both_usable_hi :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) both && (usable_out == 2'b10));

  c_both_usable_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) both && (usable_out == 2'b11));

  c_flash_row_usable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      beat && on && i_gate_out.phase.flash && (usable_out != i_usable[0]));

  c_refused_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) beat && on && ((hit_out & ~i_confirm) != '0));

  c_edge_reach_confirm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) beat && on && edge_confirm);

  c_edge_lo_confirm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      beat && on && !side_seen_r[NBR_LO] && usable_out[NBR_HI] && ((hit_out & i_confirm) != '0));

  c_edge_hi_confirm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      beat && on && !side_seen_r[NBR_HI] && usable_out[NBR_LO] && ((hit_out & i_confirm) != '0));

  c_nbr_late_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      on && i_flag.valid ##4 ((i_flag_lo.valid && usable_in[NBR_LO]
      && i_flag_lo.coarse == $past(
      i_flag.coarse, 4
  )) || (i_flag_hi.valid && usable_in[NBR_HI] && i_flag_hi.coarse == $past(
      i_flag.coarse, 4
  ))));

  c_nbr_early_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      on && i_flag.valid && usable_in[NBR_LO] && i_flag.coarse == $past(
      i_flag_lo.coarse, 4
  ) && $past(
      i_flag_lo.valid, 4
  ) || on && i_flag.valid && usable_in[NBR_HI] && i_flag.coarse == $past(
      i_flag_hi.coarse, 4
  ) && $past(
      i_flag_hi.valid, 4
  ));

endmodule
