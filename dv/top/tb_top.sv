// Top-level testbench, one test per +test name
module tb_top;
  import clm_pkg::*;
  import clm_tb_cfg_pkg::*;
  import clm_tb_spad_pkg::*;
  import clm_tb_sb_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  longint cycle = 0;
  logic [NUM_CH-1:0][SPADS-1:0][SUB-1:0] spad_hit;
  logic laser_fire;
  logic [SUB_W-1:0] laser_phase;
  logic [ROW_W-1:0] row;
  logic tvalid;
  logic tready;
  logic [BEAT_W-1:0] tdata;
  logic tlast;
  logic tuser;
  logic awvalid;
  logic awready;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic irq;

  clm_tb_cfg cfg;
  clm_tb_spad_model spad;
  string test_name;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Every flop starts random, the reset stages included, so the design's
  // assertions are checked only once the first reset edges have passed
  initial begin
    $assertoff(0, u_dut);
    repeat (2) @(posedge clk);
    $asserton(0, u_dut);
  end

  clm_tb_apb_if apb (.clk(clk));

  clm_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_spad_hit   (spad_hit),
      .o_laser_fire (laser_fire),
      .o_laser_phase(laser_phase),
      .o_row        (row),
      .i_psel       (apb.psel),
      .i_penable    (apb.penable),
      .i_pwrite     (apb.pwrite),
      .i_paddr      (apb.paddr),
      .i_pwdata     (apb.pwdata),
      .i_pstrb      (apb.pstrb),
      .i_pprot      (apb.pprot),
      .o_prdata     (apb.prdata),
      .o_pready     (apb.pready),
      .o_pslverr    (apb.pslverr),
      .o_tvalid     (tvalid),
      .i_tready     (tready),
      .o_tdata      (tdata),
      .o_tlast      (tlast),
      .o_tuser      (tuser),
      .o_awvalid    (awvalid),
      .i_awready    (awready),
      .o_awaddr     (awaddr),
      .o_awlen      (awlen),
      .o_awsize     (awsize),
      .o_awburst    (awburst),
      .o_awcache    (awcache),
      .o_awprot     (awprot),
      .o_wvalid     (wvalid),
      .i_wready     (wready),
      .o_wdata      (wdata),
      .o_wstrb      (wstrb),
      .o_wlast      (wlast),
      .i_bvalid     (bvalid),
      .o_bready     (bready),
      .i_bresp      (bresp),
      .o_irq        (irq)
  );

  clm_tb_laser_mon u_laser (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cycle(cycle),
      .i_fire (laser_fire),
      .i_phase(laser_phase),
      .i_row  (row)
  );

  clm_tb_axis_sink u_sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cycle (cycle),
      .i_tvalid(tvalid),
      .o_tready(tready),
      .i_tdata (tdata),
      .i_tlast (tlast),
      .i_tuser (tuser)
  );

  // SPAD hits, placed after each fire is seen in the middle of its cycle
  typedef logic [NUM_CH-1:0][SPADS-1:0][SUB-1:0] hit_word_t;
  hit_word_t pending[longint];

  function automatic void schedule(clm_tb_shot shot, longint pulse);
    foreach (shot.hits[i]) begin
      longint t;
      t = pulse + hit_offset(shot.hits[i]);
      if (!pending.exists(t >> 3)) pending[t>>3] = '0;
      pending[t>>3][hit_chan(shot.hits[i])][hit_spad(shot.hits[i])][t[2:0]] = 1'b1;
    end
  endfunction

  // A solid line keeps every SPAD firing until its last gate has ended
  longint solid_until = -1;

  // A mode change requested and not yet applied
  bit flash_change_pending = 0;

  // The fire of this cycle, for the cover points
  logic cover_fire = 1'b0;
  logic cover_flash = 1'b0;
  logic [ROW_W-1:0] cover_row = '0;
  logic cover_last_coarse = 1'b0;
  logic cover_last_fine = 1'b0;
  logic cover_fm3 = 1'b0;

  // A row's last coarse shot whose gate can open soon after the previous
  // row's ends: dither 255 and T0 1023 there, T0 0 here on one channel
  function automatic logic flash_fm3(clm_tb_line line, int k, int shot_row);
    if (!line.cfg.flash || shot_row == 0 || k < line.cfg.coarse_shots() - line.cfg.rows() ||
        k >= line.cfg.coarse_shots() || sb.shots < 2)
      return 1'b0;
    if (u_laser.fire_dither[sb.shots-2] != 255) return 1'b0;
    for (int c = 0; c < NUM_CH; c++)
    if (line.cfg.t0[(shot_row-1)*NUM_CH+c] == 1023 && line.cfg.t0[shot_row*NUM_CH+c] == 0)
      return 1'b1;
    return 1'b0;
  endfunction

  // The array drives the row that o_row selects. A shot fired on another
  // row than its own fails, and gets a fresh draw of the selected row.
  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      solid_until = -1;
      flash_change_pending = 0;
    end
    cover_fire = 1'b0;
    if (rst_n === 1'b1 && laser_fire === 1'b1) begin
      clm_tb_line line;
      int k;
      int expected_row;
      line = sb.take_shot(cycle, int'(laser_phase), k, expected_row);
      if (line != null) begin
        if (k == 0) flash_change_pending = 0;
        cover_fire = 1'b1;
        cover_flash = line.cfg.flash;
        cover_row = ROW_W'(expected_row);
        cover_last_coarse = k >= line.cfg.coarse_shots() - line.cfg.rows() &&
            k < line.cfg.coarse_shots();
        cover_last_fine = k >= line.cfg.shots() - line.cfg.rows();
        cover_fm3 = flash_fm3(line, k, expected_row);
      end
      if (line != null && line.solid) begin
        if (row !== ROW_W'(expected_row))
          sb.fail($sformatf(
                  "cycle %0d: line %0d shot %0d of row %0d fired with o_row %0d",
                  cycle,
                  line.index,
                  k,
                  expected_row,
                  row
                  ));
        if (sb.shot_gate_end + 1 > solid_until) solid_until = sb.shot_gate_end + 1;
        row_shot(line, k);
      end else if (line != null) begin
        if (row === ROW_W'(expected_row)) begin
          schedule(line.shots[k], 8 * cycle + laser_phase);
        end else begin
          clm_tb_shot other;
          sb.fail($sformatf(
                  "cycle %0d: line %0d shot %0d of row %0d fired with o_row %0d",
                  cycle,
                  line.index,
                  k,
                  expected_row,
                  row
                  ));
          other = new();
          if (!$isunknown(row) && int'(row) < ROWS)
            for (int c = 0; c < NUM_CH; c++)
            spad.draw(int'(row) * NUM_CH + c, line.cfg.t0[int'(row)*NUM_CH+c],
                      k < line.cfg.coarse_shots(), other.hits);
          schedule(other, 8 * cycle + laser_phase);
        end
        row_shot(line, k);
      end
    end
    if (rst_n === 1'b1 && cycle <= solid_until) begin
      spad_hit <= '1;
      if (pending.exists(cycle)) pending.delete(cycle);
    end else if (pending.exists(cycle)) begin
      spad_hit <= pending[cycle];
      pending.delete(cycle);
    end else begin
      spad_hit <= '0;
    end
  end

  // Ports closed from the edge that samples reset until two cycles after it
  int   closed_left = 0;
  logic reset_sampled = 1'b0;
  always @(negedge clk) begin
    if (reset_sampled) closed_left = 2;
    if (closed_left > 0) begin
      if (apb.pready !== 1'b0 || tvalid !== 1'b0 || laser_fire !== 1'b0 || awvalid !== 1'b0 ||
          wvalid !== 1'b0 || bready !== 1'b0 || row !== '0)
        sb.fail($sformatf(
                "cycle %0d: port open in reset (pready %b tvalid %b fire %b aw %b w %b b %b row %0d)",
                cycle,
                apb.pready,
                tvalid,
                laser_fire,
                awvalid,
                wvalid,
                bready,
                row
                ));
      closed_left--;
    end
    reset_sampled = rst_n !== 1'b1;
  end

  // Row select. o_row may change only to its target, which is the row of
  // the next shot or 0 once a line has no shot left, and never while a gate
  // of the last shot is open. It must show the target by the fourth cycle
  // after the cycle in which the shot's last gate ends (row_hold_until).
  // The settle time before a slot is checked by the laser monitor.
  // ROW_SLACK is the longer wait that some tests allow before they look at
  // o_row after a run.
  localparam int ROW_BOUND = 4;
  localparam int ROW_SLACK = 16;
  logic [ROW_W-1:0] row_before = '0;
  int row_target = 0;
  longint row_hold_until = -1;
  bit row_late_seen = 0;
  int row_changes = 0;

  function automatic void row_shot(clm_tb_line line, int k);
    row_hold_until = sb.shot_gate_end;
    row_target = k + 1 < line.cfg.shots() ? line.cfg.shot_row(k + 1) : 0;
    row_late_seen = 0;
  endfunction

  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      row_target = 0;
      row_hold_until = -1;
      row_late_seen = 0;
      row_before = '0;
    end else begin
      if (row !== row_before) begin
        row_changes++;
        if ($isunknown(row)) sb.fail($sformatf("cycle %0d: o_row is %b", cycle, row));
        else if (cycle <= row_hold_until)
          sb.fail($sformatf(
                  "cycle %0d: o_row changed from %0d to %0d while a gate was open (until cycle %0d)",
                  cycle,
                  row_before,
                  row,
                  row_hold_until
                  ));
        else if (int'(row) != row_target)
          sb.fail($sformatf(
                  "cycle %0d: o_row changed from %0d to %0d, its target is %0d",
                  cycle,
                  row_before,
                  row,
                  row_target
                  ));
      end
      row_before = row;
      if (!row_late_seen && cycle >= row_hold_until + ROW_BOUND && row !== ROW_W'(row_target)) begin
        sb.fail($sformatf(
                "cycle %0d: o_row %0d, %0d cycles after the last gate closed, target %0d",
                cycle,
                row,
                cycle - row_hold_until,
                row_target
                ));
        row_late_seen = 1;
      end
    end
  end

  // Cycle of the last APB access phase, for reads that are timed
  longint access_cycle = -1;
  always @(negedge clk) if (apb.psel === 1'b1 && apb.penable === 1'b1) access_cycle = cycle;

  // Interrupt model, exact for LINE and DMA. DONE follows BUSY, which has no
  // port, so the model stops comparing while DONE is enabled. The DMA bit is
  // left out in the same way while the readout marks it unknown. STAT is set
  // when a line is written into the output FIFO, which the ports do not show
  // to the cycle. Its bit is known only at settled times, after every line
  // that could set it has left and before the next line's last gate ends
  // (stat_irq_next), and neither it nor o_irq is compared in between.
  bit irq_check = 0;
  bit stat_unknown = 0;
  bit stat_unknown_before = 0;
  bit irq_compared = 0;
  logic [3:0] irq_status_model = '0;
  logic [3:0] irq_enable_model = '0;
  logic irq_model = 1'b0;
  logic done_enabled_before = 1'b0;
  logic line_event_d = 1'b0;
  bit dma_irq_unknown = 0;
  bit dma_unknown_before = 0;
  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      irq_status_model = '0;
      irq_enable_model = '0;
      irq_model = 1'b0;
      done_enabled_before = 1'b0;
      line_event_d = 1'b0;
      stat_unknown = 0;
      stat_unknown_before = 0;
    end else begin
      logic [3:0] status_next;
      logic [3:0] known;
      logic apb_access;
      bit dma_hidden;
      apb_access = apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1;
      known = {!stat_unknown, !dma_irq_unknown, 1'b0, 1'b1};
      dma_hidden = dma_unknown_before || (dma_irq_unknown && irq_enable_model[2]);

      if (irq_check && !irq_enable_model[1] && !done_enabled_before && !dma_hidden &&
          !stat_unknown_before) begin
        irq_compared = 1;
        if (irq !== irq_model)
          sb.fail($sformatf(
                  "cycle %0d: o_irq %b, expected %b (status %04b enable %04b)",
                  cycle,
                  irq,
                  irq_model,
                  irq_status_model,
                  irq_enable_model
                  ));
      end
      irq_model = |(irq_status_model & irq_enable_model);
      done_enabled_before = irq_enable_model[1];
      dma_unknown_before = dma_irq_unknown && irq_enable_model[2];
      stat_unknown_before = stat_unknown && irq_enable_model[3];

      // Register reads against the model, DONE and an unknown DMA aside
      if (irq_check && apb_access && apb.pwrite === 1'b0) begin
        if (apb.paddr == APB_ADDR_W'(clm_tb_reg(
                "IRQ_STATUS", 0
            )) && ((apb.prdata & {28'hFFF_FFFF, known}) !== {28'h0, irq_status_model & known}))
          sb.fail($sformatf(
                  "cycle %0d: IRQ_STATUS reads %08h, model %04b, known bits %04b",
                  cycle,
                  apb.prdata,
                  irq_status_model,
                  known
                  ));
        if (apb.paddr == APB_ADDR_W'(clm_tb_reg(
                "IRQ_ENABLE", 0
            )) && apb.prdata !== 32'(irq_enable_model))
          sb.fail(
              $sformatf(
              "cycle %0d: IRQ_ENABLE reads %08h, model %04b", cycle, apb.prdata, irq_enable_model));
      end

      status_next = irq_status_model;
      if (apb_access && apb.pwrite === 1'b1 && apb.pstrb[0] === 1'b1) begin
        if (apb.paddr == APB_ADDR_W'(clm_tb_reg("IRQ_STATUS", 0)))
          status_next = status_next & ~apb.pwdata[3:0];
        if (apb.paddr == APB_ADDR_W'(clm_tb_reg("IRQ_ENABLE", 0)))
          irq_enable_model = apb.pwdata[3:0];
      end
      // LINE reads 1 from the second cycle after the last beat is accepted
      if (line_event_d) status_next[0] = 1'b1;
      line_event_d = tvalid === 1'b1 && tready === 1'b1 && tlast === 1'b1;
      if (dma_irq_sets(cycle + 1)) status_next[2] = 1'b1;
      status_next[3]   = stat_irq_next(status_next[3], stat_unknown);
      irq_status_model = status_next;
    end
  end

  // Verification access points of every channel
  // A netlist keeps none of these signals, so its runs check the ports alone.
`ifndef CLM_TB_PORTS_ONLY
  for (genvar c = 0; c < NUM_CH; c++) begin : g_obs
    bit ready_seen = 0;
    bit done_seen = 0;
    bit read_pending = 0;
    int read_zone;
    int read_index;
    logic [ROW_W+1:0] last_key;

    always @(negedge clk) begin
      if (rst_n !== 1'b1) begin
        ready_seen = 0;
        done_seen = 0;
        read_pending = 0;
      end else begin
        if (read_pending) sb.fine_read(c, read_zone, read_index, u_dut.rd_bins_a[c]);
        read_pending = 0;

        if (u_dut.g_chan[c].u_chan.tap_valid === 1'b1)
          sb.tap(c, int'(u_dut.g_chan[c].u_chan.tap_row), int'(u_dut.g_chan[c].u_chan.tap_addr),
                 u_dut.g_chan[c].u_chan.tap_data);
        if (u_dut.zone_load[c] === 1'b1)
          sb.zone_load(c, int'(u_dut.g_chan[c].u_chan.zone_row), cycle,
                       u_dut.g_chan[c].u_chan.zones);

        // A buffer follows another at once when its row or parity differs
        if (u_dut.fine_ready[c] === 1'b1) begin
          logic [ROW_W+1:0] key;
          key = {u_dut.fine_info[c].flash, u_dut.fine_info[c].row, u_dut.fine_info[c].parity};
          if (!ready_seen || (done_seen && key !== last_key)) begin
            sb.fine_ready(c, cycle, u_dut.fine_info[c]);
            last_key  = key;
            done_seen = 0;
          end
          if (!done_seen) begin
            read_pending = 1;
            read_zone = int'(u_dut.rd_zone[c]);
            read_index = int'(u_dut.rd_idx_a[c]);
          end
        end
        ready_seen = u_dut.fine_ready[c] === 1'b1;

        if (u_dut.fine_done[c] === 1'b1) begin
          sb.fine_done(c, cycle);
          done_seen = 1;
        end
      end
    end
  end
`endif

  // Short form of the longest tests, which CI runs with +ci. The full form
  // draws the same settings and runs more lines or shots.
  bit ci_form = 0;

  // Watchdog
  longint watchdog = 200000;
  always @(posedge clk)
    if (cycle > watchdog)
      $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);

  // Delay of every gate with spatial coincidence on, and the largest time
  // zero difference of a usable neighbour, kept apart from the package's
  // constants so that a wrong constant cannot move the expectation
  localparam int SPATIAL_DELAY = 9;
  localparam int SPATIAL_SKEW = 32;

  // Latency figures that a test must give
  bit zone_latency_wanted = 0;
  bit record_latency_wanted = 0;

  // Memory, tests and checks of the histogram readout and the statistics
  `include "tb_top_dma.svh"
  `include "tb_top_spatial_timing.svh"
  `include "tb_top_stat.svh"
  `include "tb_top_cover.svh"
  `include "tb_top_flash.svh"
  `include "tb_top_corner.svh"
  `include "tb_top_spatial.svh"
  `include "tb_top_bloom.svh"
  `include "tb_top_bloom_flow.svh"
  `include "tb_top_run.svh"

clm_cover_flash u_cover_flash (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_change_pending(flash_change_pending),
      .i_tvalid        (tvalid),
      .i_held          (u_laser.held),
      .i_fire          (cover_fire),
      .i_flash         (cover_flash),
      .i_row           (cover_row),
      .i_last_coarse   (cover_last_coarse),
      .i_last_fine     (cover_last_fine),
      .i_fm3           (cover_fm3)
  );

  // Reset and register helpers
  task automatic hold_reset(int cycles, bit apb_at_release = 0);
    @(posedge clk);
    rst_n <= 1'b0;
    apb.idle();
    sb.on_reset();
    repeat (cycles - 1) @(posedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    if (apb_at_release) begin
      logic [31:0] data;
      logic err;
      apb.transfer(0, clm_tb_reg("ID", 0), '0, '0, data, err, 1);
      if (data !== 32'(clm_tb_reg("ID_VALUE", 0)) || err !== 1'b0)
        sb.fail($sformatf("ID read in the first cycle after reset: %08h, pslverr %b", data, err));
      if (apb.wait_states < 1) sb.fail("ID read in the first cycle after reset had no wait state");
      $display("first access after reset: %0d wait states", apb.wait_states);
    end
  endtask


  // Staged register words of a configuration, in write order. A PIX_ROW
  // word selects the row of the pixel words after it, and is written by
  // the checks as well.
  typedef struct {
    int addr;
    logic [31:0] value;
    bit select;
  } reg_word_t;

  function automatic logic [31:0] flash_word(clm_tb_cfg c);
    /* verilator no_inline_task */
    return 32'(c.flash) | (32'(c.row_settle) << 8);
  endfunction

  function automatic logic [31:0] spatial_word(clm_tb_cfg c);
    /* verilator no_inline_task */
    return 32'(c.sp_mode) | (32'(c.sp_n) << clm_tb_reg(
        "SPATIAL_N_SHIFT", 0
    )) | (32'(c.sp_win) << clm_tb_reg(
        "SPATIAL_WIN_SHIFT", 0
    ));
  endfunction

  // BLOOM fields
  localparam int BLOOM_RADIUS_SHIFT = 4;
  localparam int BLOOM_SHIFT_SHIFT = 8;
  localparam int BLOOM_TOL_SHIFT = 16;

  function automatic logic [31:0] bloom_word(clm_tb_cfg c);
    /* verilator no_inline_task */
    return 32'(c.bl_mode) | (32'(c.bl_radius) << BLOOM_RADIUS_SHIFT) |
        (32'(c.bl_shift) << BLOOM_SHIFT_SHIFT) | (32'(c.bl_tol) << BLOOM_TOL_SHIFT);
  endfunction

  function automatic void staged_words(clm_tb_cfg c, ref reg_word_t words[$]);
    /* verilator no_inline_task */
    words.delete();
    words.push_back('{clm_tb_reg("LINE", 0), c.kc | (c.kf << 8), 0});
    words.push_back('{clm_tb_reg("PERIOD", 0), c.period, 0});
    words.push_back('{clm_tb_reg("LINE_COUNT", 0), c.line_count, 0});
    words.push_back('{clm_tb_reg("DITHER", 0),
                    c.seed | (c.dither_en ? clm_tb_reg("DITHER_EN", 0) : 0), 0});
    words.push_back('{clm_tb_reg("COINC", 0), c.coinc_n | (c.window << 8) | (c.holdoff << 16), 0});
    words.push_back('{clm_tb_reg("BLANK", 0), c.blank, 0});
    words.push_back('{clm_tb_reg("PEAK", 0), c.boxcar | (c.cfar_k << 8) | (c.min_sep << 16), 0});
    words.push_back('{int'(REG_FLASH), flash_word(c), 0});
    words.push_back('{clm_tb_reg("SPATIAL", 0), spatial_word(c), 0});
    words.push_back('{int'(REG_BLOOM), bloom_word(c), 0});
    words.push_back('{int'(REG_BLOOM_SRC), c.bl_src_min, 0});
    foreach (c.walk[i]) words.push_back('{clm_tb_reg("WALK", i), c.walk[i] & 'hFFFF, 0});
    for (int r = 0; r < ROWS; r++) begin
      words.push_back('{int'(REG_PIX_ROW), r, 1});
      for (int ch = 0; ch < NUM_CH; ch++) begin
        int p;
        p = r * NUM_CH + ch;
        words.push_back('{clm_tb_reg("CH_MASK", ch), c.mask[p], 0});
        words.push_back('{clm_tb_reg("CH_T0", ch), c.t0[p], 0});
        words.push_back('{clm_tb_reg("CH_CAL", ch), c.cal[p] & 'hFFFF, 0});
      end
    end
    words.push_back('{int'(REG_PIX_ROW), 0, 1});
  endfunction

  // Shared calls
  // The Verilator build copies a task into every place that calls it, and
  // through the tests these tasks are called from about a hundred places.
  // Each call hands its argument to one process that runs the task, and
  // waits for it within the same time step, so the copies hold only the
  // hand-over.
  clm_tb_cfg configure_arg;
  bit configure_busy = 0;
  clm_tb_cfg stage_arg;
  bit stage_busy = 0;

  task automatic configure(clm_tb_cfg c);
    configure_arg  = c;
    configure_busy = 1;
    wait (!configure_busy);
  endtask

  task automatic stage(clm_tb_cfg c);
    stage_arg  = c;
    stage_busy = 1;
    wait (!stage_busy);
  endtask

  initial
    forever begin
      wait (configure_busy);
      stage(configure_arg);
      apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_UPDATE", 0));
      u_laser.apply(configure_arg.period, configure_arg.seed, configure_arg.dither_en,
                    configure_arg.kc, configure_arg.kf, configure_arg.flash,
                    configure_arg.row_settle);
      configure_busy = 0;
    end

  // Staging writes only
  initial
    forever begin
      reg_word_t words[$];
      wait (stage_busy);
      stage_arg.clamp_all();
      staged_words(stage_arg, words);
      foreach (words[i]) apb.write(words[i].addr, words[i].value);
      stage_busy = 0;
    end


  // A read that also returns the cycle of its access phase
  task automatic read_timed(int addr, output logic [31:0] data, output longint when);
    apb.read(addr, data);
    when = access_cycle;
  endtask

  function automatic int status_lines(logic [31:0] status);
    return int'(status[31:16]);
  endfunction

  task automatic check_counters(string where);
    for (int c = 0; c < NUM_CH; c++) begin
      logic [31:0] singles;
      logic [31:0] accepts;
      apb.read(clm_tb_reg("CH_SINGLES", c), singles);
      apb.read(clm_tb_reg("CH_ACCEPTS", c), accepts);
      if (singles !== 32'(sb.singles_total[c]))
        sb.fail($sformatf(
                "%s: channel %0d SINGLES %0d, model %0d", where, c, singles, sb.singles_total[c]));
      if (accepts !== 32'(sb.accepts_total[c]))
        sb.fail($sformatf(
                "%s: channel %0d ACCEPTS %0d, model %0d", where, c, accepts, sb.accepts_total[c]));
    end
  endtask

  task automatic check_status(string where, bit busy, bit pending);
    logic [31:0] status;
    apb.read(clm_tb_reg("STATUS", 0), status);
    if (status[0] !== busy || status[1] !== pending || status_lines(
            status
        ) != (sb.lines_since_reset & 'hFFFF) || status[15:2] !== '0)
      sb.fail($sformatf(
              "%s: STATUS %08h, expected BUSY %0b UPD_PENDING %0b LINES %0d",
              where,
              status,
              busy,
              pending,
              sb.lines_since_reset & 'hFFFF
              ));
  endtask

  task automatic wait_quiet(int slots);
    int fires;
    fires = u_laser.fires;
    repeat (slots * cfg.period) @(posedge clk);
    if (u_laser.fires != fires)
      sb.fail($sformatf("%0d shots after the run had ended", u_laser.fires - fires));
  endtask

  // Draw and model the lines, then start a counted run. One process runs
  // every call, see configure.
  int run_lines_count;
  bit run_lines_wait;
  bit run_lines_busy = 0;

  task automatic run_lines(int count, bit wait_done = 1);
    run_lines_count = count;
    run_lines_wait  = wait_done;
    run_lines_busy  = 1;
    wait (!run_lines_busy);
  endtask

  initial
    forever begin
      wait (run_lines_busy);
      cfg.line_count = run_lines_count;
      cfg.clamp_all();
      repeat (run_lines_count) sb.make_line(cfg, spad);
      configure(cfg);
      apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
      if (run_lines_wait) wait_idle();
      run_lines_busy = 0;
    end

  task automatic wait_idle();
    do @(posedge clk); while (!sb.idle());
    repeat (16) @(posedge clk);
  endtask

  task automatic wait_fires(int count);
    int target;
    target = u_laser.fires + count;
    while (u_laser.fires < target) @(posedge clk);
  endtask

  // Scenes
  function automatic void scene_clear();
    spad = new();
  endfunction

  function automatic void scene_returns(int count, real photons, real sigma, real ambient = 2.0e-4);
    spad.add_returns(cfg, count, photons, sigma, ambient);
  endfunction

  function automatic void cfg_random_channels();
    cfg.dither_en = 1;
    cfg.seed = $urandom_range(1, 65535);
    cfg.randomize_cal();
    foreach (cfg.t0[c]) cfg.t0[c] = $urandom_range(0, 1023);
  endfunction

  // Tests
  task automatic test_line();
    logic [31:0] build;
    apb.check(clm_tb_reg("ID", 0), 32'(clm_tb_reg("ID_VALUE", 0)));
    build = NUM_CH | (SPADS << 8) | (WIN_MAX << 16) | (ZONES << 24) | (ROWS << 28);
    apb.check(clm_tb_reg("BUILD", 0), build);
    cfg_random_channels();
    scene_returns(2, 10.0, 2.5);
    run_lines(2);
  endtask

  task automatic test_window_straddle();
    cfg.coinc_n = 3;
    cfg.window  = 4;
    for (int pass = 0; pass < 2; pass++) begin
      scene_clear();
      foreach (cfg.t0[c])
      cfg.t0[c] = 8 * $urandom_range(0, 127) + (pass ? $urandom_range(1, 7) : 0);
      for (int c = 0; c < NUM_CH; c++) begin
        spad.scene[c].ambient   = 1.0e-4;
        spad.scene[c].dead_bins = 3;
        // On an absolute cycle boundary, then on a gate cycle boundary
        spad.scene[c].add_return(real'(8 * $urandom_range(60, 300)) - 0.5, 0.8, 8.0);
        spad.scene[c].add_return(real'(cfg.t0[c] + 8 * $urandom_range(400, 700)) - 0.5, 0.8, 8.0);
      end
      run_lines(1);
    end
  endtask

  task automatic test_t0_prev();
    cfg_random_channels();
    foreach (cfg.t0[c]) cfg.t0[c] = (c % 2) ? $urandom_range(1, 7) : $urandom_range(1017, 1023);
    scene_clear();
    for (int c = 0; c < NUM_CH; c++) begin
      spad.scene[c].ambient   = 2.0e-4;
      spad.scene[c].dead_bins = 4;
      spad.scene[c].add_return(real'(cfg.t0[c] + $urandom_range(2, 40)), 1.5, 10.0);
      spad.scene[c].add_return(real'(cfg.t0[c] + $urandom_range(1000, 5000)), 2.0, 10.0);
    end
    run_lines(2);
  endtask

  task automatic test_edge_bins();
    cfg_random_channels();
    for (int pass = 0; pass < 2; pass++) begin
      scene_clear();
      cfg.blank = pass ? 300 : 0;
      for (int c = 0; c < NUM_CH; c++) begin
        spad.scene[c].ambient   = 2.0e-4;
        spad.scene[c].dead_bins = 4;
        spad.scene[c].add_return(real'(cfg.t0[c] + (pass ? 310 : 3)), 1.0, 10.0);
        spad.scene[c].add_return(real'(cfg.t0[c] + GATE_BINS - 4), 1.0, 10.0);
      end
      run_lines(1);
    end
  endtask

  task automatic test_close_returns();
    cfg_random_channels();
    for (int pass = 0; pass < 2; pass++) begin
      scene_clear();
      for (int c = 0; c < NUM_CH; c++) begin
        int glass;
        glass = $urandom_range(40, 120);
        spad.scene[c].ambient = 2.0e-4;
        spad.scene[c].dead_bins = 4;
        spad.scene[c].add_return(real'(cfg.t0[c] + glass), 1.0, 6.0);
        spad.scene[c].add_return(real'(cfg.t0[c] + glass + 8 * (cfg.min_sep + (pass ? 1 : -6))),
                                 2.0, 12.0);
      end
      run_lines(1);
    end
  endtask

  task automatic test_sunlight();
    cfg_random_channels();
    cfg.kc = 2;
    cfg.kf = 2;
    scene_clear();
    for (int c = 0; c < NUM_CH; c++) begin
      spad.scene[c].ambient   = 0.25;
      spad.scene[c].dead_bins = 2;
      spad.scene[c].add_return(real'(cfg.t0[c] + $urandom_range(500, 5000)), 2.0, 30.0);
    end
    run_lines(1);
  endtask

  task automatic test_mid_gate();
    logic [31:0] coinc_reset;
    cfg_random_channels();
    scene_returns(2, 10.0, 2.5);
    run_lines(2, 0);

    // Staging writes inside the first gate
    wait_fires(2);
    repeat (300) @(posedge clk);
    apb.write(clm_tb_reg("COINC", 0), 1 | (2 << 8) | (20 << 16));
    apb.write(clm_tb_reg("BLANK", 0), 1000);
    apb.write(clm_tb_reg("CH_T0", 0), 500);
    apb.check(clm_tb_reg("COINC", 0), 1 | (2 << 8) | (20 << 16));
    apb.check(clm_tb_reg("CH_T0", 0), 500);
    while (sb.lines_done < 1) @(posedge clk);

    // Reset inside a gate of the second line
    wait_fires(1);
    repeat (200) @(posedge clk);
    hold_reset(4);
    coinc_reset = RST_COINC_N | (RST_WINDOW << 8) | (RST_HOLDOFF << 16);
    apb.check(clm_tb_reg("COINC", 0), coinc_reset);
    apb.check(clm_tb_reg("CH_T0", 0), 0);
    cfg.seed = $urandom_range(1, 65535);
    scene_returns(2, 10.0, 2.5);
    run_lines(1);
  endtask

  task automatic test_reset_stream();
    cfg_random_channels();
    scene_returns(ZONES, 10.0, 2.5);
    u_sink.set_stall(1 << 30);
    run_lines(2, 0);
    wait_fires(2 * (cfg.kc + cfg.kf));
    repeat (2000) @(posedge clk);
    if (tvalid !== 1'b1) sb.fail("no record waiting when the reset was applied");
    hold_reset(4, 1);
    u_sink.set_always();
    scene_returns(ZONES, 10.0, 2.5);
    run_lines(1);
  endtask

  task automatic test_reset_shot();
    longint previous_fire;
    cfg_random_channels();
    scene_clear();
    for (int c = 0; c < NUM_CH; c++) begin
      spad.scene[c].ambient   = 2.0e-4;
      spad.scene[c].dead_bins = 4;
      spad.scene[c].add_return(real'(cfg.t0[c] + $urandom_range(300, 1500)), 2.0, 10.0);
      spad.scene[c].add_return(real'(cfg.t0[c] + $urandom_range(4000, 6000)), 2.0, 10.0);
    end
    run_lines(1, 0);
    wait_fires(3);
    repeat (20) @(posedge clk);
    previous_fire = u_laser.last_fire_cycle;
    hold_reset(4);
    scene_clear();
    for (int c = 0; c < NUM_CH; c++) begin
      spad.scene[c].ambient   = 2.0e-4;
      spad.scene[c].dead_bins = 4;
    end
    run_lines(1, 0);
    wait_fires(1);
    $display("first shot after reset %0d cycles after the last one",
             u_laser.last_fire_cycle - previous_fire);
    if (u_laser.last_fire_cycle - u_laser.reset_cycle < 961)
      sb.fail("first shot after reset came before a full period");
    wait_idle();
  endtask

  task automatic test_wide_return();
    cfg_random_channels();
    cfg.coinc_n = 1;
    cfg.window  = WIN_MAX;
    cfg.holdoff = 8;
    scene_clear();
    for (int c = 0; c < NUM_CH; c++) begin
      spad.scene[c].ambient   = 1.0e-5;
      spad.scene[c].dead_bins = 8;
      spad.scene[c].add_return(real'(cfg.t0[c] + $urandom_range(1000, 5000)), 24.0, 12.0);
    end
    run_lines(2);
  endtask

  task automatic test_dark();
    cfg_random_channels();
    cfg.coinc_n = 1;
    scene_clear();
    spad.scene[NUM_CH-1].fixed_coarse.push_back(
        (($urandom_range(0, SPADS - 1)) << OFFSET_BITS) | (cfg.t0[NUM_CH-1] + $urandom_range(
        100, 6000)));
    if (NUM_CH > 1) spad.scene[0].add_return(real'(cfg.t0[0] + 3000), 2.0, 3.0);
    run_lines(1);
  endtask

  task automatic test_period_bytes();
    cfg_random_channels();
    cfg.dither_en = 0;
    apb.write(clm_tb_reg("PERIOD", 0), 32'h10, 4'b0001);
    apb.check(clm_tb_reg("PERIOD", 0), 32'h310);
    apb.write(clm_tb_reg("PERIOD", 0), 32'h400, 4'b0010);
    apb.check(clm_tb_reg("PERIOD", 0), 32'h410);
    apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_UPDATE", 0));
    // The apply lands at once, and staging the per-pixel settings of a wide
    // build can outlast a slot, so the monitor takes the period here
    u_laser.apply(1040, RST_SEED, 0, RST_KC, RST_KF);
    apb.check(clm_tb_reg("PERIOD", 0), 1040);
    cfg.period = 1040;
    scene_returns(2, 10.0, 2.5);
    run_lines(1);
    if (u_laser.last_spacing != 1040)
      sb.fail($sformatf("laser runs at %0d cycles, expected 1040", u_laser.last_spacing));
  endtask

  task automatic test_zone_latency();
    zone_latency_wanted = 1;
    cfg_random_channels();
    cfg.coinc_n = 1;
    cfg.holdoff = 8;
    // Single-SPAD peaks need a neighbour flag of one SPAD, and time zeros
    // that keep every neighbour usable
    if (cfg.sp_mode > 0) begin
      cfg.sp_n = 1;
      sp_close_t0();
    end
    // Equal peaks every third coarse bin
    scene_clear();
    for (int c = 0; c < NUM_CH; c++)
      for (int g = 4; g < GATE_BINS; g += 24) begin
        spad.scene[c].fixed_coarse.push_back(cfg.t0[c] + g);
        spad.scene[c].fixed_fine.push_back(cfg.t0[c] + g);
      end
    sb.make_line(cfg, spad);
    // Dense random counts
    scene_clear();
    for (int c = 0; c < NUM_CH; c++) spad.scene[c].ambient = 0.01;
    sb.make_line(cfg, spad);
    cfg.line_count = 2;
    configure(cfg);
    apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
    wait_idle();
    if (cfg.sp_mode > 0) sp_delay_pass();
  endtask

  task automatic test_record_latency();
    int lines;
    lines = ci_form ? 2 : 3;
    record_latency_wanted = 1;
    cfg_random_channels();
    // Returns at the same gate bins in every channel, so that the
    // neighbours confirm them and every zone is ranged
    if (cfg.sp_mode > 0) begin
      sp_close_t0();
      sp_scene_returns(ZONES, 12.0, 2.5);
      run_lines(lines);
      sp_check_echoes(lines);
    end else begin
      scene_returns(ZONES, 12.0, 2.5);
      run_lines(lines);
    end
  endtask

  task automatic test_backpressure();
    cfg_random_channels();
    cfg.kc = 2;
    cfg.kf = 2;
    u_sink.set_random(50);
    scene_returns(ZONES, 10.0, 2.5);
    run_lines(ci_form ? 1 : 2);
    u_sink.set_stall(3 * (cfg.kc + cfg.kf) * cfg.period);
    scene_returns(ZONES, 10.0, 2.5);
    run_lines(4, 0);
    while (u_sink.mode == u_sink.READY_STALL && cycle < u_sink.stall_until) @(posedge clk);
    u_sink.set_random(50);
    wait_idle();
    $display("slots passed without a shot: %0d", u_laser.skipped);
    if (u_laser.skipped == 0) sb.fail("the stalled sink never held a line");
  endtask

  task automatic test_dense();
    cfg_random_channels();
    cfg.kc = 2;
    cfg.kf = 2;
    cfg.coinc_n = 1;
    cfg.holdoff = 8;
    scene_clear();
    for (int c = 0; c < NUM_CH; c++) spad.scene[c].solid = 1;
    u_mem.set_ready($urandom_range(50, 100), $urandom_range(50, 100), 1, $urandom_range(1, 16));
    dma_arm(dma_random_base(), '1);
    run_lines(1);
    dma_finish("capture of the dense line");
  endtask

  task automatic test_counters();
    cfg_random_channels();
    cfg.kc = 2;
    cfg.kf = 2;
    // Random masks, keeping enough SPADs for a coincidence on every channel
    foreach (cfg.mask[c])
      cfg.mask[c] = $urandom_range(1, (1 << SPADS) - 1) | ((1 << (2 * cfg.coinc_n)) - 1);
    cfg.blank = $urandom_range(50, 600);
    check_counters("after reset");
    scene_returns(2, 10.0, 2.5, 2.0e-3);
    run_lines(2);
    check_counters("after two lines");
    for (int c = 0; c < NUM_CH; c++)
      if (sb.singles_total[c] == 0 || sb.accepts_total[c] == 0)
        sb.fail($sformatf("channel %0d: the scene gave no singles or no accepts", c));

    apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_CNT_CLR", 0));
    sb.counters_clear();
    apb.check(clm_tb_reg("CTRL", 0), 0);
    check_counters("after CNT_CLR");

    scene_returns(2, 10.0, 2.5, 2.0e-3);
    run_lines(1);
    check_counters("after a line past CNT_CLR");
  endtask

  task automatic test_irq_status();
    int irq_addr;
    int enable_addr;
    longint rise;
    longint busy_last;
    longint busy_gone;
    clm_tb_line last_line;
    irq_addr = clm_tb_reg("IRQ_STATUS", 0);
    enable_addr = clm_tb_reg("IRQ_ENABLE", 0);
    irq_check = 1;

    // Register behaviour while idle
    apb.check(irq_addr, 0);
    apb.check(enable_addr, 0);
    apb.write(enable_addr, 32'hFFFF_FFF0);
    apb.check(enable_addr, 0);
    apb.write(enable_addr, 32'h0000_000D);
    apb.check(enable_addr, 32'h0000_000D);
    apb.write(irq_addr, 32'hFFFF_FFFF);
    apb.check(irq_addr, 0);
    check_status("idle after reset", 0, 0);

    // LINE, DMA and STAT enabled, o_irq compared every cycle
    cfg_random_channels();
    cfg.kc = 2;
    cfg.kf = 2;
    scene_returns(ZONES, 10.0, 2.5);
    run_lines(2, 0);
    wait_fires(2);
    check_status("first line running", 1, 0);
    // IRQ_STATUS reads are compared with the model as the first line ends
    while (sb.lines_done < 1) begin
      logic [31:0] data;
      apb.read(irq_addr, data);
    end
    repeat (4) @(posedge clk);
    if (irq !== 1'b1) sb.fail("o_irq low after the first line");
    while (u_laser.fires <= cfg.kc + cfg.kf) @(posedge clk);
    check_status("second line running", 1, 0);
    apb.write(irq_addr, 32'h1);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) sb.fail("o_irq still high after LINE was cleared");
    wait_idle();
    check_status("after the run", 0, 0);
    apb.check(irq_addr, 32'h3);

    // DONE alone
    apb.write(enable_addr, 32'h2);
    repeat (2) @(posedge clk);
    if (irq !== 1'b1) sb.fail("o_irq low with DONE set and enabled");
    apb.write(irq_addr, 32'h1);
    apb.check(irq_addr, 32'h2);
    if (irq !== 1'b1) sb.fail("o_irq fell when LINE was cleared under DONE");
    apb.write(irq_addr, 32'h2);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) sb.fail("o_irq still high after DONE was cleared");
    apb.check(irq_addr, 0);

    // DONE of a one-line run, from the end of the last gate to the last beat
    scene_returns(ZONES, 10.0, 2.5);
    run_lines(1, 0);
    last_line = sb.drive_q[sb.drive_q.size()-1];
    rise = -1;
    fork
      while (!sb.idle() || irq === 1'b0) begin
        @(negedge clk);
        if (irq === 1'b1 && rise < 0) rise = cycle;
        if (cycle > watchdog - 10) break;
      end
      // BUSY polled from the first shot
      begin
        logic [31:0] status;
        longint when;
        wait_fires(1);
        do begin
          read_timed(clm_tb_reg("STATUS", 0), status, when);
          if (status[0] === 1'b1) busy_last = when;
        end while (status[0] === 1'b1 && cycle < watchdog - 10);
        busy_gone = when;
      end
    join
    $display("BUSY read 1 in cycle %0d and 0 in cycle %0d, last beat in cycle %0d", busy_last,
             busy_gone, sb.line_end_cycle);
    $display("DONE: o_irq rose %0d cycles after the last gate, %0d after the last beat",
             rise - last_line.fine_end, rise - sb.line_end_cycle);
    // BUSY falls in (busy_last, busy_gone], DONE reads 1 from the next cycle
    // and o_irq follows a cycle after that
    if (rise < 0) sb.fail("DONE never raised o_irq");
    else if (rise <= sb.line_end_cycle) sb.fail("DONE set before the last beat was accepted");
    else if (rise < busy_last + 3 || rise > busy_gone + 2)
      sb.fail($sformatf(
              "DONE raised o_irq in cycle %0d, BUSY fell between cycles %0d and %0d",
              rise,
              busy_last,
              busy_gone
              ));
    apb.check(irq_addr, 32'h3);
    check_status("after the one-line run", 0, 0);
    apb.write(enable_addr, 0);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) sb.fail("o_irq high with every enable clear");
    if (!irq_compared) sb.fail("o_irq was never compared with the model");
  endtask

  task automatic test_line_count();
    int length;
    longint read_cycle[$];
    logic [31:0] read_data[$];
    longint last_fire;
    cfg_random_channels();
    cfg.kc = 2;
    cfg.kf = 2;
    scene_returns(2, 10.0, 2.5);
    run_lines(3, 0);
    length = cfg.kc + cfg.kf;

    // Poll CTRL across the last shot
    wait_fires(3 * length - 1);
    forever begin
      logic [31:0] data;
      longint when;
      read_timed(clm_tb_reg("CTRL", 0), data, when);
      read_cycle.push_back(when);
      read_data.push_back(data);
      if (data[0] !== 1'b1 || read_cycle.size() > 2000) break;
    end
    last_fire = u_laser.last_fire_cycle;
    if (u_laser.fires != 3 * length)
      sb.fail($sformatf(
              "EN read %08h after %0d shots of %0d", read_data[$], u_laser.fires, 3 * length));
    foreach (read_cycle[i]) begin
      bit expected;
      // EN reads 0 from the second cycle after the last shot fires
      expected = read_cycle[i] <= last_fire + 1;
      if (read_data[i] !== 32'(expected))
        sb.fail($sformatf(
                "CTRL read in cycle %0d reads %08h, last shot in cycle %0d",
                read_cycle[i],
                read_data[i],
                last_fire
                ));
    end
    $display("EN first read 0 %0d cycles after the last shot", read_cycle[$] - last_fire);

    wait_idle();
    wait_quiet(3);
    apb.check(clm_tb_reg("CTRL", 0), 0);
    check_status("after three lines", 0, 0);

    // A second run after EN cleared itself
    scene_returns(2, 10.0, 2.5);
    run_lines(2);
    wait_quiet(3);
    apb.check(clm_tb_reg("CTRL", 0), 0);
    check_status("after two more lines", 0, 0);
  endtask

  task automatic test_disable_mid_line();
    int length;
    int skipped;
    int enable;
    enable = clm_tb_reg("CTRL_EN", 0);
    cfg_random_channels();
    cfg.kc = 2;
    cfg.kf = 2;
    cfg.line_count = 0;
    length = cfg.kc + cfg.kf;

    // EN cleared in the second line of an endless run
    scene_returns(2, 10.0, 2.5);
    repeat (2) sb.make_line(cfg, spad);
    configure(cfg);
    apb.write(clm_tb_reg("CTRL", 0), enable);
    wait_fires(length + 2);
    apb.write(clm_tb_reg("CTRL", 0), 0);
    apb.check(clm_tb_reg("CTRL", 0), 0);
    wait_idle();
    wait_quiet(3);
    check_status("after EN cleared", 0, 0);

    // EN cleared and set again within a line, then cleared in the next
    scene_returns(2, 10.0, 2.5);
    repeat (2) sb.make_line(cfg, spad);
    apb.write(clm_tb_reg("CTRL", 0), enable);
    wait_fires(2);
    skipped = u_laser.skipped;
    apb.write(clm_tb_reg("CTRL", 0), 0);
    apb.write(clm_tb_reg("CTRL", 0), enable);
    wait_fires(length - 1);
    if (u_laser.skipped != skipped)
      sb.fail($sformatf("%0d slots passed between the lines", u_laser.skipped - skipped));
    wait_fires(1);
    apb.write(clm_tb_reg("CTRL", 0), 0);
    wait_idle();
    wait_quiet(3);
    check_status("after the second stop", 0, 0);
  endtask

  task automatic test_update_busy();
    int enable;
    int update;
    enable = clm_tb_reg("CTRL_EN", 0);
    update = clm_tb_reg("CTRL_UPDATE", 0);
    for (int pass = 0; pass < 2; pass++) begin
      clm_tb_line first;
      logic [31:0] status;
      longint when;
      longint pending_seen;
      longint applied_seen;
      int beats_before;

      cfg_random_channels();
      cfg.line_count = 2;
      scene_returns(ZONES, 10.0, 2.5);
      sb.make_line(cfg, spad);
      first = sb.drive_q[sb.drive_q.size()-1];
      configure(cfg);

      // Settings of the next line, same period and line count
      cfg.seed = $urandom_range(1, 65535);
      cfg.kc = $urandom_range(2, 6);
      cfg.kf = $urandom_range(2, 6);
      cfg.coinc_n = $urandom_range(1, 3);
      cfg.window = $urandom_range(4, WIN_MAX);
      cfg.holdoff = $urandom_range(8, 16);
      cfg.blank = $urandom_range(0, 100);
      cfg.boxcar = $urandom_range(1, 4);
      foreach (cfg.t0[c]) cfg.t0[c] = $urandom_range(0, 1023);
      cfg.randomize_cal();
      scene_returns(ZONES, 10.0, 2.5);
      sb.make_line(cfg, spad);

      // In the second pass the sink takes nothing, so the apply cannot wait for it
      if (pass) u_sink.set_stall((first.cfg.kc + first.cfg.kf + cfg.kc + cfg.kf + 4) * cfg.period);
      beats_before = sb.beats_seen;
      u_laser.first_fire_after = -1;
      apb.write(clm_tb_reg("CTRL", 0), enable);
      wait_fires(2);
      stage(cfg);
      u_laser.request(cfg.seed, cfg.dither_en, cfg.kc, cfg.kf);
      apb.write(clm_tb_reg("CTRL", 0), enable | update);
      apb.check(clm_tb_reg("CTRL", 0), enable | update);
      check_status("update requested", 1, 1);

      // Poll until the apply
      pending_seen = -1;
      applied_seen = -1;
      for (int i = 0; i < 40000 && applied_seen < 0; i++) begin
        read_timed(clm_tb_reg("STATUS", 0), status, when);
        if (status[1] === 1'b1) pending_seen = when;
        else applied_seen = when;
        if (status[1] === 1'b1 && u_laser.first_fire_after >= 0)
          sb.fail($sformatf("cycle %0d: a line started with the update pending", when));
      end
      if (applied_seen < 0) begin
        sb.fail("the update was never applied");
      end else begin
        $display("apply seen between cycles %0d and %0d, %0d cycles after the last gate",
                 pending_seen, applied_seen, applied_seen - first.fine_end);
        if (pending_seen < first.fine_end)
          sb.fail("the update was applied before the last gate of the running line ended");
        if (pass && sb.beats_seen != beats_before)
          sb.fail("the sink took a beat although it was stalled");
      end
      while (u_laser.first_fire_after < 0 && cycle < watchdog - 10) @(posedge clk);
      if (u_laser.first_fire_after <= pending_seen)
        sb.fail($sformatf(
                "a line started in cycle %0d, update pending until %0d",
                u_laser.first_fire_after,
                pending_seen
                ));
      apb.check(clm_tb_reg("COINC", 0), cfg.coinc_n | (cfg.window << 8) | (cfg.holdoff << 16));
      apb.check(clm_tb_reg("LINE", 0), cfg.kc | (cfg.kf << 8));
      apb.check(clm_tb_reg("CTRL", 0), enable);

      wait_idle();
      u_sink.set_always();
      check_status("after the run", 0, 0);
    end
  endtask

  // Staged writes of the global settings, raw, after the channel settings
  // SPATIAL's undefined bits read zero before the apply
  function automatic logic [31:0] spatial_fields(logic [31:0] value);
    /* verilator no_inline_task */
    return value & (32'(SP_MODE_W'('1)) | (32'(5'h1F) << clm_tb_reg(
        "SPATIAL_N_SHIFT", 0
    )) | (32'(SP_WIN_W'('1)) << clm_tb_reg(
        "SPATIAL_WIN_SHIFT", 0
    )));
  endfunction

  // BLOOM's and BLOOM_SRC's undefined bits read zero before the apply
  localparam logic [31:0] BLOOM_FIELDS = 32'h00FF_0F33;
  localparam logic [31:0] BLOOM_SRC_FIELDS = 32'h0001_FFFF;

  task automatic stage_raw(int line, int period, int dither, int coinc, int blank, int peak,
                           int count, logic [31:0] spatial, logic [31:0] bloom = '0,
                           logic [31:0] bloom_src = '0);
    stage(cfg);
    apb.write(clm_tb_reg("LINE", 0), line);
    apb.write(clm_tb_reg("PERIOD", 0), period);
    apb.write(clm_tb_reg("LINE_COUNT", 0), count);
    apb.write(clm_tb_reg("DITHER", 0), dither);
    apb.write(clm_tb_reg("COINC", 0), coinc);
    apb.write(clm_tb_reg("BLANK", 0), blank);
    apb.write(clm_tb_reg("PEAK", 0), peak);
    apb.write(clm_tb_reg("SPATIAL", 0), spatial);
    apb.write(int'(REG_BLOOM), bloom);
    apb.write(int'(REG_BLOOM_SRC), bloom_src);
    apb.check(clm_tb_reg("LINE", 0), line);
    apb.check(clm_tb_reg("PERIOD", 0), period);
    apb.check(clm_tb_reg("DITHER", 0), dither);
    apb.check(clm_tb_reg("COINC", 0), coinc);
    apb.check(clm_tb_reg("BLANK", 0), blank);
    apb.check(clm_tb_reg("PEAK", 0), peak);
    apb.check(clm_tb_reg("SPATIAL", 0), spatial_fields(spatial));
    apb.check(int'(REG_BLOOM), bloom & BLOOM_FIELDS);
    apb.check(int'(REG_BLOOM_SRC), bloom_src & BLOOM_SRC_FIELDS);
    apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_UPDATE", 0));
  endtask

  // Check the clamped values, then run one line on them
  task automatic run_clamped();
    int dither_en;
    dither_en = clm_tb_reg("DITHER_EN", 0);
    cfg.line_count = 1;
    apb.check(clm_tb_reg("LINE", 0), cfg.kc | (cfg.kf << 8));
    apb.check(clm_tb_reg("PERIOD", 0), cfg.period);
    apb.check(clm_tb_reg("DITHER", 0), cfg.seed | (cfg.dither_en ? dither_en : 0));
    apb.check(clm_tb_reg("COINC", 0), cfg.coinc_n | (cfg.window << 8) | (cfg.holdoff << 16));
    apb.check(clm_tb_reg("BLANK", 0), cfg.blank);
    apb.check(clm_tb_reg("PEAK", 0), cfg.boxcar | (cfg.cfar_k << 8) | (cfg.min_sep << 16));
    apb.check(clm_tb_reg("SPATIAL", 0), spatial_word(cfg));
    apb.check(int'(REG_BLOOM), bloom_word(cfg));
    apb.check(int'(REG_BLOOM_SRC), cfg.bl_src_min);
    check_status("after the apply", 0, 0);
    u_laser.apply(cfg.period, cfg.seed, cfg.dither_en, cfg.kc, cfg.kf);
    sb.make_line(cfg, spad);
    apb.write(clm_tb_reg("CTRL", 0), clm_tb_reg("CTRL_EN", 0));
    wait_idle();
    check_counters("after the clamped line");
  endtask

  task automatic test_clamp_apply();
    int dither_en;
    dither_en = clm_tb_reg("DITHER_EN", 0);
    cfg_random_channels();

    // Low side: KC 0, KF 0, P 100, SEED 0, N 0, WINDOW 1, HOLDOFF 3, BOXCAR 0,
    // MIN_SEP 2, SP_N 0, BL_RADIUS 0, BL_SHIFT 0, and every undefined bit of
    // SPATIAL, BLOOM and BLOOM_SRC set
    scene_returns(1, 10.0, 2.5, 2.0e-3);
    stage_raw(0, 100, dither_en, 1 << 8 | 3 << 16, 20, 'h30 << 8 | 2 << 16, 1, ~spatial_fields('1),
              ~BLOOM_FIELDS, ~BLOOM_SRC_FIELDS);
    cfg.kc = 1;
    cfg.kf = 1;
    cfg.period = 960;
    cfg.seed = 1;
    cfg.dither_en = 1;
    cfg.coinc_n = 1;
    cfg.window = 2;
    cfg.holdoff = 8;
    cfg.blank = 20;
    cfg.boxcar = 1;
    cfg.cfar_k = 'h30;
    cfg.min_sep = 8;
    cfg.sp_mode = 0;
    cfg.sp_n = 1;
    cfg.sp_win = 0;
    cfg.bl_mode = 0;
    cfg.bl_radius = 1;
    cfg.bl_shift = 1;
    cfg.bl_tol = 0;
    cfg.bl_src_min = 0;
    run_clamped();

    // High side on solid hits: N 31, WINDOW 63, HOLDOFF 40, BOXCAR 7, and
    // every bit of SPATIAL, BLOOM and BLOOM_SRC set (SP_MODE 3, SP_N 31,
    // SP_WIN 15, BL_MODE 3, BL_RADIUS 3, BL_SHIFT 15)
    scene_clear();
    for (int c = 0; c < NUM_CH; c++) spad.scene[c].solid = 1;
    stage_raw(2 | 2 << 8, 960, 'h1234, 31 | 63 << 8 | 40 << 16, 0, 7 | 'h30 << 8 | 16 << 16, 1, '1,
              '1, '1);
    cfg.kc = 2;
    cfg.kf = 2;
    cfg.seed = 'h1234;
    cfg.dither_en = 0;
    cfg.coinc_n = SPADS;
    cfg.window = WIN_MAX;
    cfg.holdoff = 32;
    cfg.blank = 0;
    cfg.boxcar = 4;
    cfg.min_sep = 16;
    cfg.sp_mode = 2;
    cfg.sp_n = SPADS;
    cfg.sp_win = SP_WIN_MAX;
    cfg.bl_mode = 2;
    cfg.bl_radius = 2;
    cfg.bl_shift = 8;
    cfg.bl_tol = 255;
    cfg.bl_src_min = 'h1FFFF;
    run_clamped();

    // BLANK past the gate on bright ambient, and SPATIAL and BLOOM just past
    // their maxima (SP_MODE 3, SP_N SPADS + 1, SP_WIN 9, BL_SHIFT 9)
    scene_clear();
    for (int c = 0; c < NUM_CH; c++) begin
      spad.scene[c].ambient   = 0.25;
      spad.scene[c].dead_bins = 2;
    end
    stage_raw(1 | 1 << 8, 960, 'h0042, 1 | 8 << 8 | 8 << 16, 'h1FFF, 2 | 'h30 << 8 | 16 << 16, 1,
              3 | (SPADS + 1) << clm_tb_reg("SPATIAL_N_SHIFT", 0) | (SP_WIN_MAX + 1) << clm_tb_reg(
              "SPATIAL_WIN_SHIFT", 0),
              1 | 2 << BLOOM_RADIUS_SHIFT | 9 << BLOOM_SHIFT_SHIFT | 'h80 << BLOOM_TOL_SHIFT,
              'h12345);
    cfg.kc = 1;
    cfg.kf = 1;
    cfg.seed = 'h42;
    cfg.coinc_n = 1;
    cfg.window = 8;
    cfg.holdoff = 8;
    cfg.blank = GATE_BINS - 1;
    cfg.boxcar = 2;
    cfg.sp_mode = 2;
    cfg.sp_n = SPADS;
    cfg.sp_win = SP_WIN_MAX;
    cfg.bl_mode = 1;
    cfg.bl_radius = 2;
    cfg.bl_shift = 8;
    cfg.bl_tol = 'h80;
    cfg.bl_src_min = 'h12345;
    run_clamped();
    if (sb.singles_total[0] == 0) sb.fail("no hit passed in the last gate bin");
  endtask

  // Constrained random run
  // Mean hits of one line, above which a seed is thinned so that a run stays
  // short. Lines are shortened first, then the brightest channel is dimmed.
  localparam real RANDOM_LINE_HITS = 8.0e5;

  function automatic real line_hits(clm_tb_cfg c);
    line_hits = 0.0;
    for (int ch = 0; ch < NUM_CH; ch++) line_hits += spad.scene[ch].mean_hits();
    line_hits = line_hits * (c.kc + c.kf);
  endfunction

  function automatic void random_scene(clm_tb_cfg c);
    real hits;
    scene_clear();
    for (int ch = 0; ch < NUM_CH; ch++) spad.scene[ch].draw_random(c.t0[ch], ZONES + 1);
    flow_random_reflector(c, 0);
    hits = line_hits(c);
    while (hits > RANDOM_LINE_HITS && c.kc + c.kf > 2) begin
      if (c.kc > c.kf) c.kc--;
      else c.kf--;
      hits = line_hits(c);
    end
    while (hits > RANDOM_LINE_HITS) begin
      int brightest;
      brightest = 0;
      for (int ch = 1; ch < NUM_CH; ch++)
      if (spad.scene[ch].ambient > spad.scene[brightest].ambient) brightest = ch;
      spad.scene[brightest].ambient = spad.scene[brightest].ambient / 2.0;
      hits = line_hits(c);
    end
  endfunction

  function automatic void print_random(string title, clm_tb_cfg c);
    print_settings(title, c, spad);
  endfunction

  function automatic void print_settings(string title, clm_tb_cfg c, clm_tb_spad_model model);
    /* verilator no_inline_task */
    string text;
    $display("%s: KC %0d KF %0d P %0d LINE_COUNT %0d SEED %04h DITHER_EN %0d", title, c.kc, c.kf,
             c.period, c.line_count, c.seed, c.dither_en);
    $display("  N %0d WINDOW %0d HOLDOFF %0d BLANK %0d BOXCAR %0d CFAR_K %02h MIN_SEP %0d",
             c.coinc_n, c.window, c.holdoff, c.blank, c.boxcar, c.cfar_k, c.min_sep);
    flow_print_bloom("  blooming", c);
    text = "  WALK";
    foreach (c.walk[i]) text = {text, $sformatf(" %0d", c.walk[i])};
    $display("%s", text);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      clm_tb_scene sc;
      sc = model.scene[ch];
      text = $sformatf(
          "  ch %0d: MASK %0h T0 %0d CAL %0d, ambient %.3g dead %0d crosstalk %.3f afterpulse %.3f (%0d to %0d)",
          ch,
          c.mask[ch],
          c.t0[ch],
          c.cal[ch],
          sc.ambient,
          sc.dead_bins,
          sc.crosstalk,
          sc.afterpulse,
          sc.afterpulse_min,
          sc.afterpulse_max
      );
      foreach (sc.return_pos[r])
      text = {
        text,
        $sformatf(
            ", return at gate %.0f sigma %.2f photons %.2f",
            sc.return_pos[r] - c.t0[ch],
            sc.return_sigma[r],
            sc.return_photons[r]
        )
      };
      $display("%s", text);
    end
  endfunction

  task automatic wait_fire_total(int total);
    while (u_laser.fires < total) @(posedge clk);
  endtask

  // Staged registers against the last applied settings
  task automatic check_staged(clm_tb_cfg c);
    reg_word_t words[$];
    staged_words(c, words);
    foreach (words[i])
      if (words[i].select) apb.write(words[i].addr, words[i].value);
      else apb.check(words[i].addr, words[i].value);
  endtask

  task automatic test_random();
    clm_tb_cfg after;
    clm_tb_cfg last;
    int lines;
    int update_line;
    bit endless;
    int length[$];
    int first_fire[$];
    int enable;
    int fires;
    int sink_mode;
    int skipped;
    int echoes;
    clm_tb_line made[$];
    logic [31:0] data;
    enable = clm_tb_reg("CTRL_EN", 0);

    // Run shape
    lines = $urandom_range(2, 3);
    update_line = $urandom_range(0, 2) == 0 ? $urandom_range(0, lines - 2) : -1;
    endless = $urandom_range(0, 3) == 0;
    $display("random run: %0d lines, %s, update %s", lines,
             endless ? "endless run stopped by EN" : "counted run",
             update_line < 0 ? "none" : $sformatf("in line %0d", update_line));

    // Settings and scene of the first lines
    cfg.draw_random();
    flow_random_bloom(cfg);
    cfg.period = $urandom_range(960, 1100);
    cfg.line_count = endless ? 0 : lines;
    random_scene(cfg);
    cfg.clamp_all();
    print_random("settings", cfg);
    last  = cfg;
    fires = 0;
    for (int i = 0; i < lines; i++) begin
      // The update keeps the period and the line count
      if (i == update_line + 1 && update_line >= 0) begin
        after = cfg.copy();
        after.draw_random();
        flow_random_bloom(after);
        random_scene(after);
        after.clamp_all();
        print_random("settings after the update", after);
        last = after;
      end
      first_fire.push_back(fires);
      length.push_back(last.kc + last.kf);
      fires += last.kc + last.kf;
      sb.make_line(last, spad);
      made.push_back(sb.drive_q[$]);
    end

    // Interrupts and settings
    irq_check = 1;
    apb.write(clm_tb_reg("IRQ_ENABLE", 0), $urandom & 'hD);
    configure(cfg);
    if (update_line >= 0) stage(after);

    // Sink
    sink_mode = $urandom_range(0, 9);
    case (sink_mode)
      0, 1, 2: $display("sink always ready");
      3: begin
        int stall;
        stall = $urandom_range(2000, 40000);
        $display("sink stalled for %0d cycles, then ready", stall);
        u_sink.set_stall(stall);
      end
      default: begin
        int percent;
        percent = $urandom_range(2, 100);
        $display("sink ready in %0d%% of cycles at random", percent);
        u_sink.set_random(percent);
      end
    endcase

    // Run, with the update and the stop written inside a line
    fires   = u_laser.fires;
    skipped = u_laser.skipped;
    apb.write(clm_tb_reg("CTRL", 0), enable);
    if (update_line >= 0) begin
      wait_fire_total(fires + first_fire[update_line] + $urandom_range(1, length[update_line] - 1));
      u_laser.request(after.seed, after.dither_en, after.kc, after.kf);
      apb.write(clm_tb_reg("CTRL", 0), enable | clm_tb_reg("CTRL_UPDATE", 0));
    end
    if (endless) begin
      wait_fire_total(fires + first_fire[lines-1] + $urandom_range(1, length[lines-1] - 1));
      if (u_laser.shot_in_line == 0) sb.fail("testbench: EN cleared between lines");
      apb.write(clm_tb_reg("CTRL", 0), 0);
    end
    wait_idle();
    skipped = u_laser.skipped - skipped;
    cfg = last;
    wait_quiet(3);

    // Registers after the run
    apb.check(clm_tb_reg("CTRL", 0), 0);
    check_status("after the random run", 0, 0);
    check_counters("after the random run");
    check_staged(last);
    apb.read(clm_tb_reg("IRQ_STATUS", 0), data);
    echoes = 0;
    foreach (made[i])
      for (int p = 0; p < made[i].cfg.records(); p++) echoes += made[i].valid_echoes(p);
    $display("valid echoes %0d of %0d, slots passed without a shot in the run %0d", echoes,
             lines * LINE_BEATS, skipped);
  endtask

  // Each test runs in a process of its own, started by the main process
  // below. Verilator compiles a process as one C++ function, and a single
  // process that called every test made a function too large to compile in
  // a reasonable time.
  bit test_go = 1'b0;
  bit test_claimed = 1'b0;
  bit test_over = 1'b0;

  `define CLM_TB_TEST(NAME, TASK) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_claimed = 1'b1; \
      TASK(); \
      test_over = 1'b1; \
    end \
  end

  // A test run again with spatial coincidence on
  `define CLM_TB_TEST_SP(NAME, TASK, MODE) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_claimed = 1'b1; \
      cfg.sp_mode = MODE; \
      TASK(); \
      test_over = 1'b1; \
    end \
  end

  `CLM_TB_TEST("top_line", test_line)
  `CLM_TB_TEST("top_window_straddle", test_window_straddle)
  `CLM_TB_TEST("top_t0_prev", test_t0_prev)
  `CLM_TB_TEST("top_edge_bins", test_edge_bins)
  `CLM_TB_TEST("top_close_returns", test_close_returns)
  `CLM_TB_TEST("top_sunlight", test_sunlight)
  `CLM_TB_TEST("top_mid_gate", test_mid_gate)
  `CLM_TB_TEST("top_reset_stream", test_reset_stream)
  `CLM_TB_TEST("top_reset_shot", test_reset_shot)
  `CLM_TB_TEST("top_wide_return", test_wide_return)
  `CLM_TB_TEST("top_dark", test_dark)
  `CLM_TB_TEST("top_period_bytes", test_period_bytes)
  `CLM_TB_TEST("top_zone_latency", test_zone_latency)
  `CLM_TB_TEST("top_record_latency", test_record_latency)
  `CLM_TB_TEST("top_backpressure", test_backpressure)
  `CLM_TB_TEST("top_dense", test_dense)
  `CLM_TB_TEST("top_counters", test_counters)
  `CLM_TB_TEST("top_irq_status", test_irq_status)
  `CLM_TB_TEST("top_line_count", test_line_count)
  `CLM_TB_TEST("top_disable_mid_line", test_disable_mid_line)
  `CLM_TB_TEST("top_update_busy", test_update_busy)
  `CLM_TB_TEST("top_clamp_apply", test_clamp_apply)
  `CLM_TB_TEST("top_random", test_random)
  `CLM_TB_TEST("top_dma_capture", test_dma_capture)
  `CLM_TB_TEST("top_dma_bandwidth", test_dma_bandwidth)
  `CLM_TB_TEST("top_dma_overrun", test_dma_overrun)
  `CLM_TB_TEST("top_dma_error", test_dma_error)
  `CLM_TB_TEST("top_dma_4k", test_dma_4k)
  `CLM_TB_TEST("top_dma_reset", test_dma_reset)
  `CLM_TB_TEST("top_dma_random", test_dma_random)
  `CLM_TB_TEST("top_dma_err_overrun", test_dma_err_overrun)
  `CLM_TB_TEST("top_dma_lost_many", test_dma_lost_many)
  `CLM_TB_TEST("top_dma_arm_complete", test_dma_arm_complete)
  `CLM_TB_TEST("top_dma_reset_burst", test_dma_reset_burst)
  `CLM_TB_TEST("top_stat_periods", test_stat_periods)
  `CLM_TB_TEST("top_stat_alarms", test_stat_alarms)
  `CLM_TB_TEST("top_stat_reset", test_stat_reset)
  `CLM_TB_TEST("top_w1c_collide", test_w1c_collide)
  `CLM_TB_TEST("top_write_in_apply", test_write_in_apply)
  `CLM_TB_TEST("top_cnt_clr_accept", test_cnt_clr_accept)
  `CLM_TB_TEST("top_dma_outstanding", test_dma_outstanding)
  `CLM_TB_TEST("top_stat_random", test_stat_random)
  `CLM_TB_TEST("top_flash_line", test_flash_line)
  `CLM_TB_TEST("top_flash_dense", test_flash_dense)
  `CLM_TB_TEST("top_flash_latency", test_flash_latency)
  `CLM_TB_TEST("top_flash_backpressure", test_flash_backpressure)
  `CLM_TB_TEST("top_flash_row", test_flash_row)
  `CLM_TB_TEST("top_flash_dma", test_flash_dma)
  `CLM_TB_TEST("top_flash_stat", test_flash_stat)
  `CLM_TB_TEST("top_flash_mid_gate", test_flash_mid_gate)
  `CLM_TB_TEST("top_flash_random", test_flash_random)
  `CLM_TB_TEST("top_flash_run_control", test_flash_run_control)
  `CLM_TB_TEST("top_flash_credit_hold", test_flash_credit_hold)
  `CLM_TB_TEST("top_flash_settle_line", test_flash_settle_line)
  `CLM_TB_TEST("top_spatial_line", test_spatial_line)
  `CLM_TB_TEST("top_spatial_mask", test_spatial_mask)
  `CLM_TB_TEST("top_spatial_own_hit", test_spatial_own_hit)
  `CLM_TB_TEST("top_spatial_edge", test_spatial_edge)
  `CLM_TB_TEST("top_spatial_flash", test_spatial_flash)
  `CLM_TB_TEST("top_spatial_random", test_spatial_random)

  initial begin
    int seed;
    int errors;
    string dir;
    longint limit;

    rst_n = 1'b0;
    spad_hit = '0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;

`ifdef CLM_TB_PORTS_ONLY
    sb.observe = 0;
`endif
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_line";
    if ($value$plusargs("dir=%s", dir)) sb.dir = dir;
    if ($value$plusargs("model=%s", dir)) sb.model_dir = dir;
    if ($value$plusargs("model_timeout=%d", limit)) model_timeout = int'(limit);
    void'($system($sformatf("mkdir -p %s", sb.dir)));
    if ($value$plusargs("watchdog=%d", limit)) watchdog = limit;
    ci_form = $test$plusargs("ci");
    void'($urandom(seed));
    cfg  = new();
    spad = new();
    $display("test %s, seed %0d, NUM_CH %0d SPADS %0d WIN_MAX %0d ZONES %0d%s", test_name, seed,
             NUM_CH, SPADS, WIN_MAX, ZONES, ci_form ? ", CI form" : "");

    hold_reset(8);
    repeat (4) @(posedge clk);

    test_go = 1'b1;
    @(posedge clk);
    if (!test_claimed) sb.fail({"unknown test ", test_name});
    else wait (test_over);

    sb.final_check();

    // Figures
    if (sb.zone_latency_max >= 0) begin
      $display("MEASURE zone_latency %0d %0d", sb.zone_latency_max, ZONE_LIMIT);
      if (sb.zone_latency_max > ZONE_LIMIT) sb.fail("zone decision over its limit");
    end else if (zone_latency_wanted) begin
      sb.fail("zone latency not measured");
    end
    if (sb.ready_always && sb.record_latency_max >= 0) begin
      $display("MEASURE record_latency %0d %0d", sb.record_latency_max, RECORD_LIMIT);
      if (sb.record_latency_max > RECORD_LIMIT) sb.fail("last record over its limit");
    end else if (record_latency_wanted) begin
      sb.fail("record latency not measured");
    end
    $display(
        "shots %0d, zone loads %0d, fine buffers %0d, beats %0d (%0d marked, %0d with VALID cleared), lines %0d, cycles %0d",
        sb.shots, sb.zone_loads, sb.fine_checks, sb.beats_seen, sb.tuser_marked, sb.tuser_cleared,
        sb.lines_done, cycle);

    errors = sb.errors + apb.errors + u_laser.errors + u_sink.errors;
    if (errors == 0) $display("TEST PASSED");
    else if (sb.first_error != "") $display("TEST FAILED: %s", sb.first_error);
    else $display("TEST FAILED: %0d errors in the monitors", errors);
    $finish;
  end

  // Tests with spatial coincidence on. Processes take their random seeds in
  // the order they are declared, so these come after every other process
  // and leave the random draws of the other tests as they were.
  `CLM_TB_TEST_SP("top_zone_latency_sp1", test_zone_latency, 1)
  `CLM_TB_TEST_SP("top_zone_latency_sp2", test_zone_latency, 2)
  `CLM_TB_TEST_SP("top_record_latency_sp1", test_record_latency, 1)
  `CLM_TB_TEST_SP("top_record_latency_sp2", test_record_latency, 2)
  `CLM_TB_TEST("top_spatial_skew", test_spatial_skew)
  `CLM_TB_TEST_SP("top_dma_err_overrun_sp1", test_dma_err_overrun, 1)
  `CLM_TB_TEST_SP("top_dma_err_overrun_sp2", test_dma_err_overrun, 2)
  `CLM_TB_TEST_SP("top_flash_latency_sp1", test_flash_latency, 1)
  `CLM_TB_TEST_SP("top_flash_latency_sp2", test_flash_latency, 2)
  `CLM_TB_TEST("top_spatial_count_delay", test_spatial_count_delay)
  `CLM_TB_TEST("top_bloom_retro_r1", test_bloom_retro_r1)
  `CLM_TB_TEST("top_bloom_retro_r2", test_bloom_retro_r2)
  `CLM_TB_TEST("top_bloom_flash", test_bloom_flash)
  `CLM_TB_TEST("top_bloom_neighbours", test_bloom_neighbours)
  `CLM_TB_TEST("top_bloom_single", test_bloom_single)
  `CLM_TB_TEST("top_bloom_tolerance", test_bloom_tolerance)
  `CLM_TB_TEST("top_bloom_ratio", test_bloom_ratio)
  `CLM_TB_TEST("top_bloom_chain", test_bloom_chain)
  `CLM_TB_TEST("top_bloom_lanes", test_bloom_lanes)

  // Tests with blooming suppression on, after every other process for the
  // same reason
  `define CLM_TB_TEST_BL(NAME, TASK, MODE, RADIUS) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_claimed = 1'b1; \
      flow_bloom(cfg, MODE, RADIUS, 1, 8, 'h8000); \
      TASK(); \
      test_over = 1'b1; \
    end \
  end

  `CLM_TB_TEST("top_record_latency_bl", test_record_latency_bl)
  `CLM_TB_TEST("top_bloom_apply_idle", test_bloom_apply_idle)
  `CLM_TB_TEST("top_bloom_apply_disable", test_bloom_apply_disable)
  `CLM_TB_TEST("top_bloom_stall_apply", test_bloom_stall_apply)
  `CLM_TB_TEST("top_bloom_dense", test_bloom_dense)
  `CLM_TB_TEST_BL("top_bloom_flash_dense", test_flash_dense, 2, 2)
  `CLM_TB_TEST("top_bloom_backpressure", test_bloom_backpressure)
  `CLM_TB_TEST_BL("top_bloom_flash_backpressure", test_flash_backpressure, 1, 2)
  `CLM_TB_TEST("top_bloom_mid_line", test_bloom_mid_line)

  // Run control, after every other process for the same reason
  `CLM_TB_TEST("top_line_count_restart", test_line_count_restart)
endmodule
