// Single-port RAM, flops up to 4096 bits and one 128-word SRAM macro above that
module clm_ram_1rw #(
    parameter int unsigned DEPTH  = 96,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned MACRO_ADDR_W = 7;
  localparam int unsigned MACRO_WORDS = 2 ** MACRO_ADDR_W;

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem[i_addr];
        end
      end
    end

  end else if (DEPTH <= MACRO_WORDS && WIDTH == 64) begin : g_128x64

    logic [MACRO_ADDR_W-1:0] macro_addr;

    assign macro_addr = MACRO_ADDR_W'(i_addr);

    fakeram7_128x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(macro_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );

  end else begin : g_no_macro

    $error("clm_ram_1rw: no SRAM macro fits %0d x %0d", DEPTH, WIDTH);

  end

  // Checks
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH))
  else $error("clm_ram_1rw: address %0d past depth %0d", i_addr, DEPTH);

endmodule
