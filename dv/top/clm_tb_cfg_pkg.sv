// Testbench view of the ranging settings and the register offsets
package clm_tb_cfg_pkg;
  import clm_pkg::*;

  import "DPI-C" function int clm_tb_reg(
    input string name,
    input int index
  );

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  class clm_tb_cfg;
    int kc = 4;
    int kf = 4;
    int period = 960;
    int line_count = 0;
    int seed = 'hACE1;
    bit dither_en = 0;
    int coinc_n = 2;
    int window = 8;
    int holdoff = 8;
    int blank = 0;
    int boxcar = 2;
    int cfar_k = 'h30;
    int min_sep = 16;
    bit flash = 0;
    int row_settle = RST_ROW_SETTLE;
    int sp_mode = RST_SP_MODE;
    int sp_n = RST_SP_N;
    int sp_win = RST_SP_WIN;
    int bl_mode = RST_BL_MODE;
    int bl_radius = RST_BL_RADIUS;
    int bl_shift = RST_BL_SHIFT;
    int bl_tol = RST_BL_TOL;
    int bl_src_min = RST_BL_SRC_MIN;
    int walk[WALK_ENTRIES];
    // Per pixel, p = row * NUM_CH + channel, so that line mode uses entries
    // 0 to NUM_CH - 1
    int mask[PIXELS];
    int t0[PIXELS];
    int cal[PIXELS];

    function new();
      foreach (mask[c]) begin
        mask[c] = (1 << SPADS) - 1;
        t0[c]   = 0;
        cal[c]  = 0;
      end
      foreach (walk[i]) walk[i] = 0;
    endfunction

    function clm_tb_cfg copy();
      copy = new();
      copy.kc = kc;
      copy.kf = kf;
      copy.period = period;
      copy.line_count = line_count;
      copy.seed = seed;
      copy.dither_en = dither_en;
      copy.coinc_n = coinc_n;
      copy.window = window;
      copy.holdoff = holdoff;
      copy.blank = blank;
      copy.boxcar = boxcar;
      copy.cfar_k = cfar_k;
      copy.min_sep = min_sep;
      copy.flash = flash;
      copy.row_settle = row_settle;
      copy.sp_mode = sp_mode;
      copy.sp_n = sp_n;
      copy.sp_win = sp_win;
      copy.bl_mode = bl_mode;
      copy.bl_radius = bl_radius;
      copy.bl_shift = bl_shift;
      copy.bl_tol = bl_tol;
      copy.bl_src_min = bl_src_min;
      copy.walk = walk;
      copy.mask = mask;
      copy.t0 = t0;
      copy.cal = cal;
    endfunction

    // Same clamp as an apply, so the model always sees active values
    function void clamp_all();
      kc = clamp(kc, 1, 255);
      kf = clamp(kf, 1, 255);
      period = clamp(period, PERIOD_MIN, 65535);
      seed = (seed & 'hFFFF) == 0 ? 1 : seed & 'hFFFF;
      coinc_n = clamp(coinc_n, 1, SPADS);
      window = clamp(window, 2, WIN_MAX);
      holdoff = clamp(holdoff, HOLDOFF_MIN, HOLDOFF_MAX);
      blank = clamp(blank, 0, GATE_BINS - 1);
      boxcar = clamp(boxcar, 1, 4);
      cfar_k = cfar_k & 'hFF;
      min_sep = clamp(min_sep, 8, 63);
      row_settle = row_settle & 'hFF;
      sp_mode = clamp(sp_mode & 'h3, 0, 2);
      sp_n = clamp(sp_n & 'h1F, 1, SPADS);
      sp_win = clamp(sp_win & 'hF, 0, SP_WIN_MAX);
      bl_mode = clamp(bl_mode & 'h3, 0, 2);
      bl_radius = clamp(bl_radius & 'h3, 1, BL_RADIUS_MAX);
      bl_shift = clamp(bl_shift & 'hF, 1, BL_SHIFT_MAX);
      bl_tol = bl_tol & 'hFF;
      bl_src_min = bl_src_min & ((1 << INTENSITY_W) - 1);
      if (ROWS == 1) flash = 0;
    endfunction

    // Rows of a line and its shots
    function int rows();
      return flash ? ROWS : 1;
    endfunction

    function int coarse_shots();
      return rows() * kc;
    endfunction

    function int shots();
      return rows() * (kc + kf);
    endfunction

    function int records();
      return rows() * NUM_CH;
    endfunction

    function int line_beats();
      return records() * ZONES;
    endfunction

    // Row served by shot k, and the shot's index among its row's own shots
    function int shot_row(int k);
      return flash ? k % ROWS : 0;
    endfunction

    function int row_shot(int k);
      return k / rows();
    endfunction

    // Small random walk table and channel offsets
    function void randomize_cal();
      int value;
      value = int'($urandom_range(0, 200)) - 100;
      foreach (walk[i]) begin
        walk[i] = value;
        value   = value + int'($urandom_range(0, 60)) - 20;
      end
      foreach (cal[c]) cal[c] = int'($urandom_range(0, 2000)) - 1000;
    endfunction

    // Whole legal configuration, the period and the line count aside
    function void draw_random();
      int small_n;
      small_n = SPADS < 4 ? SPADS : 4;
      kc = $urandom_range(1, 8);
      kf = $urandom_range(1, 8);
      seed = $urandom_range(1, 65535);
      dither_en = $urandom_range(0, 1);
      coinc_n = $urandom_range(0, 1) ? $urandom_range(1, small_n) : $urandom_range(1, SPADS);
      window = $urandom_range(2, WIN_MAX);
      holdoff = $urandom_range(HOLDOFF_MIN, HOLDOFF_MAX);
      blank = $urandom_range(0, 4) == 0 ? 0 : $urandom_range(0, 800);
      boxcar = $urandom_range(1, 4);
      cfar_k = $urandom_range(0, 'h80);
      min_sep = $urandom_range(8, 63);

      // Masks keep at least N SPADs
      foreach (mask[c]) begin
        mask[c] = $urandom_range(0, 3) == 0 ? (1 << SPADS) - 1 : $urandom & ((1 << SPADS) - 1);
        while ($countones(mask[c]) < coinc_n) mask[c] |= 1 << $urandom_range(0, SPADS - 1);
        case ($urandom_range(
            0, 9
        ))
          0: t0[c] = 0;
          1: t0[c] = 1023;
          default: t0[c] = $urandom_range(0, 1023);
        endcase
      end

      // Smooth tables, or any 16-bit value
      randomize_cal();
      if ($urandom_range(0, 2) == 0)
        foreach (walk[i]) walk[i] = int'($urandom_range(0, 65535)) - 32768;
      if ($urandom_range(0, 2) == 0)
        foreach (cal[c]) cal[c] = int'($urandom_range(0, 65535)) - 32768;
    endfunction
  endclass

endpackage
