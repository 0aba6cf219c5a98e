// Slot of the next record beat in stream order
module clm_out_order_model
  import clm_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_port_rst_n,
    input  logic             i_flash,
    input  logic             i_beat,
    output logic             o_parity,
    output logic [ROW_W-1:0] o_row,
    output logic [ CH_W-1:0] o_chan,
    output logic [      1:0] o_echo,
    output logic             o_last,
    output logic             o_inside
);

  logic [ROW_W-1:0] last_row;

  assign last_row = (i_flash && ROWS > 1) ? ROW_W'(ROWS - 1) : '0;
  assign o_last = (o_row == last_row) && (o_chan == CH_W'(NUM_CH - 1)) && (o_echo == 2'(ZONES - 1));
  assign o_inside = (32'(o_row) < ROWS) && (32'(o_chan) < NUM_CH) && (32'(o_echo) < ZONES);

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      o_parity <= 1'b0;
      o_row    <= '0;
      o_chan   <= '0;
      o_echo   <= '0;
    end else if (i_beat) begin
      if (o_echo == 2'(ZONES - 1)) begin
        o_echo <= '0;
        if (o_chan == CH_W'(NUM_CH - 1)) begin
          o_chan <= '0;
          if (o_row == last_row) begin
            o_row    <= '0;
            o_parity <= ~o_parity;
          end else begin
            o_row <= o_row + 1'b1;
          end
        end else begin
          o_chan <= o_chan + 1'b1;
        end
      end else begin
        o_echo <= o_echo + 1'b1;
      end
    end
  end

endmodule
