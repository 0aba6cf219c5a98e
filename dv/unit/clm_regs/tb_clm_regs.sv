// Register file testbench with its own field model
module tb_clm_regs;
  import clm_pkg::*;

  import "DPI-C" function int clm_off_id();
  import "DPI-C" function int clm_off_build();
  import "DPI-C" function int clm_off_ctrl();
  import "DPI-C" function int clm_off_status();
  import "DPI-C" function int clm_off_irq_status();
  import "DPI-C" function int clm_off_irq_enable();
  import "DPI-C" function int clm_off_pix_row();
  import "DPI-C" function int clm_off_spatial();
  import "DPI-C" function int clm_off_line();
  import "DPI-C" function int clm_off_period();
  import "DPI-C" function int clm_off_line_count();
  import "DPI-C" function int clm_off_dither();
  import "DPI-C" function int clm_off_coinc();
  import "DPI-C" function int clm_off_blank();
  import "DPI-C" function int clm_off_peak();
  import "DPI-C" function int clm_off_flash();
  import "DPI-C" function int clm_off_stat_period();
  import "DPI-C" function int clm_off_stat_status();
  import "DPI-C" function int clm_off_alarm_noret();
  import "DPI-C" function int clm_off_alarm_sat();
  import "DPI-C" function int clm_off_bloom();
  import "DPI-C" function int clm_off_bloom_src();
  import "DPI-C" function int clm_off_dma_base();
  import "DPI-C" function int clm_off_dma_mask();
  import "DPI-C" function int clm_off_dma_ctrl();
  import "DPI-C" function int clm_off_dma_status();
  import "DPI-C" function int clm_off_dma_addr();
  import "DPI-C" function int clm_off_walk(input int i);
  import "DPI-C" function int clm_walk_entries();
  import "DPI-C" function int clm_off_ch_mask(input int c);
  import "DPI-C" function int clm_off_ch_t0(input int c);
  import "DPI-C" function int clm_off_ch_cal(input int c);
  import "DPI-C" function int clm_off_ch_singles(input int c);
  import "DPI-C" function int clm_off_ch_accepts(input int c);
  import "DPI-C" function int clm_off_ch_alarm(input int c);
  import "DPI-C" function int clm_ch_stride();
  import "DPI-C" function int clm_off_st_singles_lo(input int c);
  import "DPI-C" function int clm_off_st_singles_hi(input int c);
  import "DPI-C" function int clm_off_st_accepts_lo(input int c);
  import "DPI-C" function int clm_off_st_accepts_hi(input int c);
  import "DPI-C" function int clm_off_st_noret(input int c);
  import "DPI-C" function int clm_off_st_sat(input int c);
  import "DPI-C" function int clm_off_st_ambient(input int c);
  import "DPI-C" function int unsigned clm_id_value();
  import "DPI-C" function int clm_build_num_ch_shift();
  import "DPI-C" function int clm_build_spads_shift();
  import "DPI-C" function int clm_build_win_max_shift();
  import "DPI-C" function int clm_build_zones_shift();
  import "DPI-C" function int clm_build_rows_shift();
  import "DPI-C" function int unsigned clm_pix_row_mask();
  import "DPI-C" function int unsigned clm_flash_mode();
  import "DPI-C" function int clm_flash_row_settle_shift();
  import "DPI-C" function int unsigned clm_ctrl_en();
  import "DPI-C" function int unsigned clm_ctrl_update();
  import "DPI-C" function int unsigned clm_ctrl_cnt_clr();
  import "DPI-C" function int unsigned clm_status_busy();
  import "DPI-C" function int unsigned clm_status_upd_pending();
  import "DPI-C" function int clm_status_lines_shift();
  import "DPI-C" function int unsigned clm_irq_line();
  import "DPI-C" function int unsigned clm_irq_done();
  import "DPI-C" function int unsigned clm_irq_dma();
  import "DPI-C" function int unsigned clm_irq_stat();
  import "DPI-C" function int unsigned clm_stat_status_periods_mask();
  import "DPI-C" function int clm_ch_alarm_noret_shift();
  import "DPI-C" function int clm_ch_alarm_sat_shift();
  import "DPI-C" function int unsigned clm_dma_ctrl_arm();
  import "DPI-C" function int unsigned clm_dma_status_busy();
  import "DPI-C" function int unsigned clm_dma_status_done();
  import "DPI-C" function int clm_dma_status_err_shift();
  import "DPI-C" function int unsigned clm_dma_status_err_mask();
  import "DPI-C" function int clm_spatial_mode_shift();
  import "DPI-C" function int unsigned clm_spatial_mode_mask();
  import "DPI-C" function int clm_spatial_n_shift();
  import "DPI-C" function int unsigned clm_spatial_n_mask();
  import "DPI-C" function int clm_spatial_win_shift();
  import "DPI-C" function int unsigned clm_spatial_win_mask();
  import "DPI-C" function int clm_bloom_mode_shift();
  import "DPI-C" function int unsigned clm_bloom_mode_mask();
  import "DPI-C" function int clm_bloom_radius_shift();
  import "DPI-C" function int unsigned clm_bloom_radius_mask();
  import "DPI-C" function int clm_bloom_shift_shift();
  import "DPI-C" function int unsigned clm_bloom_shift_mask();
  import "DPI-C" function int clm_bloom_tol_shift();
  import "DPI-C" function int unsigned clm_bloom_tol_mask();
  import "DPI-C" function int clm_bloom_src_min_shift();
  import "DPI-C" function int unsigned clm_bloom_src_min_mask();
  import "DPI-C" function int clm_line_kc_shift();
  import "DPI-C" function int clm_line_kf_shift();
  import "DPI-C" function int clm_dither_seed_shift();
  import "DPI-C" function int unsigned clm_dither_en();
  import "DPI-C" function int clm_coinc_n_shift();
  import "DPI-C" function int clm_coinc_window_shift();
  import "DPI-C" function int clm_coinc_holdoff_shift();
  import "DPI-C" function int clm_peak_boxcar_shift();
  import "DPI-C" function int clm_peak_cfar_k_shift();
  import "DPI-C" function int clm_peak_min_sep_shift();

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned MAX_FIELDS = 57 + 3 * ROWS * NUM_CH;
  localparam int unsigned MAX_PLAINS = 40;
  localparam int unsigned HISTORY = 8;

  // Clock and reset distribution as in the top level
  logic clk = 1'b0;
  logic rst_pin;
  logic rst_n;
  logic port_rst_n;

  always #5 clk = ~clk;

  clm_tb_reset u_reset (
      .i_clk       (clk),
      .i_rst_pin   (rst_pin),
      .o_rst_n     (rst_n),
      .o_port_rst_n(port_rst_n)
  );

  // DUT
  logic                                             psel;
  logic                                             penable;
  logic                                             pwrite;
  logic        [   APB_ADDR_W-1:0]                  paddr;
  logic        [   APB_DATA_W-1:0]                  pwdata;
  logic        [ APB_DATA_W/8-1:0]                  pstrb;
  logic        [   APB_DATA_W-1:0]                  prdata;
  logic                                             pready;
  logic                                             pslverr;
  logic                                             apply;
  logic                                             upd_pending;
  logic                                             mode_change;
  logic                                             enable;
  logic                                             enable_clr;
  logic                                             busy;
  logic        [        IRQ_W-1:0]                  irq_event;
  logic                                             irq;
  cfg_t                                             cfg;
  walk_t                                            walk;
  ch_cfg_t     [         ROWS-1:0][NUM_CH-1:0]      pix_cfg;
  logic        [         ROWS-1:0][NUM_CH-1:0][1:0] sp_usable;
  logic                                             cnt_clr;
  logic        [       NUM_CH-1:0][      31:0]      singles;
  logic        [       NUM_CH-1:0][      31:0]      accepts;
  dma_cfg_t                                         dma_cfg;
  logic                                             dma_arm;
  dma_status_t                                      dma_status;
  logic        [STAT_PERIOD_W-1:0]                  stat_period;
  logic                                             stat_restart;
  stat_thr_t   [       NUM_CH-1:0]                  stat_thr;
  logic        [       NUM_CH-1:0]                  alarm_clr_noret;
  logic        [       NUM_CH-1:0]                  alarm_clr_sat;
  stat_snap_t  [       NUM_CH-1:0]                  stat_snap;
  logic        [       NUM_CH-1:0][ AMB_W-1:0]      stat_ambient;
  logic        [       NUM_CH-1:0]                  alarm_noret;
  logic        [       NUM_CH-1:0]                  alarm_sat;
  logic        [ STAT_COUNT_W-1:0]                  stat_periods;

  clm_regs u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_port_rst_n     (port_rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pstrb          (pstrb),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .i_apply          (apply),
      .o_upd_pending    (upd_pending),
      .o_mode_change    (mode_change),
      .o_enable         (enable),
      .i_enable_clr     (enable_clr),
      .i_busy           (busy),
      .i_irq_event      (irq_event),
      .o_irq            (irq),
      .o_cfg            (cfg),
      .o_walk           (walk),
      .o_pix_cfg        (pix_cfg),
      .o_sp_usable      (sp_usable),
      .o_cnt_clr        (cnt_clr),
      .i_singles        (singles),
      .i_accepts        (accepts),
      .o_dma_cfg        (dma_cfg),
      .o_dma_arm        (dma_arm),
      .i_dma_status     (dma_status),
      .o_stat_period    (stat_period),
      .o_stat_restart   (stat_restart),
      .o_stat_thr       (stat_thr),
      .o_alarm_clr_noret(alarm_clr_noret),
      .o_alarm_clr_sat  (alarm_clr_sat),
      .i_stat_snap      (stat_snap),
      .i_stat_ambient   (stat_ambient),
      .i_alarm_noret    (alarm_noret),
      .i_alarm_sat      (alarm_sat),
      .i_stat_periods   (stat_periods)
  );

  // Alarm bits held as the statistics unit holds them, a raise winning over a clear
  logic [NUM_CH-1:0] alarm_raise_noret;
  logic [NUM_CH-1:0] alarm_raise_sat;

  always @(posedge clk) begin
    if (!rst_n) begin
      alarm_noret <= '0;
      alarm_sat   <= '0;
    end else begin
      alarm_noret <= (alarm_noret & ~alarm_clr_noret) | alarm_raise_noret;
      alarm_sat   <= (alarm_sat & ~alarm_clr_sat) | alarm_raise_sat;
    end
  end

  // Watchdog
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle);
    end
  end

  int errors = 0;

  // A fault that fails a check in every cycle would fill the disk
  localparam int ERROR_LIMIT = 10;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
    if (errors >= ERROR_LIMIT) $fatal(1, "TEST FAILED: stopped after %0d errors", errors);
  endtask

  function automatic bit [31:0] strobed(bit [31:0] data, bit [3:0] strb);
    for (int lane = 0; lane < 4; lane++) begin
      if (!strb[lane]) data[8*lane+:8] = '0;
    end
    return data;
  endfunction

  // Requests passed on in the access phase, checked in every cycle
  typedef struct packed {
    logic [STAT_PERIOD_W-1:0] stat_period;
    dma_cfg_t dma_cfg;
    stat_thr_t [NUM_CH-1:0] stat_thr;
  } outputs_t;

  int off_dma_ctrl;
  int off_stat_period;
  int off_alarm_noret;
  int off_alarm_sat;
  int arm_pulses = 0;
  int arm_cycle = -1;
  int restart_pulses = 0;
  int restart_cycle = -1;
  int clr_pulses = 0;
  int clr_cycle = -1;
  outputs_t seen[HISTORY];

  always @(negedge clk) begin
    bit wr;
    bit expect_arm;
    bit expect_restart;
    bit [NUM_CH-1:0] expect_noret;
    bit [NUM_CH-1:0] expect_sat;
    wr = psel && penable && pwrite && pready === 1'b1;
    expect_arm = wr && int'(paddr) == off_dma_ctrl && pstrb[0] && pwdata[0] && !dma_status.busy;
    expect_restart = wr && int'(paddr) == off_stat_period;
    expect_noret = (wr && int'(paddr) == off_alarm_noret) ? NUM_CH'(strobed(pwdata, pstrb)) : '0;
    expect_sat = (wr && int'(paddr) == off_alarm_sat) ? NUM_CH'(strobed(pwdata, pstrb)) : '0;
    if (dma_arm !== expect_arm) fail($sformatf("cycle %0d: o_dma_arm %0b", cycle, dma_arm));
    if (stat_restart !== expect_restart) begin
      fail($sformatf("cycle %0d: o_stat_restart %0b", cycle, stat_restart));
    end
    if (alarm_clr_noret !== expect_noret) begin
      fail(
          $sformatf(
          "cycle %0d: o_alarm_clr_noret 0x%0h, expected 0x%0h", cycle, alarm_clr_noret, expect_noret
          ));
    end
    if (alarm_clr_sat !== expect_sat) begin
      fail($sformatf(
           "cycle %0d: o_alarm_clr_sat 0x%0h, expected 0x%0h", cycle, alarm_clr_sat, expect_sat));
    end
    if (dma_arm === 1'b1) begin
      arm_pulses++;
      arm_cycle = cycle;
    end
    if (stat_restart === 1'b1) begin
      restart_pulses++;
      restart_cycle = cycle;
    end
    if (alarm_clr_noret != '0 || alarm_clr_sat != '0) begin
      clr_pulses++;
      clr_cycle = cycle;
    end
    seen[cycle%HISTORY] = '{stat_period, dma_cfg, stat_thr};
  end

  // Field model, written from the register tables of the interface
  // A per-pixel field has its row, and the channel block shows the fields of
  // the row in PIX_ROW. Global fields have row -1.
  typedef struct {
    string name;
    int row;
    int offset;
    int shift;
    int width;
    longint low;
    longint high;
    longint reset;
    longint staged;
    longint active;
  } field_t;

  field_t fields[MAX_FIELDS];
  int num_fields = 0;
  int first_walk;
  int first_ch;
  int mode_field = -1;
  int settle_field = -1;
  int sp_mode_field = -1;
  int sp_n_field = -1;
  int sp_win_field = -1;
  int bl_mode_field = -1;
  int bl_radius_field = -1;
  int bl_shift_field = -1;
  int bl_tol_field = -1;
  int bl_src_min_field = -1;
  int model_pix_row = 0;

  function automatic void add_field(string name, int offset, int shift, int width, longint low,
                                    longint high, longint reset, int row = -1);
    if (num_fields >= MAX_FIELDS) $fatal(1, "testbench: more than %0d fields", MAX_FIELDS);
    fields[num_fields] = '{name, row, offset, shift, width, low, high, reset, reset, reset};
    num_fields++;
  endfunction

  // Field seen at an offset with the current PIX_ROW
  function automatic bit field_here(int i, int offset);
    return fields[i].offset == offset && (fields[i].row < 0 || fields[i].row == model_pix_row);
  endfunction

  function automatic int shift_of(int unsigned mask);
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (mask[bit_index]) return bit_index;
    end
    return -1;
  endfunction

  function automatic void build_fields();
    add_field("KC", clm_off_line(), clm_line_kc_shift(), 8, 1, 255, 8);
    add_field("KF", clm_off_line(), clm_line_kf_shift(), 8, 1, 255, 32);
    add_field("P", clm_off_period(), 0, 16, 960, 65535, 960);
    add_field("LINE_COUNT", clm_off_line_count(), 0, 16, 0, 65535, 0);
    add_field("SEED", clm_off_dither(), clm_dither_seed_shift(), 16, 1, 65535, 'hACE1);
    add_field("DITHER_EN", clm_off_dither(), shift_of(clm_dither_en()), 1, 0, 1, 0);
    add_field("N", clm_off_coinc(), clm_coinc_n_shift(), 5, 1, SPADS, 2);
    add_field("WINDOW", clm_off_coinc(), clm_coinc_window_shift(), 6, 2, WIN_MAX, 8);
    add_field("HOLDOFF", clm_off_coinc(), clm_coinc_holdoff_shift(), 6, 8, 32, 8);
    add_field("BLANK", clm_off_blank(), 0, 13, 0, 6143, 0);
    add_field("BOXCAR", clm_off_peak(), clm_peak_boxcar_shift(), 3, 1, 4, 2);
    add_field("CFAR_K", clm_off_peak(), clm_peak_cfar_k_shift(), 8, 0, 255, 'h30);
    add_field("MIN_SEP", clm_off_peak(), clm_peak_min_sep_shift(), 6, 8, 63, 16);
    // MODE reads 0 and ignores writes without flash mode, as an undefined bit
    if (ROWS > 1) begin
      mode_field = num_fields;
      add_field("MODE", clm_off_flash(), shift_of(clm_flash_mode()), 1, 0, 1, 0);
    end
    settle_field = num_fields;
    add_field("ROW_SETTLE", clm_off_flash(), clm_flash_row_settle_shift(), 8, 0, 255, 16);
    sp_mode_field = num_fields;
    add_field("SP_MODE", clm_off_spatial(), clm_spatial_mode_shift(), $countones(
              clm_spatial_mode_mask()), 0, 2, 0);
    sp_n_field = num_fields;
    add_field("SP_N", clm_off_spatial(), clm_spatial_n_shift(), $countones(clm_spatial_n_mask()), 1,
              SPADS, 2);
    sp_win_field = num_fields;
    add_field("SP_WIN", clm_off_spatial(), clm_spatial_win_shift(), $countones(
              clm_spatial_win_mask()), 0, 8, 4);
    bl_mode_field = num_fields;
    add_field("BL_MODE", clm_off_bloom(), clm_bloom_mode_shift(), $countones(clm_bloom_mode_mask()),
              0, 2, 0);
    bl_radius_field = num_fields;
    add_field("BL_RADIUS", clm_off_bloom(), clm_bloom_radius_shift(), $countones(
              clm_bloom_radius_mask()), 1, 2, 1);
    bl_shift_field = num_fields;
    add_field("BL_SHIFT", clm_off_bloom(), clm_bloom_shift_shift(), $countones(
              clm_bloom_shift_mask()), 1, 8, 2);
    bl_tol_field = num_fields;
    add_field("BL_TOL", clm_off_bloom(), clm_bloom_tol_shift(), $countones(clm_bloom_tol_mask()), 0,
              255, 4);
    bl_src_min_field = num_fields;
    add_field("BL_SRC_MIN", clm_off_bloom_src(), clm_bloom_src_min_shift(), $countones(
              clm_bloom_src_min_mask()), 0, 131071, 'h8000);
    first_walk = num_fields;
    for (int entry = 0; entry < clm_walk_entries(); entry++) begin
      add_field($sformatf("WALK[%0d]", entry), clm_off_walk(entry), 0, 16, 0, 65535, 0);
    end
    first_ch = num_fields;
    for (int row = 0; row < ROWS; row++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        add_field($sformatf("CH_MASK[%0d][%0d]", row, ch), clm_off_ch_mask(ch), 0, SPADS, 0,
                  (longint'(1) << SPADS) - 1, (longint'(1) << SPADS) - 1, row);
        add_field($sformatf("CH_T0[%0d][%0d]", row, ch), clm_off_ch_t0(ch), 0, 10, 0, 1023, 0, row);
        add_field($sformatf("CH_CAL[%0d][%0d]", row, ch), clm_off_ch_cal(ch), 0, 16, 0, 65535, 0,
                  row);
      end
    end
  endfunction

  // Read-write registers outside staging, all resetting to zero
  typedef struct {
    string name;
    int offset;
    bit [31:0] bits;
    bit [31:0] value;
  } plain_t;

  plain_t plains[MAX_PLAINS];
  int num_plains = 0;
  int plain_stat_period;
  int plain_dma_base;
  int plain_dma_mask;
  int first_alarm;

  function automatic void add_plain(string name, int offset, bit [31:0] bits);
    plains[num_plains] = '{name, offset, bits, '0};
    num_plains++;
  endfunction

  function automatic void build_plains();
    bit [31:0] thr_bits;
    thr_bits = (32'hFFFF << clm_ch_alarm_noret_shift()) | (32'hFFFF << clm_ch_alarm_sat_shift());
    plain_stat_period = num_plains;
    add_plain("STAT_PERIOD", clm_off_stat_period(), 32'h0000_FFFF);
    plain_dma_base = num_plains;
    add_plain("DMA_BASE", clm_off_dma_base(), ~32'hF);
    plain_dma_mask = num_plains;
    add_plain("DMA_MASK", clm_off_dma_mask(), 32'((longint'(1) << NUM_CH) - 1));
    first_alarm = num_plains;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      add_plain($sformatf("CH_ALARM[%0d]", ch), clm_off_ch_alarm(ch), thr_bits);
    end
    off_dma_ctrl    = clm_off_dma_ctrl();
    off_stat_period = clm_off_stat_period();
    off_alarm_noret = clm_off_alarm_noret();
    off_alarm_sat   = clm_off_alarm_sat();
  endfunction

  function automatic int find_plain(int offset);
    for (int i = 0; i < num_plains; i++) begin
      if (plains[i].offset == offset) return i;
    end
    return -1;
  endfunction

  // Outputs expected from the modelled registers
  function automatic outputs_t model_outputs();
    outputs_t result;
    result.stat_period  = STAT_PERIOD_W'(plains[plain_stat_period].value);
    result.dma_cfg.base = plains[plain_dma_base].value;
    result.dma_cfg.mask = NUM_CH'(plains[plain_dma_mask].value);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      bit [31:0] word = plains[first_alarm+ch].value;
      result.stat_thr[ch].noret = 16'(word >> clm_ch_alarm_noret_shift());
      result.stat_thr[ch].sat   = 16'(word >> clm_ch_alarm_sat_shift());
    end
    return result;
  endfunction

  task automatic check_outputs(string where);
    outputs_t expected = model_outputs();
    if (stat_period !== expected.stat_period) begin
      fail($sformatf(
           "%s: o_stat_period 0x%0h, expected 0x%0h", where, stat_period, expected.stat_period));
    end
    if (dma_cfg !== expected.dma_cfg) begin
      fail($sformatf("%s: o_dma_cfg 0x%0h, expected 0x%0h", where, dma_cfg, expected.dma_cfg));
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (stat_thr[ch] !== expected.stat_thr[ch]) begin
        fail($sformatf(
             "%s: o_stat_thr[%0d] 0x%0h, expected 0x%0h",
             where,
             ch,
             stat_thr[ch],
             expected.stat_thr[ch]
             ));
      end
    end
  endtask

  // Readout and statistics state as their units would drive it
  task automatic inputs_reset();
    dma_status   = '0;
    stat_snap    = '0;
    stat_ambient = '0;
    stat_periods = '0;
  endtask

  task automatic randomize_inputs();
    dma_status.busy = 1'($urandom());
    dma_status.done = 1'($urandom());
    dma_status.err  = dma_err_e'(2'($urandom()));
    dma_status.addr = $urandom();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      stat_snap[ch].singles = STAT_SINGLES_W'({$urandom(), $urandom()});
      stat_snap[ch].accepts = STAT_ACCEPTS_W'({$urandom(), $urandom()});
      stat_snap[ch].noret   = STAT_NORET_W'($urandom());
      stat_snap[ch].sat     = STAT_SAT_W'($urandom());
      stat_ambient[ch]      = AMB_W'($urandom());
    end
    stat_periods = STAT_COUNT_W'($urandom());
  endtask

  task automatic raise_alarms(bit [NUM_CH-1:0] noret_bits, bit [NUM_CH-1:0] sat_bits);
    @(posedge clk);
    alarm_raise_noret <= noret_bits;
    alarm_raise_sat   <= sat_bits;
    @(posedge clk);
    alarm_raise_noret <= '0;
    alarm_raise_sat   <= '0;
  endtask

  // Other modelled state
  bit model_en;
  bit model_pending;
  int unsigned model_lines;
  bit [IRQ_W-1:0] model_irq_status;
  bit [IRQ_W-1:0] model_irq_enable;

  function automatic void model_reset();
    for (int i = 0; i < num_fields; i++) begin
      fields[i].staged = fields[i].reset;
      fields[i].active = fields[i].reset;
    end
    model_en = 0;
    model_pending = 0;
    model_lines = 0;
    model_irq_status = '0;
    model_irq_enable = '0;
    model_pix_row = 0;
    for (int i = 0; i < num_plains; i++) plains[i].value = '0;
  endfunction

  function automatic longint field_mask(int i);
    return (longint'(1) << fields[i].width) - 1;
  endfunction

  function automatic bit is_staged(int offset);
    for (int i = 0; i < num_fields; i++) begin
      if (fields[i].offset == offset) return 1;
    end
    return 0;
  endfunction

  function automatic bit [31:0] staged_word(int offset);
    bit [31:0] word = '0;
    for (int i = 0; i < num_fields; i++) begin
      if (field_here(i, offset)) begin
        word |= 32'(fields[i].staged << fields[i].shift);
      end
    end
    return word;
  endfunction

  function automatic void model_apply();
    for (int i = 0; i < num_fields; i++) begin
      longint value = fields[i].staged;
      if (value < fields[i].low) value = fields[i].low;
      if (value > fields[i].high) value = fields[i].high;
      fields[i].active = value;
      fields[i].staged = value;
    end
  endfunction

  function automatic void model_write_staged(int offset, bit [31:0] data, bit [3:0] strb);
    bit [31:0] word = staged_word(offset);
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) word[8*lane+:8] = data[8*lane+:8];
    end
    for (int i = 0; i < num_fields; i++) begin
      if (field_here(i, offset)) begin
        fields[i].staged = (longint'(word) >> fields[i].shift) & field_mask(i);
      end
    end
  endfunction

  // Statistics block of one channel
  function automatic bit is_st(int ch, int offset);
    return offset == clm_off_st_singles_lo(ch) || offset == clm_off_st_singles_hi(ch) ||
        offset == clm_off_st_accepts_lo(ch) || offset == clm_off_st_accepts_hi(ch) || offset ==
        clm_off_st_noret(ch) || offset == clm_off_st_sat(ch) || offset == clm_off_st_ambient(ch);
  endfunction

  function automatic bit [31:0] st_word(int ch, int offset);
    if (offset == clm_off_st_singles_lo(ch)) return stat_snap[ch].singles[31:0];
    if (offset == clm_off_st_singles_hi(ch)) return 32'(stat_snap[ch].singles >> 32);
    if (offset == clm_off_st_accepts_lo(ch)) return stat_snap[ch].accepts[31:0];
    if (offset == clm_off_st_accepts_hi(ch)) return 32'(stat_snap[ch].accepts >> 32);
    if (offset == clm_off_st_noret(ch)) return 32'(stat_snap[ch].noret);
    if (offset == clm_off_st_sat(ch)) return 32'(stat_snap[ch].sat);
    return 32'(stat_ambient[ch]);
  endfunction

  function automatic bit [31:0] dma_status_word();
    return (dma_status.busy ? clm_dma_status_busy() : 0)
        | (dma_status.done ? clm_dma_status_done() : 0)
        | ((32'(dma_status.err) & clm_dma_status_err_mask()) << clm_dma_status_err_shift());
  endfunction

  // Expected read data and error of any offset
  function automatic bit is_mapped(int offset);
    if (offset == clm_off_id() || offset == clm_off_build() || offset == clm_off_ctrl()
        || offset == clm_off_status() || offset == clm_off_irq_status()
        || offset == clm_off_irq_enable() || offset == clm_off_pix_row() || is_staged(
            offset
        )) begin
      return 1;
    end
    if (offset == clm_off_stat_status() || offset == clm_off_alarm_noret()
        || offset == clm_off_alarm_sat() || offset == clm_off_dma_ctrl()
        || offset == clm_off_dma_status() || offset == clm_off_dma_addr() || find_plain(
            offset
        ) >= 0) begin
      return 1;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (offset == clm_off_ch_singles(ch) || offset == clm_off_ch_accepts(ch)) return 1;
      if (is_st(ch, offset)) return 1;
    end
    return 0;
  endfunction

  function automatic bit [31:0] expected_read(int offset);
    if (!is_mapped(offset)) return '0;
    if (offset == clm_off_id()) return clm_id_value();
    if (offset == clm_off_build()) begin
      return (32'(NUM_CH) << clm_build_num_ch_shift()) | (32'(SPADS) << clm_build_spads_shift())
          | (32'(WIN_MAX) << clm_build_win_max_shift()) | (32'(ZONES) << clm_build_zones_shift())
          | (32'(ROWS) << clm_build_rows_shift());
    end
    if (offset == clm_off_ctrl()) begin
      return (model_en ? clm_ctrl_en() : 0) | (model_pending ? clm_ctrl_update() : 0);
    end
    if (offset == clm_off_status()) begin
      return (busy ? clm_status_busy() : 0) | (model_pending ? clm_status_upd_pending() : 0)
          | ((model_lines & 32'hFFFF) << clm_status_lines_shift());
    end
    if (offset == clm_off_irq_status()) return 32'(model_irq_status);
    if (offset == clm_off_irq_enable()) return 32'(model_irq_enable);
    if (offset == clm_off_pix_row()) return 32'(model_pix_row);
    if (find_plain(offset) >= 0) return plains[find_plain(offset)].value;
    if (offset == clm_off_stat_status()) return 32'(stat_periods) & clm_stat_status_periods_mask();
    if (offset == clm_off_alarm_noret()) return 32'(alarm_noret);
    if (offset == clm_off_alarm_sat()) return 32'(alarm_sat);
    if (offset == clm_off_dma_ctrl()) return '0;
    if (offset == clm_off_dma_status()) return dma_status_word();
    if (offset == clm_off_dma_addr()) return dma_status.addr;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (offset == clm_off_ch_singles(ch)) return singles[ch];
      if (offset == clm_off_ch_accepts(ch)) return accepts[ch];
      if (is_st(ch, offset)) return st_word(ch, offset);
    end
    return staged_word(offset);
  endfunction

  // Active copy as seen at the DUT outputs
  function automatic longint dut_active(int i);
    if (i >= first_ch) begin
      int row = fields[i].row;
      int ch = ((i - first_ch) / 3) % NUM_CH;
      case ((i - first_ch) % 3)
        0: return longint'(pix_cfg[row][ch].mask);
        1: return longint'(pix_cfg[row][ch].t0);
        default: return longint'(pix_cfg[row][ch].cal);
      endcase
    end
    if (i >= first_walk) return longint'(walk[i-first_walk]);
    case (fields[i].name)
      "KC": return longint'(cfg.kc);
      "KF": return longint'(cfg.kf);
      "P": return longint'(cfg.period);
      "LINE_COUNT": return longint'(cfg.line_count);
      "SEED": return longint'(cfg.seed);
      "DITHER_EN": return longint'(cfg.dither_en);
      "N": return longint'(cfg.coinc_n);
      "WINDOW": return longint'(cfg.window);
      "HOLDOFF": return longint'(cfg.holdoff);
      "BLANK": return longint'(cfg.blank);
      "BOXCAR": return longint'(cfg.boxcar);
      "CFAR_K": return longint'(cfg.cfar_k);
      "MIN_SEP": return longint'(cfg.min_sep);
      "MODE": return longint'(cfg.flash);
      "ROW_SETTLE": return longint'(cfg.row_settle);
      "SP_MODE": return longint'(cfg.sp_mode);
      "SP_N": return longint'(cfg.sp_n);
      "SP_WIN": return longint'(cfg.sp_win);
      "BL_MODE": return longint'(cfg.bl_mode);
      "BL_RADIUS": return longint'(cfg.bl_radius);
      "BL_SHIFT": return longint'(cfg.bl_shift);
      "BL_TOL": return longint'(cfg.bl_tol);
      "BL_SRC_MIN": return longint'(cfg.bl_src_min);
      default: return -1;
    endcase
  endfunction

  // Staged MODE against the active one, never set without flash mode
  function automatic bit model_mode_change();
    if (mode_field < 0) return 0;
    return fields[mode_field].staged != fields[mode_field].active;
  endfunction

  task automatic check_active(string where);
    for (int i = 0; i < num_fields; i++) begin
      if (dut_active(i) != fields[i].active) begin
        fail($sformatf(
             "%s: active %s is 0x%0h, expected 0x%0h",
             where,
             fields[i].name,
             dut_active(
                 i
             ),
             fields[i].active
             ));
      end
    end
    if (mode_field < 0 && cfg.flash !== 1'b0) fail($sformatf("%s: flash mode active", where));
    if (mode_change !== model_mode_change()) begin
      fail($sformatf("%s: o_mode_change %0b", where, mode_change));
    end
    if (enable !== model_en) fail($sformatf("%s: o_enable %0b", where, enable));
    if (upd_pending !== model_pending) fail($sformatf("%s: o_upd_pending %0b", where, upd_pending));
  endtask

  // Usable neighbours, written from the spatial coincidence rule of the interface
  localparam int SKEW_LIMIT = 32;

  function automatic bit usable_rule(longint nbr_mask, longint nbr_t0, longint own_t0,
                                     longint sp_n);
    longint skew = nbr_t0 - own_t0;
    if (skew < 0) skew = -skew;
    return skew <= SKEW_LIMIT && $countones(nbr_mask) >= sp_n;
  endfunction

  function automatic int mask_field(int row, int ch);
    return first_ch + 3 * (row * NUM_CH + ch);
  endfunction

  function automatic int neighbour(int ch, int side);
    return (side == NBR_LO) ? ch - 1 : ch + 1;
  endfunction

  // From the active copies of the field model
  function automatic bit [1:0] model_usable(int row, int ch);
    bit [1:0] result = '0;
    for (int side = 0; side < 2; side++) begin
      int nbr = neighbour(ch, side);
      if (nbr >= 0 && nbr < NUM_CH) begin
        result[side] = usable_rule(
            fields[mask_field(
                row, nbr
            )].active,
            fields[mask_field(
                row, nbr
            )+1].active,
            fields[mask_field(
                row, ch
            )+1].active,
            fields[sp_n_field].active
        );
      end
    end
    return result;
  endfunction

  task automatic check_usable(string where);
    for (int row = 0; row < ROWS; row++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (sp_usable[row][ch] !== model_usable(row, ch)) begin
          fail($sformatf(
               "%s: o_sp_usable[%0d][%0d] %02b, expected %02b",
               where,
               row,
               ch,
               sp_usable[row][ch],
               model_usable(
                   row, ch
               )
               ));
        end
      end
    end
  endtask

  // From the active outputs of the DUT in the cycle before
  ch_cfg_t [ROWS-1:0][NUM_CH-1:0] pix_cfg_before;
  logic [4:0] sp_n_before;

  function automatic bit [1:0] active_usable(int row, int ch);
    bit [1:0] result = '0;
    for (int side = 0; side < 2; side++) begin
      int nbr = neighbour(ch, side);
      if (nbr >= 0 && nbr < NUM_CH) begin
        result[side] = usable_rule(
            longint'(pix_cfg_before[row][nbr].mask),
            longint'(pix_cfg_before[row][nbr].t0),
            longint'(pix_cfg_before[row][ch].t0),
            longint'(sp_n_before)
        );
      end
    end
    return result;
  endfunction

  // Reset values of the usable pairs, written out: every pixel has T0 0 and
  // every SPAD enabled against SP_N 2, so every neighbour that exists is usable
  function automatic bit [1:0] reset_usable(int ch);
    bit [1:0] result = '0;
    for (int side = 0; side < 2; side++) begin
      int nbr = neighbour(ch, side);
      result[side] = nbr >= 0 && nbr < NUM_CH && SPADS >= 2;
    end
    return result;
  endfunction

  // In every cycle from the first clock edge that samples reset low. The
  // bits are registered from the active settings, so they show the reset
  // values while reset is sampled and follow the active outputs one cycle
  // later, which is the second cycle after an apply.
  logic reset_sampled = 1'b0;
  logic reset_seen = 1'b0;
  int unsigned usable_cycles = 0;
  int unsigned usable_reset_cycles = 0;
  int unsigned usable_change_cycles = 0;
  int unsigned usable_moves = 0;
  logic [ROWS-1:0][NUM_CH-1:0][1:0] usable_before;

  always @(posedge clk) begin
    reset_sampled <= rst_n === 1'b0;
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  always @(negedge clk) begin
    if (reset_seen) begin
      bit [1:0] expected;
      usable_cycles++;
      if (reset_sampled) usable_reset_cycles++;
      else if (pix_cfg !== pix_cfg_before || cfg.sp_n !== sp_n_before) usable_change_cycles++;
      if (!reset_sampled && sp_usable !== usable_before) usable_moves++;
      for (int row = 0; row < ROWS; row++) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          expected = reset_sampled ? reset_usable(ch) : active_usable(row, ch);
          if (sp_usable[row][ch] !== expected) begin
            fail($sformatf(
                 "cycle %0d%s: o_sp_usable[%0d][%0d] %02b, expected %02b",
                 cycle,
                 reset_sampled ? " in reset" : "",
                 row,
                 ch,
                 sp_usable[row][ch],
                 expected
                 ));
          end
        end
      end
    end
    pix_cfg_before = pix_cfg;
    sp_n_before = cfg.sp_n;
    usable_before = sp_usable;
  end

  // APB master. Signals change after the rising edge, results are taken at
  // the falling edge of the access phase.
  int wait_states;
  int access_cycle;

  task automatic apb_transfer(input bit write, input int offset, input bit [31:0] data,
                              input bit [3:0] strb, output bit [31:0] rdata, output bit err,
                              input bit apply_at_access = 0,
                              input bit [IRQ_W-1:0] event_at_access = '0);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= APB_ADDR_W'(offset);
    pwdata  <= write ? data : 32'(~data);
    pstrb   <= write ? strb : '0;
    @(posedge clk);
    penable   <= 1'b1;
    apply     <= apply_at_access;
    irq_event <= event_at_access;
    wait_states = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      wait_states++;
      @(posedge clk);
      apply     <= 1'b0;
      irq_event <= '0;
    end
    access_cycle = cycle;
    rdata = prdata;
    err = pslverr;
    @(posedge clk);
    psel      <= 1'b0;
    penable   <= 1'b0;
    apply     <= 1'b0;
    irq_event <= '0;
  endtask

  // Model side effects of a completed write
  function automatic void model_write(int offset, bit [31:0] data, bit [3:0] strb);
    if (!is_mapped(offset)) return;
    if (is_staged(offset)) begin
      model_write_staged(offset, data, strb);
    end else if (find_plain(offset) >= 0) begin
      int i = find_plain(offset);
      for (int lane = 0; lane < 4; lane++) begin
        if (strb[lane]) plains[i].value[8*lane+:8] = data[8*lane+:8];
      end
      plains[i].value &= plains[i].bits;
    end else if (offset == clm_off_pix_row() && strb[0]) begin
      model_pix_row = int'(data & clm_pix_row_mask());
      if (model_pix_row >= int'(ROWS)) model_pix_row = ROWS - 1;
    end else if (offset == clm_off_ctrl() && strb[0]) begin
      model_en = (data & clm_ctrl_en()) != 0;
      if ((data & clm_ctrl_update()) != 0) model_pending = 1;
    end else if (offset == clm_off_irq_status() && strb[0]) begin
      model_irq_status &= ~data[IRQ_W-1:0];
    end else if (offset == clm_off_irq_enable() && strb[0]) begin
      model_irq_enable = data[IRQ_W-1:0];
    end
  endfunction

  // Register accesses
  // The tests hand every checked write and read to one process, so that the
  // transfer and the register model are compiled once in Verilator, which
  // otherwise inlines them at each of about two hundred call sites. Only one
  // process may access the registers at a time.
  bit          access_write;
  int          access_offset;
  bit   [31:0] access_data;
  bit   [ 3:0] access_strb;
  bit          access_busy = 0;
  event        access_start;
  event        access_done;

  always begin
    bit [31:0] rdata;
    bit [31:0] expected;
    bit err;
    @(access_start);
    if (access_write) begin
      apb_transfer(1, access_offset, access_data, access_strb, rdata, err);
      if (err !== !is_mapped(access_offset)) begin
        fail($sformatf("write 0x%03h: PSLVERR %0b", access_offset, err));
      end
      model_write(access_offset, access_data, access_strb);
    end else begin
      apb_transfer(0, access_offset, '0, '0, rdata, err);
      expected = expected_read(access_offset);
      if (err !== !is_mapped(access_offset)) begin
        fail($sformatf("read 0x%03h: PSLVERR %0b", access_offset, err));
      end
      if (rdata !== expected) begin
        fail($sformatf("read 0x%03h: 0x%08h, expected 0x%08h", access_offset, rdata, expected));
      end
    end
    ->access_done;
  end

  task automatic access_wait();
    if (access_busy) $fatal(1, "testbench: two register accesses at once");
    access_busy = 1;
    ->access_start;
    @(access_done);
    access_busy = 0;
  endtask

  task automatic reg_write(int offset, bit [31:0] data, bit [3:0] strb = 4'hF);
    access_write  = 1;
    access_offset = offset;
    access_data   = data;
    access_strb   = strb;
    access_wait();
  endtask

  task automatic reg_check(int offset);
    access_write  = 0;
    access_offset = offset;
    access_wait();
  endtask

  // Points the channel block at the row of field i
  task automatic select_row_of(int i);
    if (fields[i].row >= 0 && fields[i].row != model_pix_row) begin
      reg_write(clm_off_pix_row(), fields[i].row);
    end
  endtask

  // Every row's pixel fields, then PIX_ROW as it was
  task automatic check_pixels();
    int row_before = model_pix_row;
    for (int i = first_ch; i < num_fields; i++) begin
      select_row_of(i);
      reg_check(fields[i].offset);
    end
    reg_write(clm_off_pix_row(), row_before);
    reg_check(clm_off_pix_row());
  endtask

  task automatic check_all(string where);
    int offsets[$];
    offsets = '{
        clm_off_id(),
        clm_off_build(),
        clm_off_ctrl(),
        clm_off_status(),
        clm_off_irq_status(),
        clm_off_irq_enable(),
        clm_off_pix_row(),
        clm_off_stat_status(),
        clm_off_alarm_noret(),
        clm_off_alarm_sat(),
        clm_off_dma_ctrl(),
        clm_off_dma_status(),
        clm_off_dma_addr()
    };
    for (int i = 0; i < first_ch; i++) begin
      if (i == 0 || fields[i].offset != fields[i-1].offset) offsets.push_back(fields[i].offset);
    end
    for (int i = 0; i < num_plains; i++) offsets.push_back(plains[i].offset);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      offsets.push_back(clm_off_ch_singles(ch));
      offsets.push_back(clm_off_ch_accepts(ch));
      offsets.push_back(clm_off_st_singles_lo(ch));
      offsets.push_back(clm_off_st_singles_hi(ch));
      offsets.push_back(clm_off_st_accepts_lo(ch));
      offsets.push_back(clm_off_st_accepts_hi(ch));
      offsets.push_back(clm_off_st_noret(ch));
      offsets.push_back(clm_off_st_sat(ch));
      offsets.push_back(clm_off_st_ambient(ch));
    end
    foreach (offsets[i]) reg_check(offsets[i]);
    check_pixels();
    check_active(where);
    check_outputs(where);
  endtask

  task automatic update_and_apply();
    reg_write(clm_off_ctrl(), clm_ctrl_update() | (model_en ? clm_ctrl_en() : 0));
    @(negedge clk);
    if (upd_pending !== 1'b1) fail("UPDATE did not set pending");
    @(posedge clk);
    apply <= 1'b1;
    @(posedge clk);
    apply <= 1'b0;
    model_apply();
    model_pending = 0;
    @(negedge clk);
    check_active("after apply");
    @(negedge clk);
    check_usable("second cycle after the apply");
  endtask

  task automatic pin_reset(int cycles);
    @(posedge clk);
    rst_pin <= 1'b0;
    inputs_reset();
    repeat (cycles) @(posedge clk);
    rst_pin <= 1'b1;
    model_reset();
  endtask

  // An access set up in the cycle the pin rises waits until the port opens
  task automatic access_after_reset(input bit write, input int offset, input bit [31:0] data,
                                    input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    @(posedge clk);
    rst_pin <= 1'b0;
    inputs_reset();
    repeat (3) @(posedge clk);
    rst_pin <= 1'b1;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= APB_ADDR_W'(offset);
    pwdata  <= write ? data : 32'(~data);
    pstrb   <= write ? strb : '0;
    model_reset();
    @(posedge clk);
    penable <= 1'b1;
    wait_states = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      wait_states++;
    end
    access_cycle = cycle;
    rdata = prdata;
    err = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    if (wait_states != 2) begin
      fail($sformatf("first access to 0x%03h: %0d wait states, expected 2", offset, wait_states));
    end
    if (err) fail($sformatf("first access to 0x%03h: PSLVERR", offset));
    if (write) model_write(offset, data, strb);
  endtask

  // Test steps
  task automatic test_first_access();
    bit [31:0] rdata;
    bit err;
    int offset = clm_off_period();
    // Released at the edge that starts cycle R, the setup phase is cycle R
    // and the port opens three cycles later (two cycles after the internal reset).
    rst_pin <= 1'b1;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= APB_ADDR_W'(offset);
    pwdata  <= 32'd2000;
    pstrb   <= 4'hF;
    model_reset();
    @(posedge clk);
    penable <= 1'b1;
    wait_states = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      wait_states++;
    end
    err = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    if (wait_states != 2) fail($sformatf("first access: %0d wait states, expected 2", wait_states));
    if (err) fail("first access: PSLVERR");
    model_write(offset, 32'd2000, 4'hF);
    reg_check(offset);
    check_active("first access");
  endtask

  task automatic test_reset_values();
    bit [31:0] rdata;
    bit err;
    check_all("reset values");
    // SP_MODE 0, SP_N 2, SP_WIN 4, written out rather than taken from the field table
    apb_transfer(0, clm_off_spatial(), '0, '0, rdata, err);
    if (err || rdata !== 32'h0004_0200) fail($sformatf("SPATIAL reset 0x%08h", rdata));
    // BL_MODE 0, BL_RADIUS 1, BL_SHIFT 2, BL_TOL 4 and BL_SRC_MIN 0x8000
    apb_transfer(0, clm_off_bloom(), '0, '0, rdata, err);
    if (err || rdata !== 32'h0004_0210) fail($sformatf("BLOOM reset 0x%08h", rdata));
    apb_transfer(0, clm_off_bloom_src(), '0, '0, rdata, err);
    if (err || rdata !== 32'h0000_8000) fail($sformatf("BLOOM_SRC reset 0x%08h", rdata));
    check_usable("reset values");
  endtask

  task automatic test_write_read();
    for (int i = 0; i < num_fields; i++) begin
      if (i == 0 || fields[i].offset != fields[i-1].offset) begin
        select_row_of(i);
        reg_write(fields[i].offset, $urandom());
        reg_check(fields[i].offset);
      end
    end
    check_active("staging writes");
    update_and_apply();
    check_all("random apply");
  endtask

  task automatic test_strobes();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < num_fields; i++) begin
        if (i == 0 || fields[i].offset != fields[i-1].offset) begin
          select_row_of(i);
          reg_write(fields[i].offset, $urandom(), 4'($urandom()));
        end
      end
      for (int i = 0; i < num_plains; i++) begin
        reg_write(plains[i].offset, $urandom(), 4'($urandom()));
      end
      reg_write(clm_off_irq_enable(), $urandom(), 4'($urandom()));
      check_all("byte strobes");
    end
    update_and_apply();
    check_all("byte strobes applied");
  endtask

  task automatic test_clamp();
    for (int limit_side = 0; limit_side < 2; limit_side++) begin
      for (int i = 0; i < first_walk; i++) begin
        longint value;
        bit [31:0] word;
        if (limit_side == 0) begin
          value = (fields[i].low > 0) ? 0 : -1;
        end else begin
          value = (fields[i].high < field_mask(i)) ? field_mask(i) : -1;
        end
        if (value < 0) continue;
        word = staged_word(fields[i].offset);
        word &= ~32'(field_mask(i) << fields[i].shift);
        word |= 32'(value << fields[i].shift);
        reg_write(fields[i].offset, word);
        update_and_apply();
        if (fields[i].active != (limit_side == 0 ? fields[i].low : fields[i].high)) begin
          fail($sformatf("model clamp of %s", fields[i].name));
        end
        reg_check(fields[i].offset);
        // One step inside the limit passes unchanged
        word &= ~32'(field_mask(i) << fields[i].shift);
        word |= 32'((limit_side == 0 ? fields[i].low + 1 : fields[i].high - 1) << fields[i].shift);
        reg_write(fields[i].offset, word);
        update_and_apply();
        reg_check(fields[i].offset);
      end
    end
  endtask

  task automatic test_period_bytes();
    bit [31:0] rdata;
    bit err;
    int offset = clm_off_period();
    reg_write(offset, 32'd960);
    update_and_apply();
    reg_write(offset, 32'h0000_0010, 4'b0001);
    apb_transfer(0, offset, '0, '0, rdata, err);
    if (rdata !== 32'h0000_0310) fail($sformatf("PERIOD after low byte: 0x%08h", rdata));
    if (cfg.period !== 16'd960) fail("active PERIOD changed by a byte write");
    reg_write(offset, 32'h0000_0400, 4'b0010);
    apb_transfer(0, offset, '0, '0, rdata, err);
    if (rdata !== 32'h0000_0410) fail($sformatf("PERIOD after high byte: 0x%08h", rdata));
    update_and_apply();
    if (cfg.period !== 16'd1040) fail($sformatf("active PERIOD %0d, expected 1040", cfg.period));
    reg_check(offset);
  endtask

  // Every word of the window, then misaligned offsets of every page
  task automatic test_unmapped();
    int offsets[$];
    int unmapped = 0;
    randomize_inputs();
    for (int offset = 0; offset < (1 << APB_ADDR_W); offset += 4) begin
      if (!is_mapped(offset)) begin
        reg_write(offset, 32'hFFFF_FFFF);
        unmapped++;
      end
      reg_check(offset);
    end
    if (!is_mapped(clm_off_spatial())) fail("model leaves SPATIAL unmapped");
    offsets = '{
        'h001,
        clm_off_spatial() + 1,
        clm_off_spatial() + 2,
        clm_off_spatial() + 3,
        'h402,
        clm_off_stat_period() + 1,
        clm_off_alarm_noret() + 2,
        clm_off_dma_ctrl() + 1,
        clm_off_dma_ctrl() + 3,
        clm_off_dma_base() + 2,
        clm_off_dma_status() + 3,
        clm_off_ch_alarm(0) + 1,
        clm_off_st_singles_lo(0) + 2,
        clm_off_st_ambient(NUM_CH - 1) + 3
    };
    foreach (offsets[i]) begin
      if (is_mapped(offsets[i])) fail($sformatf("model maps 0x%03h", offsets[i]));
      reg_write(offsets[i], 32'hFFFF_FFFF);
      reg_check(offsets[i]);
    end
    // The block of a missing channel, and the unused word of each statistics block
    if (NUM_CH < 32 && is_mapped(clm_off_st_singles_lo(NUM_CH))) fail("model maps channel NUM_CH");
    if (is_mapped(clm_off_st_ambient(0) + 4)) fail("model maps the last statistics word");
    $display("unmapped: %0d of %0d words", unmapped, 1 << (APB_ADDR_W - 2));
    $display("usable neighbours checked in %0d cycles so far", usable_cycles);
    check_all("after unmapped writes");
  endtask

  task automatic test_read_only();
    int offsets[$];
    offsets = '{
        clm_off_id(),
        clm_off_build(),
        clm_off_status(),
        clm_off_ch_singles(0),
        clm_off_ch_accepts(NUM_CH - 1),
        clm_off_stat_status(),
        clm_off_dma_status(),
        clm_off_dma_addr()
    };
    for (int ch = 0; ch < NUM_CH; ch += (NUM_CH > 1) ? NUM_CH - 1 : 1) begin
      offsets.push_back(clm_off_st_singles_lo(ch));
      offsets.push_back(clm_off_st_singles_hi(ch));
      offsets.push_back(clm_off_st_accepts_lo(ch));
      offsets.push_back(clm_off_st_accepts_hi(ch));
      offsets.push_back(clm_off_st_noret(ch));
      offsets.push_back(clm_off_st_sat(ch));
      offsets.push_back(clm_off_st_ambient(ch));
    end
    randomize_inputs();
    foreach (offsets[i]) begin
      reg_write(offsets[i], 32'h5A5A_A5A5);
      reg_check(offsets[i]);
      reg_write(offsets[i], 32'hFFFF_FFFF);
      reg_check(offsets[i]);
    end
    check_all("after read-only writes");
  endtask

  task automatic pulse_event(bit [IRQ_W-1:0] bits);
    @(posedge clk);
    irq_event <= bits;
    @(posedge clk);
    irq_event <= '0;
    model_irq_status |= bits;
    if (bits[IRQ_LINE]) model_lines++;
  endtask

  task automatic test_irq();
    bit [31:0] rdata;
    bit err;
    int offset = clm_off_irq_status();
    int rise_cycle;
    int event_cycle;

    // Status bits set by events, o_irq only through the enable
    reg_write(clm_off_irq_enable(), '0);
    pulse_event(4'b0011);
    reg_check(offset);
    repeat (3) @(negedge clk);
    if (irq !== 1'b0) fail("o_irq with every source disabled");

    // W1C with the event recurring in the same cycle
    apb_transfer(1, offset, 32'h3, 4'hF, rdata, err, 1'b0, 4'(clm_irq_line()));
    model_irq_status = (model_irq_status & ~4'h3) | 4'(clm_irq_line());
    model_lines++;
    reg_check(offset);
    reg_check(clm_off_status());
    reg_write(offset, 32'hF);
    reg_check(offset);

    // Interrupt rises in the cycle after status and enable are both set
    reg_write(clm_off_irq_enable(), clm_irq_done());
    @(posedge clk);
    irq_event <= 4'(clm_irq_done());
    event_cycle = cycle;
    @(posedge clk);
    irq_event <= '0;
    model_irq_status |= 4'(clm_irq_done());
    rise_cycle = -1;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      if (irq === 1'b1 && rise_cycle < 0) rise_cycle = cycle;
    end
    // The counter reads one less at the edge that starts the event cycle E.
    // The status bit is set in E + 1 and o_irq rises in E + 2.
    if (rise_cycle != event_cycle + 3) begin
      fail($sformatf("o_irq rose %0d cycles after the event", rise_cycle - event_cycle));
    end
    reg_write(offset, clm_irq_done());
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("o_irq stayed high after the clear");
    reg_check(offset);

    // Readout and statistics events, one cleared as the other recurs
    pulse_event(4'(clm_irq_dma() | clm_irq_stat()));
    reg_check(offset);
    apb_transfer(1, offset, clm_irq_dma() | clm_irq_stat(), 4'hF, rdata, err, 1'b0,
                 4'(clm_irq_stat()));
    model_irq_status = 4'(clm_irq_stat());
    reg_check(offset);
    reg_write(clm_off_irq_enable(), clm_irq_stat());
    repeat (2) @(negedge clk);
    if (irq !== 1'b1) fail("o_irq low with STAT set and enabled");
    reg_write(offset, 32'hF);
    reg_write(clm_off_irq_enable(), '0);
    reg_check(offset);
  endtask

  task automatic test_ctrl();
    int pulses = 0;
    int offset = clm_off_ctrl();

    // CNT_CLR pulses once and reads zero
    fork
      reg_write(offset, clm_ctrl_cnt_clr());
      repeat (8) begin
        @(negedge clk);
        if (cnt_clr === 1'b1) pulses++;
      end
    join
    if (pulses != 1) fail($sformatf("CNT_CLR gave %0d pulses", pulses));
    reg_check(offset);

    // EN, cleared by the sequencer
    reg_write(offset, clm_ctrl_en());
    @(negedge clk);
    check_active("EN set");
    reg_check(offset);
    @(posedge clk);
    enable_clr <= 1'b1;
    @(posedge clk);
    enable_clr <= 1'b0;
    model_en = 0;
    @(negedge clk);
    check_active("EN cleared");

    // STATUS follows BUSY and counts lines
    for (int i = 0; i < 5; i++) pulse_event(4'(clm_irq_line()));
    busy <= 1'b1;
    reg_check(clm_off_status());
    busy <= 1'b0;
    reg_check(clm_off_status());
    reg_write(clm_off_irq_status(), 32'hF);
  endtask

  // New value at the outputs from the cycle after the access phase
  task automatic write_and_follow(int offset, bit [31:0] data, bit [3:0] strb);
    outputs_t prior = model_outputs();
    reg_write(offset, data, strb);
    @(negedge clk);
    if (seen[access_cycle%HISTORY] !== prior) begin
      fail($sformatf("write 0x%03h: outputs changed in the access phase", offset));
    end
    check_outputs($sformatf("cycle after writing 0x%03h", offset));
  endtask

  task automatic test_plain_rw();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < num_plains; i++) begin
        write_and_follow(plains[i].offset, $urandom(), 4'hF);
        reg_check(plains[i].offset);
      end
    end
    for (int i = 0; i < num_plains; i++) begin
      write_and_follow(plains[i].offset, $urandom(), 4'($urandom()));
      reg_check(plains[i].offset);
      write_and_follow(plains[i].offset, 32'hFFFF_FFFF, 4'hF);
      reg_check(plains[i].offset);
      write_and_follow(plains[i].offset, '0, 4'($urandom()));
      reg_check(plains[i].offset);
    end
    // Not staged, so an apply leaves them as they are
    update_and_apply();
    check_all("readout and statistics settings after an apply");
  endtask

  task automatic test_inputs_read();
    for (int round = 0; round < 3; round++) begin
      randomize_inputs();
      raise_alarms(NUM_CH'($urandom()), NUM_CH'($urandom()));
      check_all($sformatf("status inputs, round %0d", round));
    end
    dma_status = '1;
    stat_snap = '1;
    stat_ambient = '1;
    stat_periods = '1;
    raise_alarms('1, '1);
    check_all("status inputs all ones");
  endtask

  // The read shows the access phase, not the setup phase nor the cycle after
  task automatic test_access_phase_value();
    int offsets[$];
    int ch = $urandom_range(NUM_CH - 1);
    offsets = '{
        clm_off_dma_status(),
        clm_off_dma_addr(),
        clm_off_stat_status(),
        clm_off_st_singles_lo(ch),
        clm_off_st_singles_hi(ch),
        clm_off_st_accepts_lo(ch),
        clm_off_st_accepts_hi(ch),
        clm_off_st_noret(ch),
        clm_off_st_sat(ch),
        clm_off_st_ambient(ch)
    };
    foreach (offsets[i]) begin
      bit [31:0] rdata;
      bit [31:0] expected;
      bit err;
      fork
        apb_transfer(0, offsets[i], '0, '0, rdata, err);
        begin
          @(posedge clk);
          randomize_inputs();
          @(posedge clk);
          begin
            bit [31:0] setup_value = expected_read(offsets[i]);
            for (int tries = 0; tries < 64; tries++) begin
              randomize_inputs();
              if (expected_read(offsets[i]) != setup_value) break;
            end
            expected = expected_read(offsets[i]);
          end
          @(posedge clk);
          for (int tries = 0; tries < 64; tries++) begin
            randomize_inputs();
            if (expected_read(offsets[i]) != expected) break;
          end
        end
      join
      if (err) fail($sformatf("read 0x%03h: PSLVERR", offsets[i]));
      if (rdata !== expected) begin
        fail($sformatf(
             "read 0x%03h: 0x%08h, expected the access-phase value 0x%08h",
             offsets[i],
             rdata,
             expected
             ));
      end
    end
  endtask

  // ARM with BUSY driven in the setup phase, the access phase and the cycle after
  task automatic arm_case(string name, bit [2:0] busy_seq, bit [31:0] data, bit [3:0] strb,
                          int expected_pulses);
    bit [31:0] rdata;
    bit err;
    int prior = arm_pulses;
    fork
      apb_transfer(1, clm_off_dma_ctrl(), data, strb, rdata, err);
      begin
        @(posedge clk);
        dma_status.busy = busy_seq[2];
        @(posedge clk);
        dma_status.busy = busy_seq[1];
        @(posedge clk);
        dma_status.busy = busy_seq[0];
      end
    join
    if (err) fail($sformatf("%s: PSLVERR", name));
    if (arm_pulses - prior != expected_pulses) begin
      fail($sformatf("%s: %0d arm pulses, expected %0d", name, arm_pulses - prior, expected_pulses
           ));
    end
    if (expected_pulses == 1 && arm_cycle != access_cycle) begin
      fail($sformatf("%s: arm in cycle %0d, access phase in %0d", name, arm_cycle, access_cycle));
    end
    dma_status.busy = 1'b0;
    reg_check(clm_off_dma_ctrl());
  endtask

  task automatic test_arm();
    bit [31:0] arm = clm_dma_ctrl_arm();
    int prior;
    reg_write(clm_off_dma_base(), $urandom());
    reg_write(clm_off_dma_mask(), $urandom());
    arm_case("ARM while idle", 3'b000, arm, 4'hF, 1);
    arm_case("ARM with every bit set", 3'b000, 32'hFFFF_FFFF, 4'hF, 1);
    arm_case("ARM with lane 0 alone", 3'b000, arm, 4'b0001, 1);
    arm_case("ARM while busy", 3'b111, arm, 4'hF, 0);
    arm_case("ARM in the last busy cycle", 3'b110, arm, 4'hF, 0);
    arm_case("ARM in the first idle cycle", 3'b100, arm, 4'hF, 1);
    arm_case("ARM as busy rises", 3'b011, arm, 4'hF, 0);
    arm_case("ARM without lane 0", 3'b000, 32'hFFFF_FFFF, 4'b1110, 0);
    arm_case("ARM bit clear", 3'b000, ~arm, 4'hF, 0);
    arm_case("no lane", 3'b000, arm, 4'b0000, 0);

    // Reads and writes elsewhere never arm
    prior = arm_pulses;
    reg_check(clm_off_dma_ctrl());
    reg_write(clm_off_dma_status(), arm);
    reg_write(clm_off_dma_mask(), arm);
    reg_write(clm_off_dma_ctrl() + 1, 32'hFFFF_FFFF);
    if (arm_pulses != prior) fail("arm without an ARM write");

    // Settings written during a capture reach the readout as usual
    dma_status.busy = 1'b1;
    write_and_follow(clm_off_dma_base(), $urandom(), 4'hF);
    write_and_follow(clm_off_dma_mask(), $urandom(), 4'hF);
    dma_status.busy = 1'b0;
    check_all("after the arm cases");
  endtask

  task automatic test_stat_period();
    int offset = clm_off_stat_period();
    int prior;
    bit [31:0] data;
    for (int round = 0; round < 6; round++) begin
      bit [3:0] strb = (round == 0) ? 4'hF : (round == 1) ? 4'h0 : 4'($urandom());
      prior = restart_pulses;
      data  = $urandom();
      write_and_follow(offset, data, strb);
      if (restart_pulses - prior != 1) begin
        fail($sformatf("STAT_PERIOD write, strobes %04b: %0d restarts", strb, restart_pulses - prior
             ));
      end else if (restart_cycle != access_cycle) begin
        fail($sformatf("restart in cycle %0d, access phase in %0d", restart_cycle, access_cycle));
      end
      reg_check(offset);
    end
    prior = restart_pulses;
    reg_check(offset);
    reg_write(clm_off_stat_status(), 32'hFFFF_FFFF);
    reg_write(offset + 2, 32'hFFFF_FFFF);
    if (restart_pulses != prior) fail("restart without a STAT_PERIOD write");
  endtask

  task automatic test_alarm_clear();
    for (int round = 0; round < 12; round++) begin
      bit sat_reg = round[0];
      bit [31:0] data = (round < 2) ? 32'hFFFF_FFFF : $urandom();
      bit [3:0] strb = (round < 2) ? 4'hF : 4'($urandom());
      bit [NUM_CH-1:0] cleared = NUM_CH'(strobed(data, strb));
      bit [NUM_CH-1:0] noret_before;
      bit [NUM_CH-1:0] sat_before;
      bit [31:0] rdata;
      bit err;
      int prior = clr_pulses;
      raise_alarms(NUM_CH'($urandom()) | (round < 2 ? '1 : '0), NUM_CH'($urandom()));
      @(negedge clk);
      noret_before = alarm_noret;
      sat_before   = alarm_sat;
      reg_write(sat_reg ? clm_off_alarm_sat() : clm_off_alarm_noret(), data, strb);
      if (clr_pulses - prior != (cleared != '0)) begin
        fail($sformatf("alarm write: %0d clear pulses", clr_pulses - prior));
      end
      if (cleared != '0 && clr_cycle != access_cycle) begin
        fail($sformatf("alarm clear in cycle %0d, access phase in %0d", clr_cycle, access_cycle));
      end
      apb_transfer(0, clm_off_alarm_noret(), '0, '0, rdata, err);
      if (err || rdata !== 32'(noret_before & (sat_reg ? '1 : ~cleared))) begin
        fail($sformatf(
             "ALARM_NORET 0x%08h after clearing 0x%0h of %s",
             rdata,
             cleared,
             sat_reg ? "SAT" : "NORET"
             ));
      end
      apb_transfer(0, clm_off_alarm_sat(), '0, '0, rdata, err);
      if (err || rdata !== 32'(sat_before & (sat_reg ? ~cleared : '1))) begin
        fail(
            $sformatf(
            "ALARM_SAT 0x%08h after clearing 0x%0h of %s", rdata, cleared, sat_reg ? "SAT" : "NORET"
            ));
      end
    end
  endtask

  // First access after reset to the readout and statistics registers
  task automatic test_new_after_reset();
    bit [31:0] rdata;
    bit err;
    int prior;
    int offsets[$];
    offsets = '{
        clm_off_stat_period(),
        clm_off_dma_base(),
        clm_off_dma_mask(),
        clm_off_ch_alarm(0),
        clm_off_ch_alarm(NUM_CH - 1),
        clm_off_dma_status(),
        clm_off_st_singles_lo(NUM_CH - 1),
        clm_off_alarm_noret()
    };
    // The status inputs are cleared with the pin, as their units clear them, so
    // for those registers this checks the read path only.
    foreach (offsets[i]) begin
      for (int j = 0; j < num_plains; j++) reg_write(plains[j].offset, 32'hFFFF_FFFF);
      randomize_inputs();
      raise_alarms('1, '1);
      access_after_reset(0, offsets[i], '0, '0, rdata, err);
      if (rdata !== '0) fail($sformatf("first read of 0x%03h: 0x%08h", offsets[i], rdata));
      check_outputs("after reset");
    end

    prior = arm_pulses;
    access_after_reset(1, clm_off_dma_ctrl(), clm_dma_ctrl_arm(), 4'hF, rdata, err);
    if (arm_pulses - prior != 1 || arm_cycle != access_cycle) begin
      fail($sformatf("ARM first after reset: %0d pulses", arm_pulses - prior));
    end

    prior = restart_pulses;
    access_after_reset(1, clm_off_stat_period(), 32'h0000_1234, 4'hF, rdata, err);
    if (restart_pulses - prior != 1 || restart_cycle != access_cycle) begin
      fail($sformatf("STAT_PERIOD first after reset: %0d restarts", restart_pulses - prior));
    end
    @(negedge clk);
    check_outputs("STAT_PERIOD first after reset");

    prior = clr_pulses;
    access_after_reset(1, clm_off_alarm_sat(), 32'hFFFF_FFFF, 4'hF, rdata, err);
    if (clr_pulses - prior != 1 || clr_cycle != access_cycle) begin
      fail($sformatf("ALARM_SAT first after reset: %0d clear pulses", clr_pulses - prior));
    end

    access_after_reset(1, clm_off_ch_alarm(NUM_CH - 1), 32'hA5A5_5A5A, 4'b0110, rdata, err);
    check_all("CH_ALARM first after reset");
  endtask

  task automatic test_apply_meets();
    bit [31:0] rdata;
    bit err;
    int offset = clm_off_coinc();

    bit [31:0] data;

    // Staged write in the apply cycle: active gets the clamped old value,
    // the written lanes win in staging
    reg_write(offset, 32'h003F_3F00);
    data = 32'h0009_0305;
    apb_transfer(1, offset, data, 4'b0101, rdata, err, 1'b1);
    model_apply();
    model_write_staged(offset, data, 4'b0101);
    @(negedge clk);
    check_active("write in the apply cycle");
    reg_check(offset);

    // The same on SPATIAL, with every field out of range before the apply
    offset = clm_off_spatial();
    reg_write(offset, 32'hFFFF_FFFF);
    data = 32'h0005_0001;
    apb_transfer(1, offset, data, 4'b0100, rdata, err, 1'b1);
    model_apply();
    model_write_staged(offset, data, 4'b0100);
    @(negedge clk);
    check_active("SPATIAL written in the apply cycle");
    @(negedge clk);
    check_usable("SPATIAL written in the apply cycle");
    if (cfg.sp_mode !== 2'd2 || 32'(cfg.sp_n) != SPADS || cfg.sp_win !== 4'd8) begin
      fail($sformatf(
           "SPATIAL active %0d %0d %0d after a write in the apply cycle",
           cfg.sp_mode,
           cfg.sp_n,
           cfg.sp_win
           ));
    end
    apb_transfer(0, offset, '0, '0, rdata, err);
    if (err || rdata !== (32'h0005_0002 | (SPADS << 8))) begin
      fail($sformatf("SPATIAL staging 0x%08h after a write in the apply cycle", rdata));
    end
    reg_check(offset);

    // The same on BLOOM, every field at its top before the apply. The active
    // copy takes the clamped old word, and staging the written lane over it.
    offset = clm_off_bloom();
    reg_write(offset, 32'hFFFF_FFFF);
    data = 32'h0033_0F00;
    apb_transfer(1, offset, data, 4'b0101, rdata, err, 1'b1);
    model_apply();
    model_write_staged(offset, data, 4'b0101);
    @(negedge clk);
    check_active("BLOOM written in the apply cycle");
    if (cfg.bl_mode !== 2'd2 || cfg.bl_radius !== 2'd2 || cfg.bl_shift !== 4'd8 ||
        cfg.bl_tol !== 8'hFF) begin
      fail($sformatf(
           "BLOOM active %0d %0d %0d %0d after a write in the apply cycle",
           cfg.bl_mode,
           cfg.bl_radius,
           cfg.bl_shift,
           cfg.bl_tol
           ));
    end
    apb_transfer(0, offset, '0, '0, rdata, err);
    if (err || rdata !== 32'h0033_0800) begin
      fail($sformatf("BLOOM staging 0x%08h after a write in the apply cycle", rdata));
    end
    reg_check(offset);

    // UPDATE in the apply cycle stays pending
    reg_write(clm_off_ctrl(), clm_ctrl_update());
    apb_transfer(1, clm_off_ctrl(), clm_ctrl_update(), 4'hF, rdata, err, 1'b1);
    model_apply();
    model_en = 0;
    model_pending = 1;
    @(negedge clk);
    check_active("UPDATE in the apply cycle");
    reg_check(clm_off_ctrl());
    @(posedge clk);
    apply <= 1'b1;
    @(posedge clk);
    apply <= 1'b0;
    model_apply();
    model_pending = 0;
    @(negedge clk);
    check_active("second apply");
  endtask

  task automatic test_reset_mid_access();
    bit [31:0] rdata;
    bit err;
    int offset = clm_off_blank();
    reg_write(offset, 32'd77);
    reg_write(clm_off_dma_base(), $urandom());
    update_and_apply();
    reg_write(clm_off_line(), 32'h0505);
    // Reset arrives with the setup phase, the access waits it out
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= APB_ADDR_W'(offset);
    pwdata  <= 32'd123;
    pstrb   <= 4'hF;
    rst_pin <= 1'b0;
    inputs_reset();
    @(posedge clk);
    penable <= 1'b1;
    repeat (4) begin
      @(negedge clk);
      if (pready !== 1'b0) fail("o_pready high in reset");
      @(posedge clk);
    end
    rst_pin <= 1'b1;
    model_reset();
    wait_states = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      wait_states++;
      @(posedge clk);
    end
    err = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    // Closed in cycles R to R + 2 after the pin rises at the start of R
    if (wait_states != 3) fail($sformatf("after reset: %0d wait states, expected 3", wait_states));
    if (err) fail("reset in mid-access: PSLVERR");
    model_write(offset, 32'd123, 4'hF);
    check_all("reset in mid-access");
  endtask

  // Per-pixel window: each row of every channel's block holds its own values
  task automatic test_pixels();
    bit [31:0] rdata;
    bit err;
    int offset = clm_off_pix_row();

    // A row at or above ROWS stores the last row, bits above the field are dropped
    for (int value = 0; value < 4; value++) begin
      reg_write(offset, 32'(value) | ($urandom() & ~clm_pix_row_mask()));
      reg_check(offset);
      if (model_pix_row != ((value < int'(ROWS)) ? value : ROWS - 1)) begin
        fail($sformatf("model PIX_ROW %0d after writing %0d", model_pix_row, value));
      end
    end
    reg_write(offset, 0);
    reg_write(offset, 32'hFFFF_FFFF, 4'b1110);
    reg_check(offset);
    if (model_pix_row != 0) fail("PIX_ROW changed without its byte lane");

    // Distinct values in every pixel, written row by row and read back from all
    for (int i = first_ch; i < num_fields; i++) begin
      select_row_of(i);
      reg_write(fields[i].offset, $urandom());
    end
    check_all("pixel staging");

    // Alarm thresholds and counters are per channel, whatever the row
    for (int row = 0; row < ROWS; row++) begin
      reg_write(offset, row);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        reg_check(clm_off_ch_alarm(ch));
        reg_check(clm_off_ch_singles(ch));
        reg_check(clm_off_ch_accepts(ch));
      end
    end
    reg_write(clm_off_ch_alarm(NUM_CH - 1), $urandom());
    for (int row = 0; row < ROWS; row++) begin
      reg_write(offset, row);
      reg_check(clm_off_ch_alarm(NUM_CH - 1));
    end

    // One apply takes every pixel, with PIX_ROW at the last row
    reg_write(offset, ROWS - 1);
    update_and_apply();
    check_all("pixels applied");

    // A write in one row leaves the same pixel of the other rows alone
    for (int row = 0; row < ROWS; row++) begin
      int ch = $urandom_range(NUM_CH - 1);
      reg_write(offset, row);
      reg_write(clm_off_ch_t0(ch), $urandom());
      reg_write(clm_off_ch_mask(ch), $urandom(), 4'b0001);
      apb_transfer(0, clm_off_ch_t0(ch), '0, '0, rdata, err);
      if (err || rdata !== expected_read(clm_off_ch_t0(ch))) begin
        fail($sformatf("CH_T0[%0d] at row %0d read 0x%08h", ch, row, rdata));
      end
    end
    check_all("one pixel per row");
    update_and_apply();
    check_all("one pixel per row applied");
  endtask

  // Clamps of the SPATIAL, BLOOM and BLOOM_SRC fields, with the legal ranges of
  // the interface written out here rather than taken from the field model
  typedef struct {
    string name;
    int offset;
    int shift;
    int width;
    longint low;
    longint high;
  } clamp_field_t;

  clamp_field_t clamp_list[$];

  function automatic void add_clamp(string name, int offset, int shift, int unsigned mask,
                                    longint low, longint high);
    clamp_list.push_back('{name, offset, shift, $countones(mask), low, high});
  endfunction

  function automatic void build_clamps();
    add_clamp("SP_MODE", clm_off_spatial(), clm_spatial_mode_shift(), clm_spatial_mode_mask(), 0,
              2);
    add_clamp("SP_N", clm_off_spatial(), clm_spatial_n_shift(), clm_spatial_n_mask(), 1, SPADS);
    add_clamp("SP_WIN", clm_off_spatial(), clm_spatial_win_shift(), clm_spatial_win_mask(), 0, 8);
    add_clamp("BL_MODE", clm_off_bloom(), clm_bloom_mode_shift(), clm_bloom_mode_mask(), 0, 2);
    add_clamp("BL_RADIUS", clm_off_bloom(), clm_bloom_radius_shift(), clm_bloom_radius_mask(), 1,
              2);
    add_clamp("BL_SHIFT", clm_off_bloom(), clm_bloom_shift_shift(), clm_bloom_shift_mask(), 1, 8);
    add_clamp("BL_TOL", clm_off_bloom(), clm_bloom_tol_shift(), clm_bloom_tol_mask(), 0, 255);
    add_clamp("BL_SRC_MIN", clm_off_bloom_src(), clm_bloom_src_min_shift(),
              clm_bloom_src_min_mask(), 0, 131071);
  endfunction

  function automatic longint clamped(clamp_field_t field, longint value);
    if (value < field.low) return field.low;
    if (value > field.high) return field.high;
    return value;
  endfunction

  function automatic int field_named(string name);
    for (int i = 0; i < num_fields; i++) begin
      if (fields[i].name == name) return i;
    end
    return -1;
  endfunction

  // A field of at most 32 values is walked through every value, a wider one
  // through both ends and four random values. Each value goes through an
  // apply with the other fields of its register held legal.
  task automatic test_staged_clamp();
    build_clamps();
    foreach (clamp_list[k]) begin
      clamp_field_t field = clamp_list[k];
      longint mask = (longint'(1) << field.width) - 1;
      int i = field_named(field.name);
      longint values[$];
      if (i < 0) begin
        fail($sformatf("no model field for %s", field.name));
        continue;
      end
      if (field.width <= 5) begin
        for (longint value = 0; value <= mask; value++) values.push_back(value);
      end else begin
        values = '{0, 1, mask - 1, mask};
        repeat (4) values.push_back(longint'($urandom()) & mask);
      end
      foreach (values[n]) begin
        longint value = values[n];
        bit [31:0] word = staged_word(field.offset);
        word &= ~32'(mask << field.shift);
        word |= 32'(value << field.shift);
        reg_write(field.offset, word);
        reg_check(field.offset);
        update_and_apply();
        reg_check(field.offset);
        if (dut_active(i) != clamped(field, value)) begin
          fail($sformatf(
               "%s written %0d: active %0d, expected %0d",
               field.name,
               value,
               dut_active(
                   i
               ),
               clamped(
                   field, value
               )
               ));
        end
      end
    end
  endtask

  // Byte strobes of BLOOM and BLOOM_SRC one lane at a time, over staging
  // with every defined bit set
  task automatic test_bloom_strobes();
    int offsets[2] = '{clm_off_bloom(), clm_off_bloom_src()};
    foreach (offsets[k]) begin
      for (int lane = 0; lane < 4; lane++) begin
        reg_write(offsets[k], 32'hFFFF_FFFF);
        reg_check(offsets[k]);
        reg_write(offsets[k], 32'h0000_0000, 4'(1 << lane));
        reg_check(offsets[k]);
        update_and_apply();
        check_all($sformatf("BLOOM strobe %0d at 0x%03h", lane, offsets[k]));
      end
    end
  endtask

  // Usable neighbours against the rule, with T0 steps at the limit of 32 bins
  // either way and neighbour masks at SP_N bits and one below
  typedef enum int {
    SKEW_PLUS_32,
    SKEW_MINUS_32,
    SKEW_PLUS_33,
    SKEW_MINUS_33,
    BITS_BELOW,
    BITS_AT,
    BIT_CLEAR,
    BIT_SET,
    USABLE_CASES
  } usable_case_e;

  int usable_seen[ROWS][2][USABLE_CASES];

  localparam int NUM_STEPS = 14;
  localparam int T0_STEPS[NUM_STEPS] = '{
      32,
      -32,
      33,
      -33,
      0,
      1,
      -1,
      31,
      -31,
      992,
      -992,
      991,
      -991,
      1023
  };

  // T0 of one channel from the one below, a random step kept inside 0 to 1023
  function automatic int spread_t0(int below);
    int step;
    if ($urandom_range(3) == 0) begin
      step = int'($urandom_range(1023)) - below;
    end else begin
      step = T0_STEPS[$urandom_range(NUM_STEPS-1)];
    end
    if (below + step < 0 || below + step > 1023) step = -step;
    if (below + step < 0 || below + step > 1023) return $urandom_range(1023);
    return below + step;
  endfunction

  function automatic bit [31:0] mask_of(int bits);
    bit [31:0] mask = '0;
    int placed = 0;
    while (placed < bits) begin
      int spad = $urandom_range(SPADS - 1);
      if (!mask[spad]) begin
        mask[spad] = 1'b1;
        placed++;
      end
    end
    return mask | ($urandom() << SPADS);
  endfunction

  function automatic void tally_usable();
    for (int row = 0; row < ROWS; row++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        for (int side = 0; side < 2; side++) begin
          int nbr = neighbour(ch, side);
          longint skew;
          longint bits;
          bit [1:0] usable;
          if (nbr < 0 || nbr >= NUM_CH) continue;
          skew = fields[mask_field(row, nbr)+1].active - fields[mask_field(row, ch)+1].active;
          bits = $countones(fields[mask_field(row, nbr)].active);
          if (skew == 32) usable_seen[row][side][SKEW_PLUS_32]++;
          if (skew == -32) usable_seen[row][side][SKEW_MINUS_32]++;
          if (skew == 33) usable_seen[row][side][SKEW_PLUS_33]++;
          if (skew == -33) usable_seen[row][side][SKEW_MINUS_33]++;
          if (skew >= -32 && skew <= 32) begin
            if (bits == fields[sp_n_field].active - 1) usable_seen[row][side][BITS_BELOW]++;
            if (bits == fields[sp_n_field].active) usable_seen[row][side][BITS_AT]++;
          end
          usable = model_usable(row, ch);
          usable_seen[row][side][usable[side]?BIT_SET : BIT_CLEAR]++;
        end
      end
    end
  endfunction

  task automatic test_usable();
    int layout = 0;
    for (int round = 0; round < 24; round++) begin
      int sp_n;
      int n_active;
      bit [31:0] spatial;
      sp_n = (round == 0) ? 0 : (round == 1) ?
          31 : (round % 5 == 4) ? $urandom_range(31) : 1 + $urandom_range(SPADS - 1);
      n_active = (sp_n < 1) ? 1 : (sp_n > SPADS) ? SPADS : sp_n;
      spatial = (32'($urandom_range(3)) << clm_spatial_mode_shift()) |
          (32'(sp_n) << clm_spatial_n_shift()) |
          (32'($urandom_range(15)) << clm_spatial_win_shift());
      reg_write(clm_off_spatial(), spatial);

      // Every fourth round moves SP_N alone. In the first layouts the odd
      // channels sit one step above the even ones, so every row meets every
      // step both ways on both sides. Later layouts walk T0 at random.
      if (round % 4 != 3) begin
        for (int row = 0; row < ROWS; row++) begin
          int step = T0_STEPS[(layout+row)%NUM_STEPS];
          int base = (step < 0) ? 1023 - $urandom_range(1023 + step) : $urandom_range(1023 - step);
          int t0 = base;
          reg_write(clm_off_pix_row(), row);
          for (int ch = 0; ch < NUM_CH; ch++) begin
            int kind = $urandom_range(5);
            int bits;
            case (kind)
              0, 1: bits = n_active - 1;
              2, 3: bits = n_active;
              4: bits = (round % 2 == 0) ? 0 : SPADS;
              default: bits = $urandom_range(SPADS);
            endcase
            if (layout < NUM_STEPS) begin
              t0 = base + ((ch % 2 == 1) ? step : 0);
            end else if (ch > 0) begin
              t0 = spread_t0(t0);
            end
            reg_write(clm_off_ch_t0(ch), 32'(t0));
            reg_write(clm_off_ch_mask(ch), mask_of(bits));
          end
        end
        layout++;
      end

      // Staging alone leaves the active neighbours as they were
      repeat (2) @(negedge clk);
      check_usable($sformatf("round %0d before the apply", round));
      update_and_apply();
      tally_usable();
    end

    if (NUM_CH > 1) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int side = 0; side < 2; side++) begin
          for (int k = 0; k < USABLE_CASES; k++) begin
            usable_case_e met_case = usable_case_e'(k);
            if (usable_seen[row][side][k] == 0) begin
              fail($sformatf(
                   "usable neighbours: case %s never met in row %0d, side %0d",
                   met_case.name(),
                   row,
                   side
                   ));
            end
          end
        end
      end
    end
    check_all("usable neighbours");
  endtask

  // FLASH register and the mode-change flag
  task automatic test_flash();
    bit [31:0] rdata;
    bit err;
    int offset = clm_off_flash();
    bit [31:0] flash_on;
    bit [31:0] flash_off;

    flash_on  = clm_flash_mode() | (32'($urandom_range(255)) << clm_flash_row_settle_shift());
    flash_off = 32'($urandom_range(255)) << clm_flash_row_settle_shift();

    // Staged, so only the flag changes before the apply
    reg_write(offset, flash_on | 32'hFFFF_0000);
    @(negedge clk);
    check_active("MODE written");
    reg_check(offset);
    if (ROWS > 1 && mode_change !== 1'b1) fail("no mode change with MODE written to 1");
    if (ROWS == 1 && mode_change !== 1'b0) fail("mode change without flash mode");
    update_and_apply();
    if (ROWS > 1 && cfg.flash !== 1'b1) fail("flash mode not applied");
    if (cfg.row_settle !== 8'(flash_on >> clm_flash_row_settle_shift())) begin
      fail($sformatf("ROW_SETTLE %0d applied", cfg.row_settle));
    end
    check_all("flash mode applied");

    // Back to line mode, written byte by byte
    reg_write(offset, flash_off, 4'b0010);
    reg_write(offset, 32'h0000_00FE, 4'b0001);
    @(negedge clk);
    check_active("MODE cleared");
    reg_check(offset);

    // Written again in the apply cycle, the active copy takes the value before the write
    apb_transfer(1, offset, flash_on, 4'b0001, rdata, err, 1'b1);
    model_apply();
    model_write_staged(offset, flash_on, 4'b0001);
    @(negedge clk);
    check_active("MODE written in the apply cycle");
    reg_check(offset);
    update_and_apply();
    reg_write(offset, flash_off);
    update_and_apply();
    if (cfg.flash !== 1'b0) fail("line mode not applied");
    check_all("line mode applied");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    pstrb             = '0;
    apply             = 1'b0;
    enable_clr        = 1'b0;
    busy              = 1'b0;
    irq_event         = '0;
    rst_pin           = 1'b0;
    alarm_raise_noret = '0;
    alarm_raise_sat   = '0;
    inputs_reset();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      singles[ch] = $urandom();
      accepts[ch] = $urandom();
    end
    build_fields();
    build_plains();
    model_reset();

    repeat (5) @(posedge clk);
    test_first_access();
    pin_reset(3);
    test_reset_values();
    test_write_read();
    test_strobes();
    test_clamp();
    test_period_bytes();
    test_plain_rw();
    test_inputs_read();
    test_access_phase_value();
    test_unmapped();
    test_read_only();
    test_irq();
    test_ctrl();
    test_arm();
    test_stat_period();
    test_alarm_clear();
    test_apply_meets();
    test_reset_mid_access();
    test_new_after_reset();
    test_pixels();
    test_staged_clamp();
    test_bloom_strobes();
    test_usable();
    test_flash();

    repeat (4) @(posedge clk);
    $display("usable neighbours checked in %0d cycles, %0d in reset, %0d after a change, %0d moves",
             usable_cycles, usable_reset_cycles, usable_change_cycles, usable_moves);
    if (usable_reset_cycles == 0) fail("usable neighbours never checked in reset");
    if (usable_change_cycles == 0) fail("usable neighbours never checked after a change");
    if (NUM_CH > 1 && usable_moves == 0) fail("usable neighbours never changed");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
