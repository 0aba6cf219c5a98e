// One $urandom call written to a packed field that straddles two 32-bit words
module vlt_urandom_split;
  typedef struct packed {
    logic [15:0] cal;
    logic [3:0]  pad;
  } entry_t;

  entry_t [3:0] entries;
  int unsigned  draws   [3];

  initial begin
    entries = '0;
    process::self().srandom(7);
    entries[1].cal = 16'($urandom());
    draws[0] = $urandom();

    process::self().srandom(7);
    for (int i = 0; i < 3; i++) draws[i] = $urandom();

    // Bits 24 to 39 hold the field, so the first draw alone must fill it
    $display("cal %h, draws %h %h %h", entries[1].cal, draws[0], draws[1], draws[2]);
    if (entries[1].cal !== draws[0][15:0]) begin
      $error("CASE FAILED: the field is not the low half of the first draw");
    end else begin
      $display("CASE PASSED");
    end
    $finish;
  end
endmodule
