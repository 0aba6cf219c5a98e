// Build parameters, widths and the structs passed between units

`ifndef CLM_NUM_CH
`define CLM_NUM_CH 16
`endif
`ifndef CLM_SPADS
`define CLM_SPADS 16
`endif
`ifndef CLM_WIN_MAX
`define CLM_WIN_MAX 32
`endif
`ifndef CLM_ZONES
`define CLM_ZONES 2
`endif
`ifndef CLM_ROWS
`define CLM_ROWS 4
`endif

package clm_pkg;

  // Build
  localparam int unsigned NUM_CH = `CLM_NUM_CH;
  localparam int unsigned SPADS = `CLM_SPADS;
  localparam int unsigned WIN_MAX = `CLM_WIN_MAX;
  localparam int unsigned ZONES = `CLM_ZONES;
  localparam int unsigned ROWS = `CLM_ROWS;

  // Time base
  localparam int unsigned SUB = 8;
  localparam int unsigned SUB_W = 3;
  localparam int unsigned GATE_CYCLES = 768;
  localparam int unsigned GATE_BINS = GATE_CYCLES * SUB;
  localparam int unsigned COARSE_W = 10;
  localparam int unsigned FINE_W = 13;
  localparam int unsigned HOLDOFF_MIN = 8;
  localparam int unsigned HOLDOFF_MAX = 32;
  localparam int unsigned T0_W = 10;
  localparam int unsigned DITHER_W = 8;
  localparam int unsigned PERIOD_MIN = 960;

  // Widths derived from the build
  localparam int unsigned CH_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int unsigned SPAD_CNT_W = $clog2(SPADS + 1);
  localparam int unsigned WIN_W = $clog2(WIN_MAX + 1);
  localparam int unsigned ZONE_W = (ZONES > 1) ? $clog2(ZONES) : 1;
  localparam int unsigned SINGLES_W = $clog2(SPADS * SUB + 1);

  // Flash mode
  // Rows travel in a two-bit field in every build, so the record and the
  // descriptors keep one layout. ROW_BITS is zero when ROWS is 1.
  localparam int unsigned ROW_W = 2;
  localparam int unsigned ROW_BITS = $clog2(ROWS);
  localparam int unsigned PIXELS = ROWS * NUM_CH;
  localparam int unsigned PIX_W = (PIXELS > 1) ? $clog2(PIXELS) : 1;
  localparam int unsigned SETTLE_W = 8;

  // Spatial coincidence
  // A usable neighbour's T0 is at most SKEW_MAX fine bins from ours, so its
  // gate beats run at most four cycles from ours. SP_DELAY covers those four
  // cycles, the neighbour's flag stages and our lookup, and SP_HIST beats of
  // each neighbour's flags are kept for the lookup.
  localparam int unsigned SKEW_MAX = 32;
  localparam int unsigned SP_DELAY = 9;
  localparam int unsigned SP_HIST = 16;
  localparam int unsigned SP_WIN_MAX = 8;
  localparam int unsigned SP_MODE_W = 2;
  localparam int unsigned SP_WIN_W = 4;
  localparam int unsigned NBR_LO = 0;
  localparam int unsigned NBR_HI = 1;

  // Blooming suppression
  // A pixel is final only once the pixels up to BL_RADIUS channels after it
  // are ranged, and that tail is why a build holds at most LOAD_MAX channel
  // zones.
  localparam int unsigned BL_RADIUS_MAX = 2;
  localparam int unsigned BL_MODE_W = 2;
  localparam int unsigned BL_RADIUS_W = 2;
  localparam int unsigned BL_SHIFT_W = 4;
  localparam int unsigned BL_SHIFT_MAX = 8;
  localparam int unsigned BL_TOL_W = 8;
  localparam int unsigned LOAD_MAX = 64;

  // Coarse histogram
  localparam int unsigned BIN_W = 8;
  localparam int unsigned WORD_BINS = 8;
  localparam int unsigned WORD_W = WORD_BINS * BIN_W;
  localparam int unsigned CH_WORDS = GATE_CYCLES / WORD_BINS;
  localparam int unsigned CH_ADDR_W = 7;
  localparam int unsigned BANK_ADDR_W = CH_ADDR_W + ROW_BITS;
  localparam int unsigned WORD_SUM_W = 11;
  localparam int unsigned TOTAL_W = 18;

  // Zones and fine histogram
  localparam int unsigned ZONE_BINS = 96;
  localparam int unsigned GUARD_BINS = 32;
  localparam int unsigned DATA_BINS = 64;
  localparam int unsigned ZONE_IDX_W = 7;
  localparam int unsigned BASE_W = 14;
  localparam int unsigned AMB_W = 24;
  localparam int unsigned LANES = 2;
  localparam int unsigned LANE_BINS = 4;

  // Ranging arithmetic
  localparam int unsigned LN_FRAC = 12;
  localparam int unsigned R_W = 16;
  localparam int unsigned INTENSITY_W = 17;
  localparam int unsigned RANGE_W = 22;
  localparam int unsigned RANGE_FRAC = 8;
  localparam int unsigned WIDTH_W = 7;
  localparam int unsigned CONF_W = 7;
  localparam int unsigned WALK_ENTRIES = 32;
  localparam int unsigned WALK_W = 16;
  localparam int unsigned CAL_W = 16;

  // Output
  localparam int unsigned BEAT_W = 64;
  localparam int unsigned LINE_BEATS = NUM_CH * ZONES;
  localparam int unsigned FLASH_BEATS = PIXELS * ZONES;
  localparam int unsigned FIFO_BEATS = 2 * FLASH_BEATS;
  localparam int unsigned CREDIT_W = $clog2(2 * PIXELS + 1);

  // Register interface
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // AXI4 histogram master
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 128;

  // Histogram readout
  localparam int unsigned DMA_BURST_MAX = 16;
  localparam int unsigned DMA_OUTSTANDING = 8;
  localparam int unsigned DMA_CH_BYTES = CH_WORDS * WORD_W / 8;
  localparam int unsigned DMA_ALIGN_W = 4;

  typedef enum logic [1:0] {
    DMA_OK      = 2'd0,
    DMA_SLVERR  = 2'd1,
    DMA_DECERR  = 2'd2,
    DMA_OVERRUN = 2'd3
  } dma_err_e;

  // Capture settings, taken at the arm
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [NUM_CH-1:0]     mask;
  } dma_cfg_t;

  typedef struct packed {
    logic                  busy;
    logic                  done;
    dma_err_e              err;
    logic [AXI_ADDR_W-1:0] addr;
  } dma_status_t;

  // Statistics
  // A period holds at most 65535 lines of 510 shots per pixel. Singles can
  // then reach 65535 x 510 x ROWS x 768 x 16 x 8 and accepts
  // 65535 x 510 x ROWS x 768, so a flash line needs ROW_BITS more.
  localparam int unsigned STAT_PERIOD_W = 16;
  localparam int unsigned STAT_THR_W = 16;
  localparam int unsigned STAT_SINGLES_W = 42 + ROW_BITS;
  localparam int unsigned STAT_ACCEPTS_W = 35 + ROW_BITS;
  localparam int unsigned STAT_NORET_W = 16 + ROW_BITS;
  localparam int unsigned STAT_SAT_W = 18 + ROW_BITS;
  localparam int unsigned STAT_COUNT_W = 16;

  typedef struct packed {
    logic [STAT_SINGLES_W-1:0] singles;
    logic [STAT_ACCEPTS_W-1:0] accepts;
    logic [STAT_NORET_W-1:0]   noret;
    logic [STAT_SAT_W-1:0]     sat;
  } stat_snap_t;

  typedef struct packed {
    logic [STAT_THR_W-1:0] sat;
    logic [STAT_THR_W-1:0] noret;
  } stat_thr_t;

  // Reset distribution depth
  localparam int unsigned RST_STAGES = 2;

  // Phase of the line a shot or gate belongs to
  // In flash mode first and last mark the row's own first and last shot of
  // the phase, so each row sees a line-mode phase of its own.
  typedef struct packed {
    logic flash;
    logic [ROW_W-1:0] row;
    logic coarse;
    logic first;
    logic last;
    logic parity;
  } phase_t;

  // Sequencer to every front end, valid in the fire cycle
  typedef struct packed {
    logic fire;
    logic [SUB_W-1:0] sub;
    phase_t phase;
  } shot_t;

  // Front end to coincidence, one beat per aligned gate cycle
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [COARSE_W-1:0] coarse;
    logic [SPADS-1:0][SUB-1:0] hits;
    phase_t phase;
  } gate_t;

  // Coincidence to the accumulators, fixed latency after gate_t
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [COARSE_W-1:0] coarse;
    logic hit;
    logic [SUB_W-1:0] sub;
    phase_t phase;
  } event_t;

  // Raw coincidence flags of one gate beat, sent to both neighbours
  typedef struct packed {
    logic valid;
    logic [COARSE_W-1:0] coarse;
    logic [SUB-1:0] flag;
  } sp_flag_t;

  // Statistics counts of one channel, one per gate beat
  typedef struct packed {
    logic valid;
    logic parity;
    logic accept;
    logic [SINGLES_W-1:0] singles;
  } stat_cnt_t;

  // Zone decision of one channel, zones in range order
  typedef struct packed {
    logic [ZONES-1:0] valid;
    logic [ZONES-1:0][BASE_W-1:0] base;
  } zone_set_t;

  // Ranged buffer of one channel as handed to a lane
  typedef struct packed {
    logic flash;
    logic [ROW_W-1:0] row;
    logic parity;
    zone_set_t zones;
    logic [ZONES-1:0][BIN_W-1:0] guard_sum;
  } fine_info_t;

  // One lane result, one per zone
  typedef struct packed {
    logic flash;
    logic [ROW_W-1:0] row;
    logic [CH_W-1:0] chan;
    logic [1:0] echo;
    logic parity;
    logic valid;
    logic saturated;
    logic [RANGE_W-1:0] range;
    logic [INTENSITY_W-1:0] intensity;
    logic [WIDTH_W-1:0] width;
    logic [CONF_W-1:0] conf;
  } lane_res_t;

  // Echo of the row being ranged, as blooming suppression holds it
  typedef struct packed {
    logic valid;
    logic source;
    logic [RANGE_W-1:0] range;
    logic [INTENSITY_W-1:0] intensity;
  } bl_echo_t;

  // Echo with its channel and zone slot, in the unit's queue and compare
  typedef struct packed {
    logic [CH_W-1:0] chan;
    logic [ZONE_W-1:0] zone;
    bl_echo_t echo;
  } bl_slot_t;

  // Final pixel, handed to the record packer in pixel order
  typedef struct packed {
    logic parity;
    logic [ROW_W-1:0] row;
    logic [CH_W-1:0] chan;
    logic [ZONES-1:0] mark;
    logic clear;
  } bl_final_t;

  // Record beat on the stream, one per zone and pixel
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [4:0] chan;
    logic [1:0] echo;
    logic valid;
    logic saturated;
    logic [RANGE_W-1:0] range;
    logic [INTENSITY_W-1:0] intensity;
    logic [WIDTH_W-1:0] width;
    logic [CONF_W-1:0] conf;
  } beat_t;

  // Active ranging configuration, changed only by an apply
  typedef struct packed {
    logic [7:0] kc;
    logic [7:0] kf;
    logic [15:0] period;
    logic [15:0] line_count;
    logic [15:0] seed;
    logic dither_en;
    logic [4:0] coinc_n;
    logic [5:0] window;
    logic [5:0] holdoff;
    logic [FINE_W-1:0] blank;
    logic [2:0] boxcar;
    logic [7:0] cfar_k;
    logic [5:0] min_sep;
    logic flash;
    logic [SETTLE_W-1:0] row_settle;
    logic [SP_MODE_W-1:0] sp_mode;
    logic [4:0] sp_n;
    logic [SP_WIN_W-1:0] sp_win;
    logic [BL_MODE_W-1:0] bl_mode;
    logic [BL_RADIUS_W-1:0] bl_radius;
    logic [BL_SHIFT_W-1:0] bl_shift;
    logic [BL_TOL_W-1:0] bl_tol;
    logic [INTENSITY_W-1:0] bl_src_min;
  } cfg_t;

  // Active per-pixel configuration
  typedef struct packed {
    logic [SPADS-1:0] mask;
    logic [T0_W-1:0]  t0;
    logic [CAL_W-1:0] cal;
  } ch_cfg_t;

  typedef logic [WALK_ENTRIES-1:0][WALK_W-1:0] walk_t;

  // Interrupt sources
  typedef enum int unsigned {
    IRQ_LINE = 0,
    IRQ_DONE = 1,
    IRQ_DMA  = 2,
    IRQ_STAT = 3
  } irq_bit_e;
  localparam int unsigned IRQ_W = 4;

  // Register map, byte offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_PIX_ROW = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_SPATIAL = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_LINE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_PERIOD = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_LINE_COUNT = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_DITHER = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_COINC = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_BLANK = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_PEAK = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_FLASH = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_PERIOD = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_STATUS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_ALARM_NORET = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_ALARM_SAT = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_BLOOM = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_BLOOM_SRC = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_DMA_BASE = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_DMA_MASK = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_DMA_CTRL = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_DMA_STATUS = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_DMA_ADDR = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_WALK = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_CH = 12'h400;
  localparam int unsigned REG_CH_STRIDE = 32;
  localparam logic [4:0] REG_CH_MASK = 5'h00;
  localparam logic [4:0] REG_CH_T0 = 5'h04;
  localparam logic [4:0] REG_CH_CAL = 5'h08;
  localparam logic [4:0] REG_CH_ALARM = 5'h0C;
  localparam logic [4:0] REG_CH_SINGLES = 5'h10;
  localparam logic [4:0] REG_CH_ACCEPTS = 5'h14;
  localparam logic [APB_ADDR_W-1:0] REG_ST = 12'h800;
  localparam logic [4:0] REG_ST_SINGLES_LO = 5'h00;
  localparam logic [4:0] REG_ST_SINGLES_HI = 5'h04;
  localparam logic [4:0] REG_ST_ACCEPTS_LO = 5'h08;
  localparam logic [4:0] REG_ST_ACCEPTS_HI = 5'h0C;
  localparam logic [4:0] REG_ST_NORET = 5'h10;
  localparam logic [4:0] REG_ST_SAT = 5'h14;
  localparam logic [4:0] REG_ST_AMBIENT = 5'h18;

  localparam logic [31:0] ID_VALUE = 32'h434C_4D01;

  // Reset values of the staged settings
  localparam logic [7:0] RST_KC = 8'd8;
  localparam logic [7:0] RST_KF = 8'd32;
  localparam logic [15:0] RST_PERIOD = 16'd960;
  localparam logic [15:0] RST_SEED = 16'hACE1;
  localparam logic [4:0] RST_COINC_N = 5'd2;
  localparam logic [5:0] RST_WINDOW = 6'd8;
  localparam logic [5:0] RST_HOLDOFF = 6'd8;
  localparam logic [2:0] RST_BOXCAR = 3'd2;
  localparam logic [7:0] RST_CFAR_K = 8'h30;
  localparam logic [5:0] RST_MIN_SEP = 6'd16;
  localparam logic [SETTLE_W-1:0] RST_ROW_SETTLE = 8'd16;
  localparam logic [SP_MODE_W-1:0] RST_SP_MODE = 2'd0;
  localparam logic [4:0] RST_SP_N = 5'd2;
  localparam logic [SP_WIN_W-1:0] RST_SP_WIN = 4'd4;
  localparam logic [BL_MODE_W-1:0] RST_BL_MODE = 2'd0;
  localparam logic [BL_RADIUS_W-1:0] RST_BL_RADIUS = 2'd1;
  localparam logic [BL_SHIFT_W-1:0] RST_BL_SHIFT = 4'd2;
  localparam logic [BL_TOL_W-1:0] RST_BL_TOL = 8'd4;
  localparam logic [INTENSITY_W-1:0] RST_BL_SRC_MIN = 17'h08000;

  // Dither generator, x^16 + x^14 + x^13 + x^11 + 1 in Galois form
  localparam logic [15:0] LFSR_TAPS = 16'hB400;

  // Ambient reciprocal, round(2^24 / (768 - 16 * ZONES))
  localparam int unsigned AMB_RECIP = (ZONES == 1) ? 22310 : (ZONES == 2) ? 22795 : 23302;
  localparam int unsigned AMB_SHIFT = 16;

endpackage
