// Nonblocking writes to parts of a packed vector in a loop of a timed process
module vlt_nba_loop;
  localparam int unsigned LANES = 5;

  logic                  clk = 1'b0;
  logic [LANES-1:0][7:0] lanes = '0;
  logic [LANES-1:0]      marks = '0;
  logic [LANES-1:0][7:0] lanes_exp;

  always #1 clk = ~clk;

  initial begin
    @(posedge clk);
    for (int i = 0; i < LANES; i++) begin
      lanes[i] <= 8'(i + 1);
      marks[i] <= 1'b1;
    end
    @(posedge clk);

    for (int i = 0; i < LANES; i++) lanes_exp[i] = 8'(i + 1);
    $display("lanes %h marks %b", lanes, marks);
    if (lanes !== lanes_exp || marks !== '1) begin
      $error("CASE FAILED: lanes %h marks %b, expected %h %b", lanes, marks, lanes_exp,
             {LANES{1'b1}});
    end else begin
      $display("CASE PASSED");
    end
    $finish;
  end
endmodule
