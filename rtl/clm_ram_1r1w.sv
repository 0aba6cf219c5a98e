// Two-port RAM, one write and one registered read port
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

  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 7;

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end else if (DEPTH <= MACRO_DEPTH && WIDTH % MACRO_WIDTH == 0) begin : g_macro
    // Wider words take several macros side by side, one per 64-bit slice
    logic [MACRO_ADDR_W-1:0] waddr;
    logic [MACRO_ADDR_W-1:0] raddr;

    assign waddr = MACRO_ADDR_W'(i_waddr);
    assign raddr = MACRO_ADDR_W'(i_raddr);

    for (genvar slice = 0; slice < WIDTH / MACRO_WIDTH; slice++) begin : g_slice
      fakeregfile_128x64 u_macro (
          .wclk     (i_clk),
          .wen_in   (i_we),
          .waddr_in (waddr),
          .wdata_in (i_wdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (raddr),
          .rdata_out(o_rdata[slice*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end

  end else begin : g_unsupported
    $error("clm_ram_1r1w: no storage for DEPTH %0d x WIDTH %0d", DEPTH, WIDTH);
  end

endmodule
