// Record output. Each lane writes its results into its own bank of a
// two-line buffer at the slot of {parity, row, channel, echo}, and a read
// pointer walks the slots in stream order, so records leave in pixel order
// however the lanes interleave. A small queue behind the registered read
// keeps the stream free of bubbles. The buffer holds two flash lines, and a
// line-mode line uses only the row 0 part of its parity. With blooming
// suppression on, a slot also waits for its pixel to be handed over as
// final, and the mark and clear bits stored with it set o_tuser and VALID.
module clm_out
  import clm_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_port_rst_n,
    input  cfg_t                   i_cfg,
    input  logic      [ LANES-1:0] i_res_valid,
    input  lane_res_t [ LANES-1:0] i_res,
    input  logic                   i_final_valid,
    input  bl_final_t              i_final,
    output logic                   o_credit,
    output logic                   o_line_written,
    output logic                   o_line_sent,
    output logic                   o_tvalid,
    input  logic                   i_tready,
    output logic      [BEAT_W-1:0] o_tdata,
    output logic                   o_tlast,
    output logic                   o_tuser
);

  localparam int unsigned SLOT_W = (FIFO_BEATS > 1) ? $clog2(FIFO_BEATS) : 1;
  localparam int unsigned LINE_CNT_W = $clog2(FLASH_BEATS + 1);
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_PTR_W = 2;
  localparam int unsigned QUEUE_SLOTS = 2 ** QUEUE_PTR_W;
  localparam int unsigned BANKS = (NUM_CH > 1) ? LANES : 1;

  // Beats of one row held by each bank, even channels in bank 0
  function automatic int unsigned bank_row(int unsigned bank);
    return ((NUM_CH + 1 - bank) / 2) * ZONES;
  endfunction

  localparam int unsigned RAM_ADDR_W = $clog2(2 * ROWS * bank_row(0));

  // Slot of a beat in stream order and its address in its bank
  function automatic logic [SLOT_W-1:0] slot_of(logic parity, logic [ROW_W-1:0] row,
                                                logic [CH_W-1:0] chan, logic [1:0] echo);
    return SLOT_W'((parity ? FLASH_BEATS : 0) + (32'(row) * NUM_CH + 32'(chan)) * ZONES + 32'(echo));
  endfunction

  function automatic logic [RAM_ADDR_W-1:0] bank_addr_of(logic parity, logic [ROW_W-1:0] row,
                                                         logic [CH_W-1:0] chan, logic [1:0] echo);
    int unsigned per_row;
    per_row = bank_row(32'(chan[0]));
    return RAM_ADDR_W'((parity ? ROWS * per_row : 0) + 32'(row) * per_row + (32'(chan) >> 1) * ZONES +
                       32'(echo));
  endfunction

  // Line length of the active mode, stable while the buffer holds records
  logic [LINE_CNT_W-1:0] line_beats;
  logic [     ROW_W-1:0] last_row;

  assign line_beats = (i_cfg.flash && ROWS > 1) ? LINE_CNT_W'(FLASH_BEATS) : LINE_CNT_W'(LINE_BEATS);
  assign last_row = (i_cfg.flash && ROWS > 1) ? ROW_W'(ROWS - 1) : '0;

  // Lane results, registered and packed. Lane l carries the channels of
  // bank l, so both lanes can write in the same cycle.
  logic  [LANES-1:0]                 wr_en_r;
  logic  [LANES-1:0]                 wr_parity_r;
  logic  [LANES-1:0][    SLOT_W-1:0] wr_slot_r;
  logic  [LANES-1:0][RAM_ADDR_W-1:0] wr_addr_r;
  beat_t [LANES-1:0]                 wr_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= '0;
    end else begin
      wr_en_r <= i_res_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_res_valid[lane]) begin
        wr_parity_r[lane] <= i_res[lane].parity;
        wr_slot_r[lane] <= slot_of(
            i_res[lane].parity, i_res[lane].row, i_res[lane].chan, i_res[lane].echo
        );
        wr_addr_r[lane] <= bank_addr_of(
            i_res[lane].parity, i_res[lane].row, i_res[lane].chan, i_res[lane].echo
        );
        wr_beat_r[lane].row <= i_res[lane].row;
        wr_beat_r[lane].chan <= 5'(i_res[lane].chan);
        wr_beat_r[lane].echo <= i_res[lane].echo;
        wr_beat_r[lane].valid <= i_res[lane].valid;
        wr_beat_r[lane].saturated <= i_res[lane].saturated;
        wr_beat_r[lane].range <= i_res[lane].range;
        wr_beat_r[lane].intensity <= i_res[lane].intensity;
        wr_beat_r[lane].width <= i_res[lane].width;
        wr_beat_r[lane].conf <= i_res[lane].conf;
      end
    end
  end

  // Final pixels, registered like the lane results
  logic              final_valid_r;
  logic [SLOT_W-1:0] final_slot_r;
  logic [ ZONES-1:0] final_mark_r;
  logic              final_clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_valid_r <= 1'b0;
    end else begin
      final_valid_r <= i_final_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_final_valid) begin
      final_slot_r  <= slot_of(i_final.parity, i_final.row, i_final.chan, 2'd0);
      final_mark_r  <= i_final.mark;
      final_clear_r <= i_final.clear;
    end
  end

  // Slot flags and line completion
  // A slot written with BL_MODE 0 is final at once, so it leaves exactly as
  // it would without blooming suppression. Mark and clear are read only from
  // a final slot.
  logic [FIFO_BEATS-1:0] written_r;
  logic [FIFO_BEATS-1:0] written_nxt;
  logic [2**SLOT_W-1:0] written_all;
  logic [FIFO_BEATS-1:0] final_r;
  logic [FIFO_BEATS-1:0] final_nxt;
  logic [2**SLOT_W-1:0] final_all;
  logic [FIFO_BEATS-1:0] mark_r;
  logic [FIFO_BEATS-1:0] mark_nxt;
  logic [2**SLOT_W-1:0] mark_all;
  logic [FIFO_BEATS-1:0] clear_r;
  logic [FIFO_BEATS-1:0] clear_nxt;
  logic [2**SLOT_W-1:0] clear_all;
  logic bloom_off;
  logic [1:0][LINE_CNT_W-1:0] line_cnt_r;
  logic [1:0][LINE_CNT_W-1:0] line_cnt_sum;
  logic line_written_r;
  logic [SLOT_W-1:0] rd_slot_r;
  logic issue;

  assign bloom_off = (i_cfg.bl_mode == '0);

  always_comb begin
    written_nxt = written_r;
    final_nxt   = final_r;
    mark_nxt    = mark_r;
    clear_nxt   = clear_r;
    if (issue) begin
      written_nxt[rd_slot_r] = 1'b0;
      final_nxt[rd_slot_r]   = 1'b0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (wr_en_r[lane]) begin
        written_nxt[wr_slot_r[lane]] = 1'b1;
        if (bloom_off) begin
          final_nxt[wr_slot_r[lane]] = 1'b1;
          mark_nxt[wr_slot_r[lane]]  = 1'b0;
          clear_nxt[wr_slot_r[lane]] = 1'b0;
        end
      end
    end
    if (final_valid_r) begin
      for (int zone = 0; zone < ZONES; zone++) begin
        final_nxt[final_slot_r+SLOT_W'(zone)] = 1'b1;
        mark_nxt[final_slot_r+SLOT_W'(zone)]  = final_mark_r[zone];
        clear_nxt[final_slot_r+SLOT_W'(zone)] = final_clear_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mark_r  <= mark_nxt;
    clear_r <= clear_nxt;
  end

  // At most one line completes per cycle, because a lane finishes its part
  // of a line before it starts the next one
  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      line_cnt_sum[parity] = line_cnt_r[parity];
      for (int lane = 0; lane < LANES; lane++) begin
        if (wr_en_r[lane] && wr_parity_r[lane] == parity[0]) begin
          line_cnt_sum[parity] = line_cnt_sum[parity] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r      <= '0;
      final_r        <= '0;
      line_cnt_r     <= '0;
      line_written_r <= 1'b0;
    end else begin
      written_r      <= written_nxt;
      final_r        <= final_nxt;
      line_written_r <= 1'b0;
      for (int parity = 0; parity < 2; parity++) begin
        if (line_cnt_sum[parity] == line_beats) begin
          line_cnt_r[parity] <= '0;
          line_written_r     <= 1'b1;
        end else begin
          line_cnt_r[parity] <= line_cnt_sum[parity];
        end
      end
    end
  end

  assign o_line_written = line_written_r;

  // Read position in stream order
  logic                  rd_parity_r;
  logic [     ROW_W-1:0] rd_row_r;
  logic [      CH_W-1:0] rd_chan_r;
  logic [           1:0] rd_echo_r;
  logic                  rd_bank;
  logic [RAM_ADDR_W-1:0] rd_addr;

  assign rd_bank = (BANKS > 1) ? rd_chan_r[0] : 1'b0;
  assign rd_addr = bank_addr_of(rd_parity_r, rd_row_r, rd_chan_r, rd_echo_r);

  // Two-line buffer, one bank per lane
  logic [BANKS-1:0][BEAT_W-1:0] bank_data;
  logic                         inflight_bank_r;
  logic                         inflight_mark_r;
  logic                         inflight_clear_r;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    // Each bank is rounded up to a power of two words, so that no address of
    // its width can pass the end. With three zones this leaves unused words.
    localparam int unsigned DEPTH = 2 ** $clog2(2 * ROWS * bank_row(bank));

    clm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(BEAT_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (wr_en_r[bank]),
        .i_waddr(wr_addr_r[bank][$clog2(DEPTH)-1:0]),
        .i_wdata(wr_beat_r[bank]),
        .i_re   (issue && rd_bank == bank[0]),
        .i_raddr(rd_addr[$clog2(DEPTH)-1:0]),
        .o_rdata(bank_data[bank])
    );
  end

  beat_t rd_data;

  // A marked echo of a line ranged with BL_MODE 2 leaves with VALID clear
  always_comb begin
    rd_data       = bank_data[(BANKS>1)?inflight_bank_r : 1'b0];
    rd_data.valid = rd_data.valid && !(inflight_mark_r && inflight_clear_r);
  end

  // Read in slot order
  logic [QUEUE_PTR_W-1:0] queue_cnt_r;
  logic                   inflight_r;
  logic                   inflight_last_r;
  logic                   rd_last;

  // The padding keeps the unused slot codes inside the array
  assign written_all = (2 ** SLOT_W)'(written_r);
  assign final_all = (2 ** SLOT_W)'(final_r);
  assign mark_all = (2 ** SLOT_W)'(mark_r);
  assign clear_all = (2 ** SLOT_W)'(clear_r);
  assign issue = written_all[rd_slot_r] && final_all[rd_slot_r] &&
      (32'(queue_cnt_r) + 32'(inflight_r) < QUEUE_DEPTH);
  assign rd_last = (rd_row_r == last_row) && (rd_chan_r == CH_W'(NUM_CH - 1)) &&
      (rd_echo_r == 2'(ZONES - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_slot_r       <= '0;
      rd_parity_r     <= 1'b0;
      rd_row_r        <= '0;
      rd_chan_r       <= '0;
      rd_echo_r       <= '0;
      inflight_r      <= 1'b0;
      inflight_last_r <= 1'b0;
      inflight_bank_r <= 1'b0;
    end else begin
      inflight_r      <= issue;
      inflight_last_r <= rd_last;
      inflight_bank_r <= rd_bank;
      if (issue) begin
        // The slots of a line are contiguous, and the next line starts at
        // the base of the other parity
        if (rd_last) begin
          rd_slot_r <= rd_parity_r ? '0 : SLOT_W'(FLASH_BEATS);
        end else begin
          rd_slot_r <= rd_slot_r + 1'b1;
        end
        if (rd_echo_r == 2'(ZONES - 1)) begin
          rd_echo_r <= '0;
          if (rd_chan_r == CH_W'(NUM_CH - 1)) begin
            rd_chan_r <= '0;
            if (rd_row_r == last_row) begin
              rd_row_r    <= '0;
              rd_parity_r <= ~rd_parity_r;
            end else begin
              rd_row_r <= rd_row_r + 1'b1;
            end
          end else begin
            rd_chan_r <= rd_chan_r + 1'b1;
          end
        end else begin
          rd_echo_r <= rd_echo_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      inflight_mark_r  <= mark_all[rd_slot_r];
      inflight_clear_r <= clear_all[rd_slot_r];
    end
  end

  // Output queue, its head drives the stream
  logic  [QUEUE_DEPTH-1:0][BEAT_W-1:0] queue_data_r;
  logic  [QUEUE_DEPTH-1:0]             queue_last_r;
  logic  [QUEUE_DEPTH-1:0]             queue_user_r;
  beat_t [QUEUE_SLOTS-1:0]             queue_data_all;
  logic  [QUEUE_SLOTS-1:0]             queue_last_all;
  logic  [QUEUE_SLOTS-1:0]             queue_user_all;
  logic  [QUEUE_PTR_W-1:0]             queue_head_r;
  logic  [QUEUE_PTR_W-1:0]             queue_tail_r;
  logic  [QUEUE_PTR_W-1:0]             queue_cnt_nxt;
  logic                                tvalid_r;
  logic                                pop;
  logic  [            1:0]             head_echo;

  assign pop = tvalid_r & i_tready;
  assign queue_cnt_nxt = queue_cnt_r + QUEUE_PTR_W'(inflight_r) - QUEUE_PTR_W'(pop);

  always_ff @(posedge i_clk) begin
    if (inflight_r) begin
      queue_data_r[queue_tail_r] <= rd_data;
      queue_last_r[queue_tail_r] <= inflight_last_r;
    end
  end

  // The mark bits are reset, so o_tuser is known from the first reset cycle
  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      queue_head_r <= '0;
      queue_tail_r <= '0;
      queue_cnt_r  <= '0;
      queue_user_r <= '0;
      tvalid_r     <= 1'b0;
    end else begin
      if (inflight_r) begin
        queue_user_r[queue_tail_r] <= inflight_mark_r;
      end
      queue_cnt_r <= queue_cnt_nxt;
      tvalid_r    <= (queue_cnt_nxt != '0);
      if (inflight_r) begin
        queue_tail_r <= (queue_tail_r == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : queue_tail_r + 1'b1;
      end
      if (pop) begin
        queue_head_r <= (queue_head_r == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : queue_head_r + 1'b1;
      end
    end
  end

  // The head pointer wraps after the third entry, and the padding keeps its
  // unused code inside the array
  assign queue_data_all = $bits(queue_data_all)'(queue_data_r);
  assign queue_last_all = QUEUE_SLOTS'(queue_last_r);
  assign queue_user_all = QUEUE_SLOTS'(queue_user_r);

  assign o_tvalid = tvalid_r;
  assign o_tdata = queue_data_all[queue_head_r];
  assign o_tlast = queue_last_all[queue_head_r];
  assign o_tuser = queue_user_all[queue_head_r];
  assign head_echo = queue_data_all[queue_head_r].echo;

  // Record and line returns
  logic credit_r;
  logic line_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r    <= 1'b0;
      line_sent_r <= 1'b0;
    end else begin
      credit_r    <= pop && (head_echo == 2'(ZONES - 1));
      line_sent_r <= pop && o_tlast;
    end
  end

  assign o_credit    = credit_r;
  assign o_line_sent = line_sent_r;

  // Assertions
  // Each slot of a handed-over pixel is written, or written in this cycle,
  // and not yet final
  logic final_pending_ok;

  always_comb begin
    final_pending_ok = 1'b1;
    for (int zone = 0; zone < ZONES; zone++) begin
      logic [SLOT_W-1:0] slot;
      logic              being_written;
      slot          = final_slot_r + SLOT_W'(zone);
      being_written = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        being_written |= wr_en_r[lane] && (wr_slot_r[lane] == slot);
      end
      if (!(written_all[slot] || being_written) || final_all[slot]) begin
        final_pending_ok = 1'b0;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_sva
    a_res_chan :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        i_res_valid[lane] |-> (32'(i_res[lane].chan) < NUM_CH) && (32'(i_res[lane].echo) < ZONES) &&
        (32'(i_res[lane].row) < ROWS) && (i_res[lane].flash == i_cfg.flash));
    a_res_lane :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        i_res_valid[lane] |-> (i_res[lane].chan[0] == lane[0]));
    a_bank_addr :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        wr_en_r[lane] |-> (32'(wr_addr_r[lane]) < 2 * ROWS * bank_row(
        lane
    )));
    a_slot_free :
    assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
        wr_en_r[lane] |-> !written_r[wr_slot_r[lane]]);
  end

  a_final_written :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) final_valid_r |-> final_pending_ok)
  else $error("final pixel handed over for a slot not written, or final already");
  a_final_mode :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) i_final_valid |-> !bloom_off)
  else $error("final pixel handed over with BL_MODE 0");
  a_issue_final :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      issue |-> written_all[rd_slot_r] && final_all[rd_slot_r])
  else $error("slot read before its pixel is final");
  a_one_line_written :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      !(line_cnt_sum[0] == line_beats && line_cnt_sum[1] == line_beats));
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      inflight_r |-> (32'(queue_cnt_r) < QUEUE_DEPTH) || pop);
  a_slot_walk :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n) rd_slot_r == slot_of(
      rd_parity_r, rd_row_r, rd_chan_r, rd_echo_r
  ))
  else $error("read slot apart from its position");

  a_mode_held :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      (written_r != '0 || line_cnt_r != '0 || queue_cnt_r != '0 || inflight_r) |=> $stable(
      i_cfg.flash
  ))
  else $error("line mode changed while the buffer holds records");

  a_tvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tlast
  ) && $stable(
      o_tuser
  ));

endmodule
