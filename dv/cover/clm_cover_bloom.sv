// Cover points of blooming suppression, on the ports of the record packer
module clm_cover_bloom
  import clm_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input cfg_t                  i_cfg,
    input logic      [LANES-1:0] i_res_valid,
    input lane_res_t [LANES-1:0] i_res,
    input logic                  i_final_valid,
    input bl_final_t             i_final,
    input logic                  i_tvalid,
    input logic                  i_tready,
    input logic                  i_tuser
);

  // Echoes of every pixel as ranged
  typedef struct packed {
    logic valid;
    logic saturated;
    logic [RANGE_W-1:0] range;
    logic [INTENSITY_W-1:0] intensity;
  } echo_t;

  echo_t echo_r[ROWS][NUM_CH][ZONES];

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (i_res_valid[l] && (int'(i_res[l].row) < ROWS) && (int'(i_res[l].chan) < NUM_CH) &&
          (int'(i_res[l].echo) < ZONES)) begin
        echo_r[int'(i_res[l].row)][int'(i_res[l].chan)][int'(i_res[l].echo)] <= '{
            valid: i_res[l].valid,
            saturated: i_res[l].saturated,
            range: i_res[l].range,
            intensity: i_res[l].intensity
        };
      end
    end
  end

  function automatic bit is_source(echo_t echo);
    return echo.valid && (echo.saturated || (echo.intensity >= i_cfg.bl_src_min));
  endfunction

  // The ranges are copied to signed variables first, because $signed of
  // a struct field took the bits above the field in one of the simulators
  function automatic longint range_gap(echo_t victim, echo_t source);
    logic signed [RANGE_W-1:0] victim_range;
    logic signed [RANGE_W-1:0] source_range;
    longint gap;
    victim_range = victim.range;
    source_range = source.range;
    gap = longint'(victim_range) - longint'(source_range);
    return gap < 0 ? -gap : gap;
  endfunction

  function automatic bit fainter(echo_t victim, echo_t source);
    return (longint'(victim.intensity) << i_cfg.bl_shift) < longint'(source.intensity);
  endfunction

  // The final pixel against the echoes of its neighbours
  logic mark_edge;
  logic tol_pair;
  logic ratio_pair;
  logic chain;

  always_comb begin
    int row;
    int chan;
    mark_edge = 1'b0;
    tol_pair = 1'b0;
    ratio_pair = 1'b0;
    chain = 1'b0;
    row = int'(i_final.row);
    chan = int'(i_final.chan);
    if (i_final_valid && (row < ROWS) && (chan < NUM_CH) && (i_cfg.bl_mode != '0)) begin
      mark_edge = (i_final.mark != '0) && ((chan == 0) || (chan == int'(NUM_CH) - 1));
      for (int z = 0; z < ZONES; z++) begin
        for (int d = -int'(BL_RADIUS_MAX); d <= int'(BL_RADIUS_MAX); d++) begin
          int other;
          other = chan + d;
          if ((d == 0) || (other < 0) || (other >= int'(NUM_CH)) || (d > int'(i_cfg.bl_radius)) ||
              (-d > int'(i_cfg.bl_radius))) begin
            continue;
          end
          for (int s = 0; s < ZONES; s++) begin
            echo_t victim;
            echo_t source;
            victim = echo_r[row][chan][z];
            source = echo_r[row][other][s];
            if (victim.valid && is_source(
                    source
                ) && (range_gap(
                    victim, source
                ) <= 256 * longint'(i_cfg.bl_tol))) begin
              if (i_final.mark[z] && fainter(
                      victim, source
                  ) && (range_gap(
                      victim, source
                  ) == 256 * longint'(i_cfg.bl_tol))) begin
                tol_pair = 1'b1;
              end
              if ((longint'(victim.intensity) << i_cfg.bl_shift) == longint'(source.intensity)) begin
                ratio_pair = 1'b1;
              end
            end
            // The marked echo as the source of its neighbour
            victim = echo_r[row][other][s];
            source = echo_r[row][chan][z];
            if (i_final.mark[z] && victim.valid && is_source(
                    source
                ) && (range_gap(
                    victim, source
                ) <= 256 * longint'(i_cfg.bl_tol)) && fainter(
                    victim, source
                )) begin
              chain = 1'b1;
            end
          end
        end
      end
    end
  end

  covergroup cg_bloom_out @(posedge i_clk);
    cp_mode: coverpoint i_cfg.bl_mode iff (i_rst_n && (i_res_valid != '0)) {
      bins mode[] = {[0 : 2]};
    }
    cp_radius: coverpoint i_cfg.bl_radius iff (i_rst_n && (i_res_valid != '0) &&
                                               (i_cfg.bl_mode != '0)) {
      bins radius[] = {[1 : BL_RADIUS_MAX]};
    }
  endgroup

  cg_bloom_out cg_bloom_out_inst = new();

  c_mark_edge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mark_edge);

  c_tol_pair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tol_pair);

  c_ratio_pair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ratio_pair);

  c_chain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) chain);

  c_lanes_together :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_res_valid == '1) && (i_cfg.bl_mode != '0));

  c_tuser_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !i_tready && i_tuser);

endmodule
