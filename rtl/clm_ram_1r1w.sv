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

  end else if (WIDTH % MACRO_WIDTH == 0) begin : g_macro
    // Wider words take several macros side by side, one per 64-bit slice, and
    // deeper memories stack them, one per 128 words. Only the addressed macro
    // of a stack reads, so the output follows the last read as with flops.
    localparam int unsigned STACK = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned STACK_W = (STACK > 1) ? $clog2(STACK) : 1;

    logic [MACRO_ADDR_W-1:0]            waddr;
    logic [MACRO_ADDR_W-1:0]            raddr;
    logic [     STACK_W-1:0]            wsel;
    logic [     STACK_W-1:0]            rsel;
    logic [       STACK-1:0][WIDTH-1:0] rdata;

    assign waddr = MACRO_ADDR_W'(i_waddr);
    assign raddr = MACRO_ADDR_W'(i_raddr);

    if (STACK > 1) begin : g_sel
      assign wsel = STACK_W'(i_waddr >> MACRO_ADDR_W);
      assign rsel = STACK_W'(i_raddr >> MACRO_ADDR_W);
    end else begin : g_one
      assign wsel = '0;
      assign rsel = '0;
    end

    for (genvar level = 0; level < STACK; level++) begin : g_level
      for (genvar slice = 0; slice < WIDTH / MACRO_WIDTH; slice++) begin : g_slice
        fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (i_we && wsel == STACK_W'(level)),
            .waddr_in (waddr),
            .wdata_in (i_wdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (i_re && rsel == STACK_W'(level)),
            .raddr_in (raddr),
            .rdata_out(rdata[level][slice*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    if (STACK > 1) begin : g_mux
      logic [2**STACK_W-1:0][WIDTH-1:0] rdata_all;
      logic [   STACK_W-1:0]            rsel_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          rsel_r <= rsel;
        end
      end

      assign rdata_all = $bits(rdata_all)'(rdata);
      assign o_rdata   = rdata_all[rsel_r];
    end else begin : g_direct
      assign o_rdata = rdata[0];
    end

  end else begin : g_unsupported
    $error("clm_ram_1r1w: no storage for DEPTH %0d x WIDTH %0d", DEPTH, WIDTH);
  end

endmodule
