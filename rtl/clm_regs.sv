// APB4 register file. Accesses complete without wait states, so reads are
// decoded in the access phase. The staged settings and their apply sit in
// clm_regs_settings (the blooming ones in clm_regs_bloom below it), and the
// usable-neighbour bits in clm_regs_usable. The
// readout and statistics settings take effect at once, and their status is
// read straight from those units.
module clm_regs
  import clm_pkg::*;
  import clm_regs_pkg::*;
(
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_port_rst_n,
    input  logic                                             i_psel,
    input  logic                                             i_penable,
    input  logic                                             i_pwrite,
    input  logic        [   APB_ADDR_W-1:0]                  i_paddr,
    input  logic        [   APB_DATA_W-1:0]                  i_pwdata,
    input  logic        [ APB_DATA_W/8-1:0]                  i_pstrb,
    output logic        [   APB_DATA_W-1:0]                  o_prdata,
    output logic                                             o_pready,
    output logic                                             o_pslverr,
    input  logic                                             i_apply,
    output logic                                             o_upd_pending,
    output logic                                             o_mode_change,
    output logic                                             o_enable,
    input  logic                                             i_enable_clr,
    input  logic                                             i_busy,
    input  logic        [        IRQ_W-1:0]                  i_irq_event,
    output logic                                             o_irq,
    output cfg_t                                             o_cfg,
    output walk_t                                            o_walk,
    output ch_cfg_t     [         ROWS-1:0][NUM_CH-1:0]      o_pix_cfg,
    output logic        [         ROWS-1:0][NUM_CH-1:0][1:0] o_sp_usable,
    output logic                                             o_cnt_clr,
    input  logic        [       NUM_CH-1:0][      31:0]      i_singles,
    input  logic        [       NUM_CH-1:0][      31:0]      i_accepts,
    output dma_cfg_t                                         o_dma_cfg,
    output logic                                             o_dma_arm,
    input  dma_status_t                                      i_dma_status,
    output logic        [STAT_PERIOD_W-1:0]                  o_stat_period,
    output logic                                             o_stat_restart,
    output stat_thr_t   [       NUM_CH-1:0]                  o_stat_thr,
    output logic        [       NUM_CH-1:0]                  o_alarm_clr_noret,
    output logic        [       NUM_CH-1:0]                  o_alarm_clr_sat,
    input  stat_snap_t  [       NUM_CH-1:0]                  i_stat_snap,
    input  logic        [       NUM_CH-1:0][ AMB_W-1:0]      i_stat_ambient,
    input  logic        [       NUM_CH-1:0]                  i_alarm_noret,
    input  logic        [       NUM_CH-1:0]                  i_alarm_sat,
    input  logic        [ STAT_COUNT_W-1:0]                  i_stat_periods
);

  localparam word_t IRQ_BITS = word_t'((1 << IRQ_W) - 1);

  localparam logic [4:0] WALK_PAGE = 5'b00001;
  localparam logic [1:0] CH_PAGE = REG_CH[11:10];
  localparam logic [1:0] ST_PAGE = REG_ST[11:10];

  // The address holds a 5-bit channel index whatever the build
  localparam int unsigned CH_SLOTS = 32;

  localparam word_t BUILD_VALUE = {1'b0, 3'(ROWS), 4'(ZONES), 8'(WIN_MAX), 8'(SPADS), 8'(NUM_CH)};

  // Access decode
  logic pready_r;
  logic access;
  logic write;
  logic aligned;
  logic [4:0] walk_idx;
  logic walk_sel;
  logic [1:0] page;
  logic [4:0] ch_idx;
  logic [4:0] ch_word;
  logic ch_exists;
  logic ch_sel;
  logic st_sel;
  logic ch_mapped;
  logic st_mapped;
  logic mapped;

  assign access = i_psel && i_penable && pready_r;
  assign write = access && i_pwrite;
  assign aligned = (i_paddr[1:0] == 2'b00);
  assign walk_idx = i_paddr[6:2];
  assign walk_sel = aligned && (i_paddr[11:7] == WALK_PAGE);

  // Channel and statistics blocks share the channel index and word
  assign page = i_paddr[11:10];
  assign ch_idx = i_paddr[9:5];
  assign ch_word = i_paddr[4:0];
  assign ch_exists = (32'(ch_idx) < NUM_CH);
  assign ch_sel = aligned && (page == CH_PAGE) && ch_exists;
  assign st_sel = aligned && (page == ST_PAGE) && ch_exists;
  assign ch_mapped = ch_sel && (ch_word == REG_CH_MASK || ch_word == REG_CH_T0
      || ch_word == REG_CH_CAL || ch_word == REG_CH_ALARM || ch_word == REG_CH_SINGLES
      || ch_word == REG_CH_ACCEPTS);
  assign st_mapped = st_sel && (ch_word <= REG_ST_AMBIENT);

  always_comb begin
    unique case (i_paddr)
      REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_PIX_ROW,
          REG_SPATIAL, REG_LINE, REG_PERIOD, REG_LINE_COUNT, REG_DITHER, REG_COINC, REG_BLANK,
          REG_PEAK, REG_FLASH, REG_STAT_PERIOD, REG_STAT_STATUS, REG_ALARM_NORET, REG_ALARM_SAT,
          REG_BLOOM, REG_BLOOM_SRC, REG_DMA_BASE, REG_DMA_MASK, REG_DMA_CTRL, REG_DMA_STATUS, REG_DMA_ADDR:
      mapped = 1'b1;
      default: mapped = walk_sel || ch_mapped || st_mapped;
    endcase
  end

  // Port ready, closed through reset
  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      pready_r <= 1'b0;
    end else begin
      pready_r <= 1'b1;
    end
  end

  // Control, status and interrupts
  logic enable_r;
  logic pending_r;
  logic cnt_clr_r;
  logic [15:0] lines_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic irq_r;
  logic ctrl_write;

  assign ctrl_write = write && hit(i_paddr, REG_CTRL) && i_pstrb[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= 1'b0;
      pending_r    <= 1'b0;
      cnt_clr_r    <= 1'b0;
      lines_r      <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      // A counted run ending wins over a simultaneous EN write
      if (i_enable_clr) begin
        enable_r <= 1'b0;
      end else if (ctrl_write) begin
        enable_r <= i_pwdata[0];
      end

      if (ctrl_write && i_pwdata[1]) begin
        pending_r <= 1'b1;
      end else if (i_apply) begin
        pending_r <= 1'b0;
      end

      cnt_clr_r <= ctrl_write && i_pwdata[2];

      if (i_irq_event[IRQ_LINE]) begin
        lines_r <= lines_r + 1'b1;
      end

      if (write && hit(i_paddr, REG_IRQ_STATUS) && i_pstrb[0]) begin
        irq_status_r <= (irq_status_r & ~i_pwdata[IRQ_W-1:0]) | i_irq_event;
      end else begin
        irq_status_r <= irq_status_r | i_irq_event;
      end

      if (write && hit(i_paddr, REG_IRQ_ENABLE) && i_pstrb[0]) begin
        irq_enable_r <= i_pwdata[IRQ_W-1:0];
      end

      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_enable      = enable_r;
  assign o_upd_pending = pending_r;
  assign o_cnt_clr     = cnt_clr_r;
  assign o_irq         = irq_r;

  // Staged settings
  cfg_t cfg;
  ch_cfg_t [ROWS-1:0][NUM_CH-1:0] pix_cfg;
  logic [ROW_W-1:0] pix_row;
  ch_cfg_t [NUM_CH-1:0] stg_row;
  walk_t stg_walk;
  word_t stg_spatial;
  word_t stg_line;
  word_t stg_period;
  word_t stg_line_count;
  word_t stg_dither;
  word_t stg_coinc;
  word_t stg_blank;
  word_t stg_peak;
  word_t stg_flash;
  word_t stg_bloom;
  word_t stg_bloom_src;

  clm_regs_settings u_settings (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_port_rst_n    (i_port_rst_n),
      .i_write         (write),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_walk_sel      (walk_sel),
      .i_ch_sel        (ch_sel),
      .i_apply         (i_apply),
      .o_mode_change   (o_mode_change),
      .o_cfg           (cfg),
      .o_walk          (o_walk),
      .o_pix_cfg       (pix_cfg),
      .o_pix_row       (pix_row),
      .o_stg_row       (stg_row),
      .o_stg_walk      (stg_walk),
      .o_stg_spatial   (stg_spatial),
      .o_stg_line      (stg_line),
      .o_stg_period    (stg_period),
      .o_stg_line_count(stg_line_count),
      .o_stg_dither    (stg_dither),
      .o_stg_coinc     (stg_coinc),
      .o_stg_blank     (stg_blank),
      .o_stg_peak      (stg_peak),
      .o_stg_flash     (stg_flash),
      .o_stg_bloom     (stg_bloom),
      .o_stg_bloom_src (stg_bloom_src)
  );

  assign o_cfg     = cfg;
  assign o_pix_cfg = pix_cfg;

  clm_regs_usable u_usable (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_port_rst_n(i_port_rst_n),
      .i_cfg       (cfg),
      .i_pix_cfg   (pix_cfg),
      .o_usable    (o_sp_usable)
  );

  // Alarm thresholds, per channel whatever the row
  stat_thr_t [NUM_CH-1:0] thr_r;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    logic ch_write;

    assign ch_write = write && ch_sel && (ch_idx == 5'(ch));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        thr_r[ch] <= '0;
      end else if (ch_write && ch_word == REG_CH_ALARM) begin
        thr_r[ch] <= stat_thr_t'(merge(word_t'(thr_r[ch]), i_pwdata, i_pstrb));
      end
    end
  end

  assign o_stat_thr = thr_r;

  // Histogram readout
  logic [AXI_ADDR_W-1:DMA_ALIGN_W] dma_base_r;
  logic [NUM_CH-1:0] dma_mask_r;
  word_t dma_base_word;
  logic arm_write;

  assign dma_base_word = {dma_base_r, DMA_ALIGN_W'(0)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dma_base_r <= '0;
      dma_mask_r <= '0;
    end else begin
      if (write && hit(i_paddr, REG_DMA_BASE)) begin
        dma_base_r <=
            (AXI_ADDR_W - DMA_ALIGN_W)'(merge(dma_base_word, i_pwdata, i_pstrb) >> DMA_ALIGN_W);
      end
      if (write && hit(i_paddr, REG_DMA_MASK)) begin
        dma_mask_r <= NUM_CH'(merge(word_t'(dma_mask_r), i_pwdata, i_pstrb));
      end
    end
  end

  // The readout takes the arm only in an access phase that sees it idle
  assign o_dma_cfg.base = dma_base_word;
  assign o_dma_cfg.mask = dma_mask_r;
  assign arm_write = write && hit(i_paddr, REG_DMA_CTRL) && i_pstrb[0] && i_pwdata[0];
  assign o_dma_arm = arm_write && !i_dma_status.busy;

  // Statistics
  logic [STAT_PERIOD_W-1:0] stat_period_r;
  logic [NUM_CH-1:0] alarm_clr;

  assign alarm_clr = NUM_CH'(merge('0, i_pwdata, i_pstrb));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_period_r <= '0;
    end else if (write && hit(i_paddr, REG_STAT_PERIOD)) begin
      stat_period_r <= STAT_PERIOD_W'(merge(word_t'(stat_period_r), i_pwdata, i_pstrb));
    end
  end

  // A write restarts the period even when no byte lane is strobed
  assign o_stat_period = stat_period_r;
  assign o_stat_restart = write && hit(i_paddr, REG_STAT_PERIOD);
  assign o_alarm_clr_noret = (write && hit(i_paddr, REG_ALARM_NORET)) ? alarm_clr : '0;
  assign o_alarm_clr_sat = (write && hit(i_paddr, REG_ALARM_SAT)) ? alarm_clr : '0;

  // Read data
  typedef struct packed {
    ch_cfg_t stg;
    stat_thr_t thr;
    logic [31:0] singles;
    logic [31:0] accepts;
    stat_snap_t snap;
    logic [AMB_W-1:0] ambient;
  } ch_view_t;

  ch_view_t [CH_SLOTS-1:0] views;
  ch_view_t view;
  word_t ch_rdata;
  word_t st_rdata;
  word_t dma_status_rdata;
  word_t rdata;

  for (genvar slot = 0; slot < CH_SLOTS; slot++) begin : g_view
    if (slot < NUM_CH) begin : g_used
      assign views[slot] = '{
              stg: stg_row[slot],
              thr: thr_r[slot],
              singles: i_singles[slot],
              accepts: i_accepts[slot],
              snap: i_stat_snap[slot],
              ambient: i_stat_ambient[slot]
          };
    end else begin : g_unused
      assign views[slot] = '0;
    end
  end

  // One channel mux shared by both blocks, then the word
  assign view = views[ch_idx];
  assign dma_status_rdata = {26'd0, i_dma_status.err, 2'd0, i_dma_status.done, i_dma_status.busy};

  always_comb begin
    unique case (ch_word)
      REG_CH_MASK:    ch_rdata = word_t'(view.stg.mask);
      REG_CH_T0:      ch_rdata = word_t'(view.stg.t0);
      REG_CH_CAL:     ch_rdata = word_t'(view.stg.cal);
      REG_CH_ALARM:   ch_rdata = word_t'(view.thr);
      REG_CH_SINGLES: ch_rdata = view.singles;
      REG_CH_ACCEPTS: ch_rdata = view.accepts;
      default:        ch_rdata = '0;
    endcase
  end

  always_comb begin
    unique case (ch_word)
      REG_ST_SINGLES_LO: st_rdata = view.snap.singles[31:0];
      REG_ST_SINGLES_HI: st_rdata = word_t'(view.snap.singles[STAT_SINGLES_W-1:32]);
      REG_ST_ACCEPTS_LO: st_rdata = view.snap.accepts[31:0];
      REG_ST_ACCEPTS_HI: st_rdata = word_t'(view.snap.accepts[STAT_ACCEPTS_W-1:32]);
      REG_ST_NORET:      st_rdata = word_t'(view.snap.noret);
      REG_ST_SAT:        st_rdata = word_t'(view.snap.sat);
      REG_ST_AMBIENT:    st_rdata = word_t'(view.ambient);
      default:           st_rdata = '0;
    endcase
  end

  always_comb begin
    unique case (i_paddr)
      REG_ID:          rdata = ID_VALUE;
      REG_BUILD:       rdata = BUILD_VALUE;
      REG_CTRL:        rdata = {30'd0, pending_r, enable_r};
      REG_STATUS:      rdata = {lines_r, 14'd0, pending_r, i_busy};
      REG_IRQ_STATUS:  rdata = word_t'(irq_status_r);
      REG_IRQ_ENABLE:  rdata = word_t'(irq_enable_r);
      REG_PIX_ROW:     rdata = word_t'(pix_row);
      REG_SPATIAL:     rdata = stg_spatial;
      REG_LINE:        rdata = stg_line;
      REG_PERIOD:      rdata = stg_period;
      REG_LINE_COUNT:  rdata = stg_line_count;
      REG_DITHER:      rdata = stg_dither;
      REG_COINC:       rdata = stg_coinc;
      REG_BLANK:       rdata = stg_blank;
      REG_PEAK:        rdata = stg_peak;
      REG_FLASH:       rdata = stg_flash;
      REG_STAT_PERIOD: rdata = word_t'(stat_period_r);
      REG_STAT_STATUS: rdata = word_t'(i_stat_periods);
      REG_ALARM_NORET: rdata = word_t'(i_alarm_noret);
      REG_ALARM_SAT:   rdata = word_t'(i_alarm_sat);
      REG_BLOOM:       rdata = stg_bloom;
      REG_BLOOM_SRC:   rdata = stg_bloom_src;
      REG_DMA_BASE:    rdata = dma_base_word;
      REG_DMA_MASK:    rdata = word_t'(dma_mask_r);
      REG_DMA_STATUS:  rdata = dma_status_rdata;
      REG_DMA_ADDR:    rdata = i_dma_status.addr;
      default: begin
        if (walk_sel) begin
          rdata = word_t'(stg_walk[walk_idx]);
        end else if (ch_mapped) begin
          rdata = ch_rdata;
        end else if (st_mapped) begin
          rdata = st_rdata;
        end else begin
          rdata = '0;
        end
      end
    endcase
  end

  assign o_pready  = pready_r;
  assign o_prdata  = (access && !i_pwrite && mapped) ? rdata : '0;
  assign o_pslverr = access && !mapped;

  // Assertions
  a_irq_bits :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      (irq_status_r & ~IRQ_BITS[IRQ_W-1:0]) == '0);
  a_pready_reset :
  assert property (@(posedge i_clk) !i_port_rst_n |=> !o_pready);
  a_penable_setup :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_psel && !i_penable |=> i_psel && i_penable);
  a_arm_idle :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_dma_arm |-> write && !i_dma_status.busy);
  a_stat_writes :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_stat_restart || o_alarm_clr_noret != '0 || o_alarm_clr_sat != '0 |-> write);

  // Usable neighbours move only in the second cycle after an apply
  a_sp_stable :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) $changed(
      o_sp_usable
  ) |-> $past(
      i_apply, 2
  ));

endmodule
