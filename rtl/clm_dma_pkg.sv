// Sizes and pixel helpers shared by the stages of the histogram readout

package clm_dma_pkg;
  import clm_pkg::*;

  localparam int unsigned STREAMS = 2;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned CH_BEATS = DMA_CH_BYTES / BEAT_BYTES;
  localparam int unsigned OFF_W = $clog2(CH_BEATS + 1);
  localparam int unsigned LEN_W = $clog2(DMA_BURST_MAX + 1);
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned RING_BEATS = 2 * DMA_BURST_MAX;
  localparam int unsigned RING_WORDS = 2 * RING_BEATS;

  function automatic logic [CH_W-1:0] lowest(logic [NUM_CH-1:0] bits);
    lowest = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      if (bits[c]) lowest = CH_W'(c);
    end
  endfunction

  // Channel of a pointer
  // The pointers only ever hold channels below NUM_CH, but a read past the
  // end of a channel array is undefined in a netlist, so a larger value
  // reads the last channel. The bound folds away when NUM_CH is a power of
  // two, and the one-channel build reads channel 0.
  function automatic logic [CH_W-1:0] chan(logic [CH_W-1:0] ch);
    return (NUM_CH > 1 && 32'(ch) < NUM_CH) ? ch : CH_W'(NUM_CH - 1);
  endfunction

  // Byte offset of a pixel region, 768 * (row * NUM_CH + c)
  function automatic logic [AXI_ADDR_W-1:0] region_offset(logic [ROW_W-1:0] row,
                                                          logic [CH_W-1:0] ch);
    logic [AXI_ADDR_W-1:0] pixel;
    pixel = AXI_ADDR_W'(row) * AXI_ADDR_W'(NUM_CH) + AXI_ADDR_W'(chan(ch));
    return (pixel << 9) + (pixel << 8);
  endfunction

endpackage
