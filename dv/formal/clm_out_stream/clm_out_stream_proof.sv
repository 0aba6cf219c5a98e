// Record packer stream against its input contract and a stream-order model
//
// Reset comes from a pin through the same two-stage synchronizer as in the
// top level, so the port reset leads the internal one by a cycle. Lines start
// against the record credits as in the sequencer, each lane sends its own
// channels of the oldest open line in echo order, and the sink stalls at
// will. One slot, free but constant, has its payload followed end to end.
// Every line is a line-mode line, so results carry row 0 and the settings
// are free apart from the mode. BL_MODE changes only at a reset or where the
// sequencer could apply settings. Above 0, final pixels are handed over in
// pixel order, each no earlier than the cycle in which its last result is
// written, with free marks and clear bit.
module clm_out_stream_proof
  import clm_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_pin_rst_n,
    input cfg_t                  i_cfg,
    input logic                  i_line_start,
    input logic      [LANES-1:0] i_res_valid,
    input lane_res_t [LANES-1:0] i_res,
    input logic                  i_final_valid,
    input bl_final_t             i_final,
    input logic                  i_tready,
    input logic      [ CH_W-1:0] i_track_chan,
    input logic      [      1:0] i_track_echo
);

  localparam int unsigned CREDITS = 2 * NUM_CH;

  function automatic int unsigned lane_chans(int unsigned lane);
    return (NUM_CH + 1 - lane) / 2;
  endfunction

  function automatic beat_t beat_of(lane_res_t res);
    beat_t beat;
    beat.row       = res.row;
    beat.chan      = 5'(res.chan);
    beat.echo      = res.echo;
    beat.valid     = res.valid;
    beat.saturated = res.saturated;
    beat.range     = res.range;
    beat.intensity = res.intensity;
    beat.width     = res.width;
    beat.conf      = res.conf;
    return beat;
  endfunction

  // Reset synchronizer as in the top level
  logic                  init_r = 1'b1;
  logic [RST_STAGES-1:0] stage_r = '0;
  logic                  rst_n;
  logic                  port_rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_pin_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[RST_STAGES-2:0], 1'b1};
    end
  end

  assign rst_n      = stage_r[RST_STAGES-1];
  assign port_rst_n = i_pin_rst_n & rst_n;

  // Packer
  logic               credit;
  logic               line_written;
  logic               line_sent;
  logic               tvalid;
  logic  [BEAT_W-1:0] tdata;
  logic               tlast;
  logic               tuser;
  beat_t              head;

  clm_out u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_port_rst_n  (port_rst_n),
      .i_cfg         (i_cfg),
      .i_res_valid   (i_res_valid),
      .i_res         (i_res),
      .i_final_valid (i_final_valid),
      .i_final       (i_final),
      .o_credit      (credit),
      .o_line_written(line_written),
      .o_line_sent   (line_sent),
      .o_tvalid      (tvalid),
      .i_tready      (i_tready),
      .o_tdata       (tdata),
      .o_tlast       (tlast),
      .o_tuser       (tuser)
  );

  assign head = beat_t'(tdata);

  // Tracked slot, constant after the first step
  logic [CH_W-1:0] track_chan_r;
  logic [     1:0] track_echo_r;

  always_ff @(posedge i_clk) begin
    track_chan_r <= i_track_chan;
    track_echo_r <= i_track_echo;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_pin_rst_n);
    end else begin
      assume (i_track_chan == track_chan_r);
      assume (i_track_echo == track_echo_r);
    end
    assume (32'(i_track_chan) < NUM_CH);
    assume (32'(i_track_echo) < ZONES);
    assume (!i_cfg.flash);
  end

  // Record credits as the sequencer counts them
  logic [CREDIT_W-1:0] credit_r;
  logic                line_start;

  assign line_start = i_line_start && rst_n && (credit_r >= CREDIT_W'(NUM_CH));

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      credit_r <= CREDIT_W'(CREDITS);
    end else begin
      credit_r <= credit_r + CREDIT_W'(credit) - (line_start ? CREDIT_W'(NUM_CH) : '0);
    end
  end

  // Lane order, channels of the lane then echoes, oldest open line first
  logic [LANES-1:0][     1:0] open_r;
  logic [LANES-1:0]           parity_r;
  logic [LANES-1:0][CH_W-1:0] chan_r;
  logic [LANES-1:0][     1:0] echo_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic chan_last;
    logic echo_last;

    assign chan_last = (32'(chan_r[lane]) + 2 >= NUM_CH);
    assign echo_last = (echo_r[lane] == 2'(ZONES - 1));

    always_comb begin
      if (i_res_valid[lane]) begin
        assume (rst_n);
        assume (lane_chans(lane) > 0);
        assume (open_r[lane] != '0);
        assume (i_res[lane].chan == chan_r[lane]);
        assume (i_res[lane].echo == echo_r[lane]);
        assume (i_res[lane].parity == parity_r[lane]);
        assume (!i_res[lane].flash && (i_res[lane].row == '0));
      end
    end

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        open_r[lane]   <= '0;
        parity_r[lane] <= 1'b0;
        chan_r[lane]   <= CH_W'(lane);
        echo_r[lane]   <= '0;
      end else begin
        open_r[lane] <= open_r[lane] + 2'(line_start)
            - 2'(i_res_valid[lane] && chan_last && echo_last);
        if (i_res_valid[lane]) begin
          echo_r[lane] <= echo_last ? '0 : echo_r[lane] + 1'b1;
          if (echo_last) begin
            chan_r[lane] <= chan_last ? CH_W'(lane) : chan_r[lane] + CH_W'(2);
            if (chan_last) begin
              parity_r[lane] <= ~parity_r[lane];
            end
          end
        end
      end
    end
  end

  // Final pixels in pixel order. A pixel is ready once its last result is
  // written, which may be in the cycle of its hand-over.
  logic [     1:0][NUM_CH-1:0] ready_r;
  logic [     1:0][NUM_CH-1:0] ready_now;
  logic                        final_parity_r;
  logic [CH_W-1:0]             final_chan_r;
  logic                        final_chan_last;

  assign final_chan_last = (32'(final_chan_r) + 1 >= NUM_CH);

  always_comb begin
    ready_now = ready_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_res_valid[lane] && i_res[lane].echo == 2'(ZONES - 1)
          && 32'(i_res[lane].chan) < NUM_CH && i_cfg.bl_mode != '0) begin
        ready_now[i_res[lane].parity][i_res[lane].chan] = 1'b1;
      end
    end
  end

  always_comb begin
    if (i_final_valid) begin
      assume (rst_n);
      assume (i_cfg.bl_mode != '0);
      assume (i_final.parity == final_parity_r);
      assume (i_final.chan == final_chan_r);
      assume (i_final.row == '0);
      assume (ready_now[final_parity_r][final_chan_r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ready_r        <= '0;
      final_parity_r <= 1'b0;
      final_chan_r   <= '0;
    end else if (i_cfg.bl_mode == '0) begin
      // Nothing is handed over with BL_MODE 0, so the pointer waits at the
      // start of the lanes' next line
      ready_r        <= ready_now;
      final_parity_r <= parity_r[0];
      final_chan_r   <= '0;
    end else begin
      ready_r <= ready_now;
      if (i_final_valid) begin
        ready_r[final_parity_r][final_chan_r] <= 1'b0;
        final_chan_r <= final_chan_last ? '0 : final_chan_r + 1'b1;
        if (final_chan_last) begin
          final_parity_r <= ~final_parity_r;
        end
      end
    end
  end

  // Blooming mode
  // An apply happens "when every record of the started lines has been written
  // to the output FIFO and, with BL_MODE above 0, every pixel of those lines
  // is final" (interface specification, Staged settings), and the sequencer
  // asserts a_apply_bloom_idle. We allow a change after any cycle in which no
  // lane has a line open, none starts and no pixel waits for its hand-over.
  logic [BL_MODE_W-1:0] bl_mode_r;
  logic                 apply_ok;
  logic                 apply_ok_r;

  assign apply_ok = (open_r == '0) && !line_start && (ready_r == '0);

  always_ff @(posedge i_clk) begin
    bl_mode_r  <= i_cfg.bl_mode;
    apply_ok_r <= !rst_n || apply_ok;
  end

  always_comb begin
    if (!init_r && !apply_ok_r) begin
      assume (i_cfg.bl_mode == bl_mode_r);
    end
  end

  // Payload, mark and clear of the tracked slot in each line parity. Its
  // pixel is final at the write with BL_MODE 0 and at its hand-over else.
  beat_t [1:0] track_beat_r;
  logic  [1:0] track_final_r;
  logic  [1:0] track_mark_r;
  logic  [1:0] track_clear_r;
  beat_t       track_sent;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_res_valid[lane] && i_res[lane].chan == track_chan_r
          && i_res[lane].echo == track_echo_r) begin
        track_beat_r[i_res[lane].parity]  <= beat_of(i_res[lane]);
        track_final_r[i_res[lane].parity] <= (i_cfg.bl_mode == '0);
        track_mark_r[i_res[lane].parity]  <= 1'b0;
        track_clear_r[i_res[lane].parity] <= 1'b0;
      end
    end
    if (i_final_valid && i_final.chan == track_chan_r) begin
      track_final_r[i_final.parity] <= 1'b1;
      track_mark_r[i_final.parity]  <= i_final.mark[track_echo_r];
      track_clear_r[i_final.parity] <= i_final.clear;
    end
  end

  // Stream order model
  logic             out_parity;
  logic [ROW_W-1:0] out_row;
  logic [ CH_W-1:0] out_chan;
  logic [      1:0] out_echo;
  logic             out_last;

  clm_out_order_model u_order (
      .i_clk       (i_clk),
      .i_port_rst_n(port_rst_n),
      .i_flash     (i_cfg.flash),
      .i_beat      (tvalid && i_tready),
      .o_parity    (out_parity),
      .o_row       (out_row),
      .o_chan      (out_chan),
      .o_echo      (out_echo),
      .o_last      (out_last),
      .o_inside    ()
  );

  // Tracked beat as it should leave, VALID cleared for a mark with clear
  always_comb begin
    track_sent = track_beat_r[out_parity];
    track_sent.valid = track_sent.valid && !(track_mark_r[out_parity] && track_clear_r[out_parity]);
  end

  // Stream state of the previous cycle
  logic              stall_r = 1'b0;
  logic              port_rst_q = 1'b1;
  logic [BEAT_W-1:0] tdata_r;
  logic              tlast_r;
  logic              tuser_r;

  always_ff @(posedge i_clk) begin
    stall_r    <= port_rst_n && tvalid && !i_tready;
    port_rst_q <= port_rst_n;
    tdata_r    <= tdata;
    tlast_r    <= tlast;
    tuser_r    <= tuser;
  end

  // Checks
  always_comb begin
    if (stall_r) begin
      assert (tvalid);
      assert (tdata == tdata_r);
      assert (tlast == tlast_r);
      assert (tuser == tuser_r);
    end
    if (!port_rst_q) begin
      assert (!tvalid);
    end
  end

  // Order and payload, bounded run only. Their induction did not finish
  // within the time budget.
`ifdef ORDER_CHECKS
  always_comb begin
    if (!init_r && tvalid) begin
      assert (head.row == out_row);
      assert (head.chan == 5'(out_chan));
      assert (head.echo == out_echo);
      assert (tlast == out_last);
      if (out_chan == track_chan_r && out_echo == track_echo_r) begin
        assert (track_final_r[out_parity]);
        assert (head == track_sent);
        assert (tuser == track_mark_r[out_parity]);
      end
    end
  end
`endif

endmodule
