// APB4 master for the register tests, driven on the rising edge
interface clm_tb_apb_if
  import clm_pkg::*;
(
    input logic clk
);
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_ADDR_W-1:0] paddr;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

  int                      errors = 0;
  int                      wait_states = 0;

  task automatic idle();
    /* verilator no_inline_task */
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= '0;
    pwdata  <= '0;
    pstrb   <= '0;
    pprot   <= '0;
  endtask

  // One transfer, started in the cycle after the next rising edge unless
  // already on an edge
  task automatic transfer(input bit write, input int addr, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] rdata, output logic err,
                          input bit aligned = 0);
    /* verilator no_inline_task */
    if (!aligned) @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= APB_ADDR_W'(addr);
    pwdata  <= write ? data : '0;
    pstrb   <= write ? strobe : '0;
    pprot   <= 3'($urandom);
    @(posedge clk);
    penable <= 1'b1;
    wait_states = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      wait_states++;
      if (wait_states > 64) begin
        $error("APB %s at %03h: no ready after 64 wait states", write ? "write" : "read", addr);
        errors++;
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    idle();
  endtask

  task automatic write(input int addr, input logic [31:0] data, input logic [3:0] strobe = 4'hF,
                       input bit expect_error = 0);
    /* verilator no_inline_task */
    logic [31:0] rdata;
    logic err;
    transfer(1, addr, data, strobe, rdata, err);
    if (err !== expect_error) begin
      $error("APB write %03h: pslverr %0b, expected %0b", addr, err, expect_error);
      errors++;
    end
  endtask

  task automatic read(input int addr, output logic [31:0] data, input bit expect_error = 0);
    /* verilator no_inline_task */
    logic err;
    transfer(0, addr, '0, '0, data, err);
    if (err !== expect_error) begin
      $error("APB read %03h: pslverr %0b, expected %0b", addr, err, expect_error);
      errors++;
    end
  endtask

  task automatic check(input int addr, input logic [31:0] expected, input bit expect_error = 0);
    /* verilator no_inline_task */
    logic [31:0] data;
    read(addr, data, expect_error);
    if (data !== expected) begin
      $error("APB read %03h: %08h, expected %08h", addr, data, expected);
      errors++;
    end
  endtask
endinterface
