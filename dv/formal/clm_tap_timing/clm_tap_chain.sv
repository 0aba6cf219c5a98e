// Front end, spatial stage, coincidence detector and accumulator wired as in
// a channel, with the control registers of each stage brought out. The
// spatial stage has no neighbours, which changes its confirmations but
// never its timing.
module clm_tap_chain
  import clm_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  shot_t                              i_shot,
    input  cfg_t                               i_cfg,
    input  ch_cfg_t [       ROWS-1:0]          i_pix_cfg,
    input  logic    [      SPADS-1:0][SUB-1:0] i_hit,
    input  logic                               i_cnt_clr,
    input  logic                               i_dma_req,
    input  logic                               i_dma_bank,
    input  logic    [BANK_ADDR_W-1:0]          i_dma_addr,
    output logic                               o_tap_valid,
    output logic    [  CH_ADDR_W-1:0]          o_tap_addr,
    output logic                               o_fe_pending,
    output logic    [           10:0]          o_fe_wait,
    output logic                               o_fe_active,
    output logic                               o_fe_stop,
    output logic    [   COARSE_W-1:0]          o_fe_coarse,
    output phase_t                             o_fe_phase,
    output gate_t                              o_gate,
    output gate_t   [   SP_DELAY-1:0]          o_delay,
    output gate_t                              o_beat1,
    output gate_t                              o_beat2,
    output event_t                             o_event,
    output event_t                             o_acc_event,
    output logic                               o_sum_valid,
    output logic    [  CH_ADDR_W-1:0]          o_sum_addr,
    output logic                               o_sum_last,
    output logic                               o_wr_valid,
    output logic    [  CH_ADDR_W-1:0]          o_wr_addr,
    output logic                               o_wr_last
);

  gate_t                  gate;
  gate_t                  spatial_gate;
  logic   [      SUB-1:0] confirm;
  event_t                 event_s;
  logic   [         31:0] singles;
  logic   [         31:0] accepts;
  logic   [SINGLES_W-1:0] singles_inc;
  logic   [   WORD_W-1:0] tap_data;
  logic                   dma_gnt;
  logic                   dma_valid;
  logic   [   WORD_W-1:0] dma_data;
  logic   [          1:0] readable;
  logic   [          1:0] lost;

  clm_fe u_fe (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_shot  (i_shot),
      .i_cfg   (i_cfg),
      .i_pix_cfg(i_pix_cfg),
      .i_hit   (i_hit),
      .o_gate  (gate),
      .o_idle  ()
  );

  clm_spatial u_spatial (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_cfg    (i_cfg),
      .i_usable ('0),
      .i_gate   (gate),
      .o_flag   (),
      .i_flag_lo('0),
      .i_flag_hi('0),
      .o_gate   (spatial_gate),
      .o_confirm(confirm)
  );

  clm_coinc u_coinc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_gate       (spatial_gate),
      .i_confirm    (confirm),
      .i_cnt_clr    (i_cnt_clr),
      .o_event      (event_s),
      .o_singles    (singles),
      .o_accepts    (accepts),
      .o_singles_inc(singles_inc)
  );

  clm_chist u_chist (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_event        (event_s),
      .o_tap_valid    (o_tap_valid),
      .o_tap_addr     (o_tap_addr),
      .o_tap_row      (),
      .o_tap_data     (tap_data),
      .i_dma_req      (i_dma_req),
      .i_dma_bank     (i_dma_bank),
      .i_dma_addr     (i_dma_addr),
      .o_dma_gnt      (dma_gnt),
      .o_dma_valid    (dma_valid),
      .o_dma_data     (dma_data),
      .o_bank_readable(readable),
      .o_bank_lost    (lost)
  );

  assign o_fe_pending = u_fe.pending_r;
  assign o_fe_wait    = 11'(u_fe.wait_r);
  assign o_fe_active  = u_fe.active_r;
  assign o_fe_stop    = u_fe.stop;
  assign o_fe_coarse  = u_fe.coarse_r;
  assign o_fe_phase   = u_fe.phase_r;
  assign o_gate       = gate;
  assign o_delay      = u_spatial.delay_r;
  assign o_beat1      = u_coinc.beat1_r;
  assign o_beat2      = u_coinc.beat2_r;
  assign o_event      = event_s;
  assign o_acc_event  = u_chist.event_r;
  assign o_sum_valid  = u_chist.sum_valid_r;
  assign o_sum_addr   = u_chist.sum_addr_r;
  assign o_sum_last   = u_chist.sum_last_r;
  assign o_wr_valid   = u_chist.wr_valid_r;
  assign o_wr_addr    = u_chist.wr_addr_r;
  assign o_wr_last    = u_chist.wr_last_r;

endmodule
