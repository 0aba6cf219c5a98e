// Record stream in stream order, held while stalled, with the written payloads and the
// marks of the final pixels
module clm_out_sva
  import clm_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_port_rst_n,
    input cfg_t                   i_cfg,
    input logic      [ LANES-1:0] i_res_valid,
    input lane_res_t [ LANES-1:0] i_res,
    input logic                   i_final_valid,
    input bl_final_t              i_final,
    input logic                   i_tvalid,
    input logic                   i_tready,
    input logic      [BEAT_W-1:0] i_tdata,
    input logic                   i_tlast,
    input logic                   i_tuser
);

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

  beat_t head;

  assign head = beat_t'(i_tdata);

  // Payload of every slot of both line parities, since the internal reset.
  // A slot written with BL_MODE 0 is final at once and unmarked, any other
  // waits for its pixel to be handed over.
  beat_t payload_r[2][ROWS][NUM_CH][ZONES];
  logic written_r[2][ROWS][NUM_CH][ZONES];
  logic final_r[2][ROWS][NUM_CH][ZONES];
  logic mark_r[2][ROWS][NUM_CH][ZONES];
  logic clear_r[2][ROWS][NUM_CH][ZONES];

  function automatic logic in_range(lane_res_t res);
    return (32'(res.row) < ROWS) && (32'(res.chan) < NUM_CH) && (32'(res.echo) < ZONES);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_res_valid[lane] && in_range(i_res[lane])) begin
        payload_r[i_res[lane].parity][i_res[lane].row][i_res[lane].chan][i_res[lane].echo] <=
            beat_of(i_res[lane]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < 2; p++) begin
        for (int r = 0; r < ROWS; r++) begin
          for (int c = 0; c < NUM_CH; c++) begin
            for (int e = 0; e < ZONES; e++) begin
              final_r[p][r][c][e] <= 1'b0;
              mark_r[p][r][c][e]  <= 1'b0;
              clear_r[p][r][c][e] <= 1'b0;
            end
          end
        end
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_res_valid[lane] && in_range(i_res[lane])) begin
          final_r[i_res[lane].parity][i_res[lane].row][i_res[lane].chan][i_res[lane].echo] <=
              (i_cfg.bl_mode == '0);
          mark_r[i_res[lane].parity][i_res[lane].row][i_res[lane].chan][i_res[lane].echo] <= 1'b0;
          clear_r[i_res[lane].parity][i_res[lane].row][i_res[lane].chan][i_res[lane].echo] <= 1'b0;
        end
      end
      if (i_final_valid && (32'(i_final.row) < ROWS) && (32'(i_final.chan) < NUM_CH)) begin
        for (int e = 0; e < ZONES; e++) begin
          final_r[i_final.parity][i_final.row][i_final.chan][e] <= 1'b1;
          mark_r[i_final.parity][i_final.row][i_final.chan][e]  <= i_final.mark[e];
          clear_r[i_final.parity][i_final.row][i_final.chan][e] <= i_final.clear;
        end
      end
    end
  end

  // Beat expected from a slot, VALID cleared for a marked echo with clear
  function automatic beat_t sent_of(beat_t payload, logic mark, logic clear);
    beat_t beat;
    beat       = payload;
    beat.valid = payload.valid && !(mark && clear);
    return beat;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < 2; p++) begin
        for (int r = 0; r < ROWS; r++) begin
          for (int c = 0; c < NUM_CH; c++) begin
            for (int e = 0; e < ZONES; e++) begin
              written_r[p][r][c][e] <= 1'b0;
            end
          end
        end
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_res_valid[lane] && in_range(i_res[lane])) begin
          written_r[i_res[lane].parity][i_res[lane].row][i_res[lane].chan][i_res[lane].echo] <= 1'b1;
        end
      end
    end
  end

  // Stream order model, rows of the active mode
  logic             out_parity;
  logic [ROW_W-1:0] out_row;
  logic [ CH_W-1:0] out_chan;
  logic [      1:0] out_echo;
  logic             out_last;
  logic             out_inside;

  clm_out_order_model u_order (
      .i_clk       (i_clk),
      .i_port_rst_n(i_port_rst_n),
      .i_flash     (i_cfg.flash),
      .i_beat      (i_tvalid && i_tready),
      .o_parity    (out_parity),
      .o_row       (out_row),
      .o_chan      (out_chan),
      .o_echo      (out_echo),
      .o_last      (out_last),
      .o_inside    (out_inside)
  );

  // Checks
  a_tvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_tvalid && !i_tready |=> i_tvalid && $stable(
      i_tdata
  ) && $stable(
      i_tlast
  ) && $stable(
      i_tuser
  ))
  else $error("clm_out: beat changed or dropped while the sink stalled");

  a_reset_quiet :
  assert property (@(posedge i_clk) !i_port_rst_n |=> !i_tvalid)
  else $error("clm_out: TVALID high in the cycle after a port reset");

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_tvalid |-> head.row == out_row && head.chan == 5'(out_chan) && head.echo == out_echo &&
      i_tlast == out_last)
  else $error("clm_out: beat out of stream order");

  a_beat_written :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_tvalid && out_inside |-> written_r[out_parity][out_row][out_chan][out_echo])
  else $error("clm_out: beat sent before its result was written");

  a_beat_final :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_tvalid && out_inside |-> final_r[out_parity][out_row][out_chan][out_echo])
  else $error("clm_out: beat sent before its pixel was final");

  a_beat_payload :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_tvalid && out_inside |-> head == sent_of(
      payload_r[out_parity][out_row][out_chan][out_echo],
      mark_r[out_parity][out_row][out_chan][out_echo],
      clear_r[out_parity][out_row][out_chan][out_echo]
  ))
  else $error("clm_out: beat payload differs from the result written to its slot");

  a_beat_mark :
  assert property (@(posedge i_clk) disable iff (!i_port_rst_n)
      i_tvalid && out_inside |-> i_tuser == mark_r[out_parity][out_row][out_chan][out_echo])
  else $error("clm_out: o_tuser differs from the mark of its pixel");

endmodule

bind clm_out clm_out_sva u_out_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_port_rst_n (i_port_rst_n),
    .i_cfg        (i_cfg),
    .i_res_valid  (i_res_valid),
    .i_res        (i_res),
    .i_final_valid(i_final_valid),
    .i_final      (i_final),
    .i_tvalid     (o_tvalid),
    .i_tready     (i_tready),
    .i_tdata      (o_tdata),
    .i_tlast      (o_tlast),
    .i_tuser      (o_tuser)
);
