// Reset of the synthesized netlist from an unknown state
module tb_netlist_reset;
  import clm_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n;
  int errors = 0;

  logic laser_fire;
  logic [ROW_W-1:0] row;
  logic pready;
  logic tvalid;
  logic tuser;
  logic awvalid;
  logic wvalid;
  logic bready;
  logic irq;

  always #5 clk = ~clk;

  clm_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_spad_hit   ('0),
      .o_laser_fire (laser_fire),
      .o_laser_phase(),
      .o_row        (row),
      .i_psel       (1'b0),
      .i_penable    (1'b0),
      .i_pwrite     (1'b0),
      .i_paddr      ('0),
      .i_pwdata     ('0),
      .i_pstrb      ('0),
      .i_pprot      ('0),
      .o_prdata     (),
      .o_pready     (pready),
      .o_pslverr    (),
      .o_tvalid     (tvalid),
      .i_tready     (1'b1),
      .o_tdata      (),
      .o_tlast      (),
      .o_tuser      (tuser),
      .o_awvalid    (awvalid),
      .i_awready    (1'b1),
      .o_awaddr     (),
      .o_awlen      (),
      .o_awsize     (),
      .o_awburst    (),
      .o_awcache    (),
      .o_awprot     (),
      .o_wvalid     (wvalid),
      .i_wready     (1'b1),
      .o_wdata      (),
      .o_wstrb      (),
      .o_wlast      (),
      .i_bvalid     (1'b0),
      .o_bready     (bready),
      .i_bresp      (2'b00),
      .o_irq        (irq)
  );

  // Outputs that the reset closes, and every control output
  function automatic logic [ROW_W+5:0] closed_ports();
    return {row, laser_fire, pready, tvalid, awvalid, wvalid, bready};
  endfunction

  function automatic logic [ROW_W+7:0] control_outputs();
    return {closed_ports(), tuser, irq};
  endfunction

  function automatic string show();
    return $sformatf(
        "row %b fire %b pready %b tvalid %b awvalid %b wvalid %b bready %b tuser %b irq %b",
        row,
        laser_fire,
        pready,
        tvalid,
        awvalid,
        wvalid,
        bready,
        tuser,
        irq
    );
  endfunction

  // Checks are made at the falling edge, in the middle of each cycle
  task automatic check(string when, bit closed, bit ready);
    @(negedge clk);
    if ($isunknown(control_outputs())) begin
      $error("%s: control output unknown: %s", when, show());
      errors++;
    end else if (closed && closed_ports() != '0) begin
      $error("%s: a port is open in reset: %s", when, show());
      errors++;
    end else if (ready && pready !== 1'b1) begin
      $error("%s: o_pready is %b, expected 1", when, pready);
      errors++;
    end
  endtask

  // The pin is low from the start, so the first edge is the first to sample it
  initial begin
    rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    if ($isunknown(closed_ports()) || closed_ports() != '0) begin
      $error("after the first reset edge: ports not closed: %s", show());
      errors++;
    end
    for (int k = 1; k < RESET_CYCLES; k++) check($sformatf("reset cycle %0d", k), 1, 0);

    // Cycle R is the first with the pin high
    @(posedge clk);
    rst_n <= 1'b1;
    for (int k = 0; k < 3; k++) check($sformatf("cycle R+%0d", k), 1, 0);
    check("cycle R+3", 0, 1);
    for (int k = 4; k < RUN_CYCLES; k++) check($sformatf("cycle R+%0d", k), 0, 0);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
