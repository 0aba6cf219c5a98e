// Two-port RAM model for proofs, keeping one word at a free address
module clm_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // Reads of any other word return a value that is left undriven, which the
  // proof tool turns into a free input. The tracked address has no reset and
  // holds itself, so it is free in the initial state and constant after it.
  // A write and a read of the tracked word in one cycle return the old word,
  // as the macro does.
  logic [ WIDTH-1:0] other_data;
  logic [ADDR_W-1:0] track_addr_r;
  logic [ WIDTH-1:0] track_data_r;
  logic [ WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    track_addr_r <= track_addr_r;
    if (i_we && (i_waddr == track_addr_r)) begin
      track_data_r <= i_wdata;
    end
    if (i_re) begin
      rdata_r <= (i_raddr == track_addr_r) ? track_data_r : other_data;
    end
  end

  assign o_rdata = rdata_r;

endmodule
