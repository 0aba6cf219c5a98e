// Sizes and the peak candidate shared by the zone finder and its parts

package clm_peak_pkg;
  import clm_pkg::*;

  localparam int unsigned POS_W = COARSE_W;
  localparam int unsigned Y_W = BIN_W + 2;
  localparam int unsigned REL_W = POS_W + 2;
  localparam int unsigned THR_W = 20;

  // A boxcar sum and its position, zero where there is no peak
  typedef struct packed {
    logic [POS_W-1:0] pos;
    logic [Y_W-1:0]   y;
  } cand_t;

endpackage
