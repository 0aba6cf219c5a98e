// Histogram readout: memory model and tests

assign awready = 1'b1;
assign wready  = 1'b1;
assign bvalid  = 1'b0;
assign bresp   = 2'b00;

task automatic dma_test(string name, output bit found);
  found = 0;
endtask
