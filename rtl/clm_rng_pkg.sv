// Sizes and the zone summary shared by the two stages of a ranging lane

package clm_rng_pkg;
  import clm_pkg::*;

  // Channel index within a lane, sized for lane 0, which has the most channels
  localparam int unsigned LANE_CH = (NUM_CH + LANES - 1) / LANES;
  localparam int unsigned LCH_W = (LANE_CH > 1) ? $clog2(LANE_CH) : 1;

  // Zone stream
  localparam int unsigned BEATS = DATA_BINS / LANE_BINS;
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS);
  localparam int unsigned DATA_W = $clog2(DATA_BINS);
  localparam int unsigned GRP_W = 19;

  // Two valid zones in flight plus the invalid zones of up to two channels
  localparam int unsigned CREDITS = 6;
  localparam int unsigned QUEUE_W = $clog2(CREDITS + 1);

  // One zone as stage A hands it to stage B
  typedef struct packed {
    logic                  inv;
    logic                  flash;
    logic [ROW_W-1:0]      row;
    logic [LCH_W-1:0]      lch;
    logic [ZONE_W-1:0]     z;
    logic                  half;
    logic                  parity;
    logic [BASE_W-1:0]     base;
    logic [1:0]            grp_ok;
    logic [1:0][GRP_W-1:0] grp_sum;
    logic                  sat;
    logic                  found;
    logic [DATA_W-1:0]     peak;
  } summary_t;

endpackage
