// Cover points of the zone finder
module clm_cover_peak
  import clm_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input cfg_t      i_cfg,
    input logic      i_zone_load,
    input zone_set_t i_zones
);

  // Zones reaching past either end of the gate
  logic clip_first;
  logic clip_last;

  always_comb begin
    clip_first = 1'b0;
    clip_last  = 1'b0;
    for (int z = 0; z < ZONES; z++) begin
      int first_bin;
      first_bin = int'($signed(i_zones.base[z]));
      if (i_zones.valid[z] && (first_bin < 0)) begin
        clip_first = 1'b1;
      end
      if (i_zones.valid[z] && (first_bin + int'(ZONE_BINS) > int'(GATE_BINS))) begin
        clip_last = 1'b1;
      end
    end
  end

  // Two zones at the minimum separation
  logic at_min_sep;

  always_comb begin
    at_min_sep = 1'b0;
    for (int z = 0; z + 1 < ZONES; z++) begin
      int gap;
      gap = int'($signed(i_zones.base[z+1])) - int'($signed(i_zones.base[z]));
      if (i_zones.valid[z] && i_zones.valid[z+1] && (gap == int'(SUB) * int'(i_cfg.min_sep))) begin
        at_min_sep = 1'b1;
      end
    end
  end

  covergroup cg_peak @(posedge i_clk);
    cp_zones: coverpoint $countones(
        i_zones.valid
    ) iff (i_rst_n && i_zone_load) {
      bins zones[] = {[0 : ZONES]};
    }
  endgroup

  cg_peak cg_peak_inst = new();

  c_zone_clip_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_zone_load && clip_first);

  c_zone_clip_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_zone_load && clip_last);

  c_zones_min_sep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_zone_load && at_min_sep);

endmodule
