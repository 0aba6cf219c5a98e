// Single-port RAM, flops up to 4096 bits and SRAM macros above that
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

  end else if (DEPTH % MACRO_WORDS == 0 && WIDTH == 64) begin : g_rows_128x64

    // One macro per block of 128 words, picked by the address bits above
    // them. Only the picked macro is enabled, and the read data follows the
    // macro of the last read, which keeps the port's hold-through-write.
    localparam int unsigned MACROS = DEPTH / MACRO_WORDS;
    localparam int unsigned SEL_W = ADDR_W - MACRO_ADDR_W;

    logic [MACRO_ADDR_W-1:0]            macro_addr;
    logic [       SEL_W-1:0]            sel;
    logic [       SEL_W-1:0]            rd_sel_r;
    logic [      MACROS-1:0][WIDTH-1:0] macro_rdata;

    assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
    assign sel        = i_addr[ADDR_W-1:MACRO_ADDR_W];

    for (genvar m = 0; m < MACROS; m++) begin : g_macro
      fakeram7_128x64 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en && (sel == SEL_W'(m))),
          .we_in  (i_we),
          .addr_in(macro_addr),
          .wd_in  (i_wdata),
          .rd_out (macro_rdata[m])
      );
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rd_sel_r <= sel;
      end
    end

    always_comb begin
      o_rdata = macro_rdata[0];
      for (int m = 1; m < MACROS; m++) begin
        if (rd_sel_r == SEL_W'(m)) begin
          o_rdata = macro_rdata[m];
        end
      end
    end

  end else begin : g_no_macro

    $error("clm_ram_1rw: no SRAM macro fits %0d x %0d", DEPTH, WIDTH);

  end

  // Checks
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH))
  else $error("clm_ram_1rw: address %0d past depth %0d", i_addr, DEPTH);

endmodule
