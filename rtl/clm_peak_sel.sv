// Greedy selection of up to three peaks in one pass over the peak stream
//
// Each pick only depends on where the earlier picks are, so we split every
// question at the running leader. A prefix machine on the stream delayed by S
// bins (and by 2S for its left side) holds the best peaks left of the leader,
// and a suffix machine that restarts when the leader moves holds the best
// peaks right of it. Every compare keeps the earlier candidate on a tie.
module clm_peak_sel
  import clm_pkg::*;
  import clm_peak_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  cfg_t              i_cfg,
    input  logic              i_restart,
    input  logic              i_valid,
    input  cand_t             i_peak,
    input  cand_t             i_peak_s,
    input  cand_t             i_peak_2s,
    output cand_t [ZONES-1:0] o_picks
);

  // A candidate at a lower position wins a tie
  function automatic cand_t better(cand_t lower, cand_t upper);
    return (lower.y >= upper.y) ? lower : upper;
  endfunction

  logic [5:0] sep;

  assign sep = i_cfg.min_sep;

  // Selection machines
  cand_t lead_r;
  cand_t left_r;
  cand_t left_second_r;
  cand_t pre_c_r;
  cand_t lead_b_r;
  cand_t left_b_r;
  cand_t right_b_r;
  cand_t lead_s_r;
  cand_t left_s_r;
  cand_t right_s_r;
  cand_t pre_s_r;

  cand_t lead_nxt;
  cand_t left_nxt;
  cand_t left_second_nxt;
  cand_t pre_c_nxt;
  cand_t lead_b_nxt;
  cand_t left_b_nxt;
  cand_t right_b_nxt;
  cand_t lead_s_nxt;
  cand_t left_s_nxt;
  cand_t right_s_nxt;
  cand_t pre_s_nxt;

  logic new_lead;
  logic new_lead_b;
  logic in_suffix;
  logic [POS_W:0] lead_reach;
  logic [POS_W:0] lead_b_reach;
  logic [POS_W:0] lead_s_reach;

  assign new_lead     = i_peak.y > lead_r.y;
  assign new_lead_b   = i_peak_s.y > lead_b_r.y;
  assign lead_reach   = {1'b0, lead_r.pos} + (POS_W + 1)'(sep);
  assign lead_b_reach = {1'b0, lead_b_r.pos} + (POS_W + 1)'(sep);
  assign lead_s_reach = {1'b0, lead_s_r.pos} + (POS_W + 1)'(sep);
  assign in_suffix    = {1'b0, i_peak.pos} >= lead_reach;

  always_comb begin
    // Prefix machine on the stream delayed by S, its left side delayed by 2S
    pre_c_nxt   = (i_peak_2s.y > pre_c_r.y) ? i_peak_2s : pre_c_r;
    lead_b_nxt  = new_lead_b ? i_peak_s : lead_b_r;
    left_b_nxt  = new_lead_b ? pre_c_nxt : left_b_r;
    right_b_nxt = right_b_r;
    if (new_lead_b) begin
      right_b_nxt = '0;
    end else if (({1'b0, i_peak_s.pos} >= lead_b_reach) && (i_peak_s.y > right_b_r.y)) begin
      right_b_nxt = i_peak_s;
    end

    // Leader and the snapshot of everything at least S to its left
    lead_nxt        = new_lead ? i_peak : lead_r;
    left_nxt        = new_lead ? lead_b_nxt : left_r;
    left_second_nxt = new_lead ? better(left_b_nxt, right_b_nxt) : left_second_r;

    // Suffix machine from the leader plus S on
    lead_s_nxt      = lead_s_r;
    left_s_nxt      = left_s_r;
    right_s_nxt     = right_s_r;
    pre_s_nxt       = pre_s_r;
    if (new_lead) begin
      lead_s_nxt  = '0;
      left_s_nxt  = '0;
      right_s_nxt = '0;
      pre_s_nxt   = '0;
    end else begin
      if (({1'b0, i_peak_s.pos} >= lead_reach) && (i_peak_s.y > pre_s_r.y)) begin
        pre_s_nxt = i_peak_s;
      end
      if (in_suffix && (i_peak.y > lead_s_r.y)) begin
        lead_s_nxt  = i_peak;
        left_s_nxt  = pre_s_nxt;
        right_s_nxt = '0;
      end else if (in_suffix && ({1'b0, i_peak.pos} >= lead_s_reach) && (i_peak.y > right_s_r.y)) begin
        right_s_nxt = i_peak;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      lead_r        <= '0;
      left_r        <= '0;
      left_second_r <= '0;
      pre_c_r       <= '0;
      lead_b_r      <= '0;
      left_b_r      <= '0;
      right_b_r     <= '0;
      lead_s_r      <= '0;
      left_s_r      <= '0;
      right_s_r     <= '0;
      pre_s_r       <= '0;
    end else if (i_valid) begin
      lead_r        <= lead_nxt;
      left_r        <= left_nxt;
      left_second_r <= left_second_nxt;
      pre_c_r       <= pre_c_nxt;
      lead_b_r      <= lead_b_nxt;
      left_b_r      <= left_b_nxt;
      right_b_r     <= right_b_nxt;
      lead_s_r      <= lead_s_nxt;
      left_s_r      <= left_s_nxt;
      right_s_r     <= right_s_nxt;
      pre_s_r       <= pre_s_nxt;
    end
  end

  // Greedy picks in order
  cand_t second;
  cand_t third;
  logic  second_left;

  assign second_left = left_r.y >= lead_s_r.y;
  assign second = second_left ? left_r : lead_s_r;
  assign third = second_left ? better(
      left_second_r, lead_s_r
  ) : better(
      left_r, better(left_s_r, right_s_r)
  );

  assign o_picks[0] = lead_r;

  if (ZONES > 1) begin : g_second
    assign o_picks[1] = second;
  end

  if (ZONES > 2) begin : g_third
    assign o_picks[2] = third;
  end

  // Later picks that a build with fewer zones leaves unread
  logic unused_picks;
  assign unused_picks = ^{second, third};

endmodule
