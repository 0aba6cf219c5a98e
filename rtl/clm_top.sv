// Clematis-dToF ranging processor. NUM_CH channel slices feed two shared
// ranging lanes, and the records leave in pixel order on the stream. In
// flash mode each shot serves the row driven on o_row, so the slices
// measure ROWS rows of pixels in turn.
module clm_top
  import clm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SPAD sampler
    input logic [NUM_CH-1:0][SPADS-1:0][SUB-1:0] i_spad_hit,

    // Laser driver
    output logic             o_laser_fire,
    output logic [SUB_W-1:0] o_laser_phase,
    output logic [ROW_W-1:0] o_row,

    // APB4 registers
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,

    // AXI4-Stream records
    output logic              o_tvalid,
    input  logic              i_tready,
    output logic [BEAT_W-1:0] o_tdata,
    output logic              o_tlast,
    output logic              o_tuser,

    // AXI4 histogram write master
    output logic                    o_awvalid,
    input  logic                    i_awready,
    output logic [  AXI_ADDR_W-1:0] o_awaddr,
    output logic [             7:0] o_awlen,
    output logic [             2:0] o_awsize,
    output logic [             1:0] o_awburst,
    output logic [             3:0] o_awcache,
    output logic [             2:0] o_awprot,
    output logic                    o_wvalid,
    input  logic                    i_wready,
    output logic [  AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_DATA_W/8-1:0] o_wstrb,
    output logic                    o_wlast,
    input  logic                    i_bvalid,
    output logic                    o_bready,
    input  logic [             1:0] i_bresp,

    output logic o_irq
);

  // Supported builds
  // A lane ranges one zone every 16 cycles and serves half the channels, so
  // the last record of a line leaves about 16 * ceil(NUM_CH / 2) * ZONES + 36
  // cycles after the last fine gate. With blooming suppression on, a pixel
  // also waits for the BL_RADIUS pixels after it to be ranged. Up to 64
  // channel zones keep both inside the 640-cycle bound, and the coincidence
  // loop has been timed at 16 SPADs.
  if (NUM_CH < 1 || NUM_CH > 32) begin : g_refuse_num_ch
    $error("clm_top: NUM_CH is %0d, and a build takes 1 to 32", NUM_CH);
  end
  if (SPADS < 1 || SPADS > 16) begin : g_refuse_spads
    $error("clm_top: SPADS is %0d, and a build takes 1 to 16", SPADS);
  end
  if (WIN_MAX < 2 || WIN_MAX > 32) begin : g_refuse_win_max
    $error("clm_top: WIN_MAX is %0d, and a build takes 2 to 32", WIN_MAX);
  end
  if (ZONES < 1 || ZONES > 3) begin : g_refuse_zones
    $error("clm_top: ZONES is %0d, and a build takes 1 to 3", ZONES);
  end
  if (ROWS < 1 || ROWS > 4) begin : g_refuse_rows
    $error("clm_top: ROWS is %0d, and a build takes 1 to 4", ROWS);
  end
  if (NUM_CH * ZONES > LOAD_MAX) begin : g_refuse_load
    $error(
        "clm_top: NUM_CH x ZONES is %0d, above 64, so the last record would miss the 640-cycle bound",
        NUM_CH * ZONES
    );
  end

  // Reset distribution
  // Internal logic leaves reset RST_STAGES cycles after the pin. The port
  // handshake flops also take the pin itself, so every port is closed from
  // the first reset cycle until the last stage has left reset.
  logic [RST_STAGES-1:0] rst_stage_r;
  logic                  rst_n;
  logic                  port_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rst_stage_r <= '0;
    end else begin
      rst_stage_r <= {rst_stage_r[RST_STAGES-2:0], 1'b1};
    end
  end

  assign rst_n      = rst_stage_r[RST_STAGES-1];
  assign port_rst_n = i_rst_n & rst_n;

  // Configuration and control
  cfg_t                                                        cfg;
  walk_t                                                       walk;
  ch_cfg_t     [         ROWS-1:0][     NUM_CH-1:0]            pix_cfg;
  logic        [         ROWS-1:0][     NUM_CH-1:0][      1:0] sp_usable;
  logic                                                        mode_change;
  logic                                                        cnt_clr;
  logic                                                        upd_pending;
  logic                                                        enable;
  logic                                                        enable_clr;
  logic                                                        apply;
  logic                                                        busy;
  logic                                                        run_done;
  logic        [        IRQ_W-1:0]                             irq_event;
  shot_t                                                       shot;
  logic        [       NUM_CH-1:0]                             chan_idle;
  logic                                                        gates_idle;

  // Channel side
  logic        [       NUM_CH-1:0][           31:0]            singles;
  logic        [       NUM_CH-1:0][           31:0]            accepts;
  stat_cnt_t   [       NUM_CH-1:0]                             stat_cnt;
  logic        [       NUM_CH-1:0]                             zone_load;
  logic        [       NUM_CH-1:0][      AMB_W-1:0]            ambient;
  logic        [       NUM_CH-1:0]                             fine_ready;
  fine_info_t  [       NUM_CH-1:0]                             fine_info;
  logic        [       NUM_CH-1:0]                             fine_done;
  logic        [       NUM_CH-1:0][     ZONE_W-1:0]            rd_zone;
  logic        [       NUM_CH-1:0][ ZONE_IDX_W-1:0]            rd_idx_a;
  logic        [       NUM_CH-1:0][ ZONE_IDX_W-1:0]            rd_idx_b;
  logic        [       NUM_CH-1:0][  LANE_BINS-1:0][BIN_W-1:0] rd_bins_a;
  logic        [       NUM_CH-1:0][  LANE_BINS-1:0][BIN_W-1:0] rd_bins_b;
  logic        [       NUM_CH-1:0]                             dma_gnt;
  logic        [       NUM_CH-1:0]                             dma_valid;
  logic        [       NUM_CH-1:0][     WORD_W-1:0]            dma_data;
  logic        [       NUM_CH-1:0][            1:0]            bank_readable;
  logic        [       NUM_CH-1:0][            1:0]            bank_lost;
  sp_flag_t    [       NUM_CH-1:0]                             sp_flag;

  // Readout and statistics
  dma_cfg_t                                                    dma_cfg;
  logic                                                        dma_arm;
  dma_status_t                                                 dma_status;
  logic                                                        dma_irq;
  logic        [       NUM_CH-1:0]                             dma_req;
  logic                                                        dma_bank;
  logic        [       NUM_CH-1:0][BANK_ADDR_W-1:0]            dma_addr;
  logic        [STAT_PERIOD_W-1:0]                             stat_period;
  logic                                                        stat_restart;
  stat_thr_t   [       NUM_CH-1:0]                             stat_thr;
  logic        [       NUM_CH-1:0]                             alarm_clr_noret;
  logic        [       NUM_CH-1:0]                             alarm_clr_sat;
  stat_snap_t  [       NUM_CH-1:0]                             stat_snap;
  logic        [       NUM_CH-1:0][      AMB_W-1:0]            stat_ambient;
  logic        [       NUM_CH-1:0]                             alarm_noret;
  logic        [       NUM_CH-1:0]                             alarm_sat;
  logic        [ STAT_COUNT_W-1:0]                             stat_periods;
  logic                                                        stat_irq;

  // Record side
  logic        [        LANES-1:0]                             res_valid;
  lane_res_t   [        LANES-1:0]                             res;
  logic                                                        credit;
  logic                                                        line_written;
  logic                                                        line_sent;
  logic                                                        bl_final_valid;
  bl_final_t                                                   bl_final;
  logic                                                        bloom_idle;

  clm_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_port_rst_n     (port_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .i_apply          (apply),
      .o_upd_pending    (upd_pending),
      .o_mode_change    (mode_change),
      .o_enable         (enable),
      .i_enable_clr     (enable_clr),
      .i_busy           (busy),
      .i_irq_event      (irq_event),
      .o_irq            (o_irq),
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

  clm_seq u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_port_rst_n  (port_rst_n),
      .i_cfg         (cfg),
      .i_enable      (enable),
      .i_upd_pending (upd_pending),
      .i_mode_change (mode_change),
      .o_apply       (apply),
      .o_enable_clr  (enable_clr),
      .i_credit      (credit),
      .i_line_written(line_written),
      .i_gates_idle  (gates_idle),
      .i_bloom_idle  (bloom_idle),
      .o_shot        (shot),
      .o_laser_fire  (o_laser_fire),
      .o_laser_phase (o_laser_phase),
      .o_row         (o_row),
      .o_busy        (busy),
      .o_done        (run_done)
  );

  // The row may change only while every front end is idle
  assign gates_idle = &chan_idle;

  // With one channel no slice reads the flags
  if (NUM_CH == 1) begin : g_no_neighbour
    logic unused_sp_flag;
    assign unused_sp_flag = ^sp_flag;
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_chan
    ch_cfg_t  [ROWS-1:0]      chan_pix_cfg;
    logic     [ROWS-1:0][1:0] chan_sp_usable;
    sp_flag_t                 sp_flag_lo;
    sp_flag_t                 sp_flag_hi;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign chan_pix_cfg[row]   = pix_cfg[row][ch];
      assign chan_sp_usable[row] = sp_usable[row][ch];
    end

    // Neighbour flags, none beyond the edge channels
    if (ch > 0) begin : g_lo
      assign sp_flag_lo = sp_flag[ch-1];
    end else begin : g_lo_edge
      assign sp_flag_lo = '0;
    end
    if (ch < NUM_CH - 1) begin : g_hi
      assign sp_flag_hi = sp_flag[ch+1];
    end else begin : g_hi_edge
      assign sp_flag_hi = '0;
    end

    clm_chan u_chan (
        .i_clk          (i_clk),
        .i_rst_n        (rst_n),
        .i_shot         (shot),
        .i_cfg          (cfg),
        .i_pix_cfg      (chan_pix_cfg),
        .i_hit          (i_spad_hit[ch]),
        .i_sp_usable    (chan_sp_usable),
        .i_sp_flag_lo   (sp_flag_lo),
        .i_sp_flag_hi   (sp_flag_hi),
        .o_sp_flag      (sp_flag[ch]),
        .i_cnt_clr      (cnt_clr),
        .o_singles      (singles[ch]),
        .o_accepts      (accepts[ch]),
        .o_stat_cnt     (stat_cnt[ch]),
        .o_idle         (chan_idle[ch]),
        .o_zone_load    (zone_load[ch]),
        .o_ambient      (ambient[ch]),
        .o_ready        (fine_ready[ch]),
        .o_info         (fine_info[ch]),
        .i_done         (fine_done[ch]),
        .i_rd_zone      (rd_zone[ch]),
        .i_rd_idx_a     (rd_idx_a[ch]),
        .i_rd_idx_b     (rd_idx_b[ch]),
        .o_rd_bins_a    (rd_bins_a[ch]),
        .o_rd_bins_b    (rd_bins_b[ch]),
        .i_dma_req      (dma_req[ch]),
        .i_dma_bank     (dma_bank),
        .i_dma_addr     (dma_addr[ch]),
        .o_dma_gnt      (dma_gnt[ch]),
        .o_dma_valid    (dma_valid[ch]),
        .o_dma_data     (dma_data[ch]),
        .o_bank_readable(bank_readable[ch]),
        .o_bank_lost    (bank_lost[ch])
    );
  end

  clm_rng u_rng (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_walk     (walk),
      .i_pix_cfg  (pix_cfg),
      .i_ready    (fine_ready),
      .i_info     (fine_info),
      .o_done     (fine_done),
      .o_rd_zone  (rd_zone),
      .o_rd_idx_a (rd_idx_a),
      .o_rd_idx_b (rd_idx_b),
      .i_rd_bins_a(rd_bins_a),
      .i_rd_bins_b(rd_bins_b),
      .o_res_valid(res_valid),
      .o_res      (res)
  );

  clm_bloom u_bloom (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_port_rst_n (port_rst_n),
      .i_cfg        (cfg),
      .i_res_valid  (res_valid),
      .i_res        (res),
      .o_final_valid(bl_final_valid),
      .o_final      (bl_final),
      .o_idle       (bloom_idle)
  );

  clm_out u_out (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_port_rst_n  (port_rst_n),
      .i_cfg         (cfg),
      .i_res_valid   (res_valid),
      .i_res         (res),
      .i_final_valid (bl_final_valid),
      .i_final       (bl_final),
      .o_credit      (credit),
      .o_line_written(line_written),
      .o_line_sent   (line_sent),
      .o_tvalid      (o_tvalid),
      .i_tready      (i_tready),
      .o_tdata       (o_tdata),
      .o_tlast       (o_tlast),
      .o_tuser       (o_tuser)
  );

  clm_dma u_dma (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_port_rst_n   (port_rst_n),
      .i_cfg          (dma_cfg),
      .i_arm          (dma_arm),
      .o_status       (dma_status),
      .o_irq_event    (dma_irq),
      .i_shot         (shot),
      .o_rd_req       (dma_req),
      .o_rd_bank      (dma_bank),
      .o_rd_addr      (dma_addr),
      .i_rd_gnt       (dma_gnt),
      .i_rd_valid     (dma_valid),
      .i_rd_data      (dma_data),
      .i_bank_readable(bank_readable),
      .i_bank_lost    (bank_lost),
      .o_awvalid      (o_awvalid),
      .i_awready      (i_awready),
      .o_awaddr       (o_awaddr),
      .o_awlen        (o_awlen),
      .o_awsize       (o_awsize),
      .o_awburst      (o_awburst),
      .o_awcache      (o_awcache),
      .o_awprot       (o_awprot),
      .o_wvalid       (o_wvalid),
      .i_wready       (i_wready),
      .o_wdata        (o_wdata),
      .o_wstrb        (o_wstrb),
      .o_wlast        (o_wlast),
      .i_bvalid       (i_bvalid),
      .o_bready       (o_bready),
      .i_bresp        (i_bresp)
  );

  clm_stat u_stat (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_cnt            (stat_cnt),
      .i_zone_load      (zone_load),
      .i_ambient        (ambient),
      .i_res_valid      (res_valid),
      .i_res            (res),
      .i_line_written   (line_written),
      .i_period         (stat_period),
      .i_restart        (stat_restart),
      .i_thr            (stat_thr),
      .i_alarm_clr_noret(alarm_clr_noret),
      .i_alarm_clr_sat  (alarm_clr_sat),
      .o_snap           (stat_snap),
      .o_ambient        (stat_ambient),
      .o_alarm_noret    (alarm_noret),
      .o_alarm_sat      (alarm_sat),
      .o_periods        (stat_periods),
      .o_irq_event      (stat_irq)
  );

  // Interrupt events
  always_comb begin
    irq_event           = '0;
    irq_event[IRQ_LINE] = line_sent;
    irq_event[IRQ_DONE] = run_done;
    irq_event[IRQ_DMA]  = dma_irq;
    irq_event[IRQ_STAT] = stat_irq;
  end

  // The protection type is ignored
  logic unused_ok;
  assign unused_ok = ^i_pprot;

endmodule
