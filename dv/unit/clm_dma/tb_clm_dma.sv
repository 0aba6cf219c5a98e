// Histogram readout testbench: line and flash schedules with banks per channel, AXI4 memory model
module tb_clm_dma;
  import clm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned GATE = 40;
  localparam int unsigned CH_BEATS = 48;
  localparam int unsigned OVERRUN_WINDOW = 8;
  localparam longint unsigned ADDR_SPACE = 64'h1_0000_0000;

  logic clk = 1'b0;
  logic rst_pin;
  logic rst_n;
  logic port_rst_n;

  always #5 clk = ~clk;

  clm_tb_reset u_reset (
      .i_clk       (clk),
      .i_rst_pin   (rst_pin),
      .o_rst_n     (rst_n),
      .o_port_rst_n(port_rst_n)
  );

  dma_cfg_t                                        cfg;
  logic                                            arm;
  logic                                            arm_in;
  bit                                              arm_while_busy = 0;
  dma_status_t                                     status;
  logic                                            irq_event;
  shot_t                                           shot;
  logic        [      NUM_CH-1:0]                  rd_req;
  logic                                            rd_bank;
  logic        [      NUM_CH-1:0][BANK_ADDR_W-1:0] rd_addr;
  logic        [      NUM_CH-1:0]                  rd_gnt;
  logic        [      NUM_CH-1:0]                  rd_valid;
  logic        [      NUM_CH-1:0][     WORD_W-1:0] rd_data;
  logic        [      NUM_CH-1:0][            1:0] bank_readable;
  logic        [      NUM_CH-1:0][            1:0] bank_lost;
  logic                                            awvalid;
  logic                                            awready;
  logic        [  AXI_ADDR_W-1:0]                  awaddr;
  logic        [             7:0]                  awlen;
  logic        [             2:0]                  awsize;
  logic        [             1:0]                  awburst;
  logic        [             3:0]                  awcache;
  logic        [             2:0]                  awprot;
  logic                                            wvalid;
  logic                                            wready;
  logic        [  AXI_DATA_W-1:0]                  wdata;
  logic        [AXI_DATA_W/8-1:0]                  wstrb;
  logic                                            wlast;
  logic                                            bvalid;
  logic                                            bready;
  logic        [             1:0]                  bresp;

  clm_dma u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_port_rst_n   (port_rst_n),
      .i_cfg          (cfg),
      .i_arm          (arm_in),
      .o_status       (status),
      .o_irq_event    (irq_event),
      .i_shot         (shot),
      .o_rd_req       (rd_req),
      .o_rd_bank      (rd_bank),
      .o_rd_addr      (rd_addr),
      .i_rd_gnt       (rd_gnt),
      .i_rd_valid     (rd_valid),
      .i_rd_data      (rd_data),
      .i_bank_readable(bank_readable),
      .i_bank_lost    (bank_lost),
      .o_awvalid      (awvalid),
      .i_awready      (awready),
      .o_awaddr       (awaddr),
      .o_awlen        (awlen),
      .o_awsize       (awsize),
      .o_awburst      (awburst),
      .o_awcache      (awcache),
      .o_awprot       (awprot),
      .o_wvalid       (wvalid),
      .i_wready       (wready),
      .o_wdata        (wdata),
      .o_wstrb        (wstrb),
      .o_wlast        (wlast),
      .i_bvalid       (bvalid),
      .o_bready       (bready),
      .i_bresp        (bresp)
  );

  // An ARM in every cycle that reads BUSY, the last cycle of a capture included
  assign arm_in = arm || (arm_while_busy && status.busy === 1'b1);

  // Cycle count; a posedge block sees the number of the cycle that ends
  int now = 0;

  always @(posedge clk) begin
    now <= now + 1;
    if (now > WATCHDOG_CYCLES) $fatal(1, "TEST FAILED: watchdog after %0d cycles", now);
  end

  int errors = 0;

  // A fault that fails a check in every cycle would fill the disk
  localparam int ERROR_LIMIT = 10;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", now, what);
    if (errors >= ERROR_LIMIT) $fatal(1, "TEST FAILED: stopped after %0d errors", errors);
  endtask

  // Word of a bank, from its channel, the line it holds and the bank address
  // {row, word}. A bank being accumulated holds a negative tag.
  function automatic logic [WORD_W-1:0] word_of(int ch, int tag, int word);
    logic [31:0] mix;
    mix = 32'(ch * 7919 + tag * 104729 + word * 131) ^ 32'h5A3C_96E1;
    return {8'(ch), 8'(word), 16'(tag), mix};
  endfunction

  // Knobs, changed between scenarios
  int refuse_percent = 20;
  int awready_percent = 70;
  int wready_percent = 70;
  int b_latency_min = 0;
  int b_latency_max = 6;
  int most_outstanding = 0;
  int err_burst = -1;
  logic [1:0] err_resp = 2'b10;
  bit [NUM_CH-1:0] starve = '0;
  // A starved channel is refused only once it has been granted this many words
  int starve_from = 0;

  // Line schedule
  // Shots come every period cycles, a line being kc coarse and kf fine
  // shots, or ROWS times as many in a flash line with the rows in turn. A
  // coarse bank is reclaimed at the first coarse gate of its next line and
  // completes GATE cycles after the last coarse shot, each channel offset by
  // its own gate delay.
  localparam int BASE_PERIOD = 100 + 80 * NUM_CH;
  int period = BASE_PERIOD;
  int kc = 2;
  int kf = 1;
  bit flash = 0;
  int rows = 1;
  bit schedule_on = 0;
  int origin = 0;
  int line_base = 0;
  int parity_base = 0;
  int gate_delay[NUM_CH];
  int reclaim_at[NUM_CH][2];
  int complete_at[NUM_CH][2];
  int complete_line[NUM_CH][2];
  int bank_tag[NUM_CH][2];
  int reclaim_line[NUM_CH][2];
  int bank_tag_q[NUM_CH][2];
  int reclaimed_line_q[NUM_CH][2];
  int line_of_last_coarse[int];
  int last_coarse_cycles[$];

  function automatic int shot_line(int cyc);
    return line_base + (cyc - origin) / (period * rows * (kc + kf));
  endfunction

  always @(posedge clk) begin
    int next;
    next = now + 1;
    shot <= '0;
    if (rst_n !== 1'b1) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int p = 0; p < 2; p++) begin
          reclaim_at[c][p]  = -1;
          complete_at[c][p] = -1;
          bank_tag[c][p]    = -1000000;
          reclaim_line[c][p] = -1000000;
          reclaimed_line_q[c][p] <= -1000000;
        end
      end
      bank_readable <= '0;
      bank_lost     <= '0;
    end else begin
      logic [NUM_CH-1:0][1:0] readable;
      logic [NUM_CH-1:0][1:0] lost;
      readable = bank_readable;
      lost = '0;
      if (schedule_on && next >= origin && (next - origin) % period == 0) begin
        int index;
        int line;
        int parity;
        shot_t s;
        index = ((next - origin) / period) % (rows * (kc + kf));
        line = shot_line(next);
        parity = (parity_base + line - line_base) % 2;
        s.fire = 1'b1;
        s.sub = 3'($urandom());
        s.phase.flash = flash;
        s.phase.coarse = (index < rows * kc);
        s.phase.row = ROW_W'((s.phase.coarse ? index : index - rows * kc) % rows);
        s.phase.first = s.phase.coarse ? (index < rows) : (index - rows * kc < rows);
        s.phase.last = s.phase.coarse ? (index >= rows * (kc - 1)) : (index >= rows * (kc + kf - 1));
        s.phase.parity = parity[0];
        shot <= s;
        for (int c = 0; c < NUM_CH; c++) begin
          if (index == 0) begin
            reclaim_at[c][parity]   = next + gate_delay[c];
            reclaim_line[c][parity] = line;
          end
          if (index == rows * kc - 1) begin
            complete_at[c][parity]   = next + GATE + gate_delay[c];
            complete_line[c][parity] = line;
          end
        end
        if (index == rows * kc - 1) begin
          line_of_last_coarse[next] = line;
          last_coarse_cycles.push_back(next);
        end
      end
      for (int c = 0; c < NUM_CH; c++) begin
        for (int p = 0; p < 2; p++) begin
          if (reclaim_at[c][p] == next) begin
            lost[c][p] = readable[c][p];
            readable[c][p] = 1'b0;
            bank_tag[c][p] = -1 - reclaim_line[c][p];
            reclaimed_line_q[c][p] <= reclaim_line[c][p];
          end
          if (complete_at[c][p] == next) begin
            readable[c][p] = 1'b1;
            bank_tag[c][p] = complete_line[c][p];
          end
        end
      end
      bank_readable <= readable;
      bank_lost     <= lost;
    end
    bank_tag_q <= bank_tag;
  end

  // Bank read ports: random refusals, data two cycles after the grant
  logic [NUM_CH-1:0] refuse;
  logic [NUM_CH-1:0] pipe_valid;
  logic [NUM_CH-1:0][WORD_W-1:0] pipe_data;

  assign rd_gnt = rd_req & ~refuse;

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      refuse[c] <= (starve[c] && words_granted[c] >= starve_from) ||
          ($urandom_range(0, 99) < refuse_percent);
    end
    if (rst_n !== 1'b1) begin
      pipe_valid <= '0;
      rd_valid   <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        pipe_valid[c] <= rd_gnt[c];
        pipe_data[c]  <= word_of(c, bank_tag_q[c][rd_bank], int'(rd_addr[c]));
      end
      rd_valid <= pipe_valid;
      rd_data  <= pipe_data;
    end
  end

  // Capture scoreboard
  // Pixel p = row * NUM_CH + c has its region at DMA_BASE + 768 p. A
  // line-mode capture has the pixels of row 0 only.
  bit                 capturing = 0;
  int                 arm_cycle;
  dma_cfg_t           cap_cfg;
  int                 cap_line;
  int                 cap_parity;
  int                 cap_rows;
  int                 words_granted              [NUM_CH];
  int                 pixel_words                [PIXELS];
  int                 first_grant                [NUM_CH];
  int                 highest_started;
  int                 beats_written              [PIXELS];
  int                 captures_flash = 0;
  int                 captures_flash_overrun = 0;
  int                 total_beats;
  int                 fault_cycle;
  dma_err_e           fault_err;
  logic        [31:0] fault_addr;
  int                 end_cycle;
  dma_status_t        end_status;
  int                 captures_ok = 0;
  int                 captures_err = 0;
  int                 captures_overrun = 0;
  int                 w_bubbles = 0;
  int                 w_first = -1;
  int                 w_last = -1;

  function automatic longint unsigned region_of(dma_cfg_t c, int pixel);
    return (longint'(c.base) + 768 * pixel) % ADDR_SPACE;
  endfunction

  // Pixel whose region holds an address, or -1
  function automatic int channel_at(longint unsigned addr);
    longint unsigned offset;
    offset = (addr + ADDR_SPACE - cap_cfg.base) % ADDR_SPACE;
    if (cap_rows == 0 || offset >= 768 * NUM_CH * cap_rows) return -1;
    if (!cap_cfg.mask[(offset/768)%NUM_CH]) return -1;
    return int'(offset / 768);
  endfunction

  // Bank word of a pixel's region
  function automatic logic [WORD_W-1:0] pixel_word(int pixel, int word);
    return word_of(pixel % NUM_CH, cap_line, (pixel / NUM_CH) * 128 + word);
  endfunction

  function automatic int capture_beats();
    return 48 * $countones(cap_cfg.mask) * ((cap_rows == 0) ? 1 : cap_rows);
  endfunction

  // Memory model
  logic [7:0] memory[longint unsigned];
  typedef struct {
    longint unsigned addr;
    int len;
    int index;
  } burst_t;
  burst_t aw_queue[$];
  burst_t w_queue[$];
  burst_t b_wait[$];
  int b_due[$];
  logic [1:0] b_resp_of[$];
  int bursts_accepted = 0;
  int outstanding = 0;
  int w_beat = 0;
  int channel_beats_issued[PIXELS];
  bit aw_hold = 0;
  bit w_hold = 0;
  logic [AXI_ADDR_W-1:0] held_awaddr;
  logic [7:0] held_awlen;
  logic [AXI_DATA_W-1:0] held_wdata;
  logic held_wlast;
  bit prev_awvalid = 0;
  int b_free = 0;
  bit port_open = 0;

  always @(posedge clk) port_open <= (port_rst_n === 1'b1);

  task automatic drop_memory_side();
    aw_queue.delete();
    w_queue.delete();
    b_wait.delete();
    b_due.delete();
    b_resp_of.delete();
    outstanding = 0;
    w_beat = 0;
    aw_hold = 0;
    w_hold = 0;
    prev_awvalid = 0;
  endtask

  always @(posedge clk) begin
    if (port_rst_n !== 1'b1) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= 2'b00;
    end else begin
      // Payload held while not accepted
      if (aw_hold && (awvalid !== 1'b1 || awaddr !== held_awaddr || awlen !== held_awlen))
        fail("AW changed before it was accepted");
      if (w_hold && (wvalid !== 1'b1 || wdata !== held_wdata || wlast !== held_wlast))
        fail("W changed before it was accepted");
      aw_hold = (awvalid === 1'b1) && (awready !== 1'b1);
      w_hold = (wvalid === 1'b1) && (wready !== 1'b1);
      held_awaddr = awaddr;
      held_awlen = awlen;
      held_wdata = wdata;
      held_wlast = wlast;

      if (port_open && bready !== 1'b1) fail("BREADY low out of reset");

      // New burst offered after a fault
      if (awvalid === 1'b1 && !prev_awvalid && capturing && fault_cycle >= 0 && now > fault_cycle)
        fail($sformatf("AW at 0x%08h offered after the fault of cycle %0d", awaddr, fault_cycle));
      if (awvalid === 1'b1 && !capturing) fail("AW offered outside a capture");
      prev_awvalid = (awvalid === 1'b1) && (awready !== 1'b1);

      // W first, so that a W offered with its own AW in one cycle is caught
      if (wvalid === 1'b1 && w_queue.size() == 0) fail("W offered before its AW was accepted");
      if (wvalid === 1'b1 && wready === 1'b1 && w_queue.size() != 0) begin
        burst_t burst;
        longint unsigned addr;
        burst = w_queue[0];
        addr  = (burst.addr + 16 * w_beat) % ADDR_SPACE;
        if (wstrb !== '1) fail("WSTRB not all set");
        if (wlast !== (w_beat == burst.len - 1))
          fail($sformatf("WLAST %0b at beat %0d of %0d", wlast, w_beat, burst.len));
        for (int b = 0; b < 16; b++) begin
          longint unsigned byte_addr;
          int ch;
          int offset;
          byte_addr = (addr + b) % ADDR_SPACE;
          ch = channel_at(byte_addr);
          if (ch < 0) begin
            fail($sformatf("write to 0x%08h outside the masked regions", byte_addr));
          end else begin
            logic [WORD_W-1:0] word;
            offset = int'((byte_addr + ADDR_SPACE - region_of(cap_cfg, ch)) % ADDR_SPACE);
            word   = pixel_word(ch, offset / 8);
            if (wdata[8*b+:8] !== word[8*(offset%8)+:8]) begin
              fail($sformatf(
                   "byte 0x%08h of pixel %0d: 0x%02h, expected 0x%02h",
                   byte_addr,
                   ch,
                   wdata[8*b+:8],
                   word[8*(offset%8)+:8]
                   ));
            end
            if (b == 0) begin
              beats_written[ch]++;
              total_beats++;
            end
          end
          memory[byte_addr] = wdata[8*b+:8];
        end
        if (w_first < 0) w_first = now;
        w_last = now;
        w_beat++;
        if (w_beat == burst.len) begin
          int due;
          void'(w_queue.pop_front());
          w_beat = 0;
          due = now + 1 + $urandom_range(b_latency_min, b_latency_max);
          if (b_due.size() != 0 && due <= b_due[$]) due = b_due[$] + 1;
          b_wait.push_back(burst);
          b_due.push_back(due);
          b_resp_of.push_back((burst.index == err_burst) ? err_resp : 2'b00);
        end
      end
      if (capturing && w_first >= 0 && wvalid !== 1'b1 && total_beats < capture_beats())
        w_bubbles++;

      if (awvalid === 1'b1 && awready === 1'b1) begin
        burst_t burst;
        int ch;
        longint unsigned start;
        int done;
        int expect_len;
        burst.addr  = awaddr;
        burst.len   = int'(awlen) + 1;
        burst.index = bursts_accepted++;
        if (awsize !== 3'd4 || awburst !== 2'b01 || awcache !== 4'd0 || awprot !== 3'd0)
          fail($sformatf(
               "AW attributes size %0d burst %0d cache %0d prot %0d",
               awsize,
               awburst,
               awcache,
               awprot
               ));
        ch = channel_at(awaddr);
        if (ch < 0) begin
          fail($sformatf("burst at 0x%08h outside the masked regions", awaddr));
        end else begin
          start = region_of(cap_cfg, ch);
          done = channel_beats_issued[ch];
          expect_len = 16;
          if (CH_BEATS - done < expect_len) expect_len = CH_BEATS - done;
          if (256 - ((start + 16 * done) % 4096) / 16 < expect_len)
            expect_len = int'(256 - ((start + 16 * done) % 4096) / 16);
          if (awaddr !== 32'((start + 16 * done) % ADDR_SPACE) || burst.len != expect_len) begin
            fail($sformatf(
                 "pixel %0d burst 0x%08h len %0d, expected 0x%08h len %0d",
                 ch,
                 awaddr,
                 burst.len,
                 32'((start + 16 * done) % ADDR_SPACE),
                 expect_len
                 ));
          end
          channel_beats_issued[ch] += burst.len;
        end
        if ((awaddr % 4096) + 16 * burst.len > 4096)
          fail($sformatf("burst at 0x%08h crosses 4 KB", awaddr));
        aw_queue.push_back(burst);
        w_queue.push_back(burst);
        outstanding++;
        if (outstanding > most_outstanding) most_outstanding = outstanding;
        if (outstanding > int'(DMA_OUTSTANDING))
          fail($sformatf("%0d bursts outstanding", outstanding));
      end

      // Responses in order, each after its last W beat
      if (bvalid === 1'b1 && bready === 1'b1) begin
        burst_t burst;
        burst = aw_queue.pop_front();
        void'(b_wait.pop_front());
        void'(b_due.pop_front());
        void'(b_resp_of.pop_front());
        outstanding--;
        if (capturing && bresp[1] && (fault_cycle < 0 || (fault_cycle == now && fault_err == DMA_OVERRUN))) begin
          fault_cycle = now;
          fault_err   = bresp[0] ? DMA_DECERR : DMA_SLVERR;
          fault_addr  = 32'(burst.addr);
        end
        b_free = now + 1;
      end

      awready <= ($urandom_range(0, 99) < awready_percent);
      wready  <= ($urandom_range(0, 99) < wready_percent);
      if (b_wait.size() != 0 && b_due[0] <= now + 1 && !(bvalid === 1'b1 && bready !== 1'b1)) begin
        bvalid <= 1'b1;
        bresp  <= b_resp_of[0];
        if (bvalid === 1'b1 && bready === 1'b1 && b_wait.size() == 0) bvalid <= 1'b0;
      end else if (bvalid === 1'b1 && bready === 1'b1) begin
        bvalid <= 1'b0;
      end
    end
  end

  // Read side: order of channels, two at a time, and overruns
  always @(posedge clk) begin
    if (rst_n === 1'b1 && capturing) begin
      int in_progress;
      int lost_ch;
      if (rd_req !== '0 && rd_bank !== 1'(cap_parity)) fail("read of the wrong bank");
      lost_ch = -1;
      for (int c = NUM_CH - 1; c >= 0; c--) begin
        if (bank_lost[c][cap_parity] && cap_cfg.mask[c] &&
            words_granted[c] < int'(CH_WORDS) * cap_rows
            && reclaimed_line_q[c][cap_parity] == cap_line + 2)
          lost_ch = c;
      end
      if (lost_ch >= 0 && fault_cycle < 0) begin
        // An error response in this cycle wins, and is taken by the memory
        // block. The address is the channel's own region, row 0's in flash.
        fault_cycle = now;
        fault_err   = DMA_OVERRUN;
        fault_addr  = 32'(region_of(cap_cfg, lost_ch));
        if (cap_rows > 1) captures_flash_overrun++;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (rd_req[c] === 1'b1 && !cap_cfg.mask[c])
          fail($sformatf("read of unmasked channel %0d", c));
        if (rd_gnt[c] === 1'b1) begin
          int row;
          int word;
          int pixel;
          row   = words_granted[c] / int'(CH_WORDS);
          word  = words_granted[c] % int'(CH_WORDS);
          pixel = row * NUM_CH + c;
          if (row >= cap_rows) begin
            fail($sformatf("channel %0d read past its last row", c));
          end else begin
            if (int'(rd_addr[c]) != row * 128 + word)
              fail($sformatf(
                   "channel %0d read address 0x%03h, expected row %0d word %0d",
                   c,
                   rd_addr[c],
                   row,
                   word
                   ));
            if (pixel_words[pixel] == 0 && pixel > highest_started) highest_started = pixel;
            pixel_words[pixel]++;
          end
          if (words_granted[c] == 0) first_grant[c] = now;
          words_granted[c]++;
        end
      end
      // Pixels up to the highest one started and not yet read, at most a pair
      in_progress = 0;
      for (int p = 0; p <= highest_started; p++) begin
        if (cap_cfg.mask[p%NUM_CH] && pixel_words[p] < int'(CH_WORDS)) in_progress++;
      end
      if (in_progress > 2)
        fail($sformatf("%0d pixels up to pixel %0d read at once", in_progress, highest_started));
    end
  end

  // Status and interrupt, checked in mid-cycle, after every handshake up to
  // the previous cycle has been taken by the memory model
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (capturing && now > arm_cycle) begin
        bit ends;
        ends = (status.busy === 1'b0);
        if (now == arm_cycle + 1) begin
          if (status !== '{busy: 1'b1, done: 1'b0, err: DMA_OK, addr: '0})
            fail($sformatf("status %p after the arm", status));
        end else if (!ends) begin
          if (status.done !== 1'b0 || status.err !== DMA_OK || status.addr !== '0)
            fail($sformatf("status %p while busy", status));
          if (irq_event !== 1'b0) fail("interrupt event while busy");
          check_not_late();
        end else begin
          check_end();
        end
      end else if (irq_event !== 1'b0) begin
        fail("interrupt event outside the end of a capture");
      end
    end
  end

  // Whether the capture should have ended by now
  task automatic check_not_late();
    if (cap_cfg.mask == '0) begin
      if (now >= arm_cycle + 2) fail("capture with mask zero did not end in the second cycle");
    end else if (b_free == now && outstanding == 0 && !(awvalid === 1'b1) && !overrun_window()
                 && (fault_cycle >= 0 || total_beats == capture_beats())) begin
      fail("capture did not end in the cycle after its last response");
    end else if (fault_cycle >= 0 && fault_err == DMA_OVERRUN && outstanding == 0 && awvalid !== 1'b1
                 && now > fault_cycle + OVERRUN_WINDOW && overrun_window()) begin
      fail("capture did not end after an overrun with nothing outstanding");
    end
  endtask

  // An overrun with no response after the cycle of the reclaim ends within a few cycles
  function automatic bit overrun_window();
    return fault_cycle >= 0 && fault_err == DMA_OVERRUN && b_free <= fault_cycle + 1;
  endfunction

  task automatic check_end();
    dma_err_e err;
    logic [31:0] addr;
    err  = (fault_cycle >= 0) ? fault_err : DMA_OK;
    addr = (fault_cycle >= 0) ? fault_addr : '0;
    if (status.done !== 1'b1 || status.err !== err || status.addr !== addr)
      fail($sformatf("end status %p, expected ERR %s ADDR 0x%08h", status, err.name(), addr));
    if (irq_event !== 1'b1) fail("no interrupt event in the first cycle of the end");
    if (cap_cfg.mask == '0) begin
      if (now != arm_cycle + 2)
        fail($sformatf("mask zero ended %0d cycles after the arm", now - arm_cycle));
    end else if (outstanding != 0 || awvalid === 1'b1) begin
      fail("capture ended with bursts outstanding");
    end else if (fault_cycle < 0) begin
      if (total_beats != capture_beats()) fail($sformatf("ended OK after %0d beats", total_beats));
      if (b_free != now) fail("OK end not in the cycle after the last response");
    end else if (!overrun_window()) begin
      if (b_free != now) fail("end not in the cycle after the last response");
    end else if (now > fault_cycle + OVERRUN_WINDOW) begin
      fail($sformatf("overrun end %0d cycles after the reclaim", now - fault_cycle));
    end
    // Image of an OK capture
    if (fault_cycle < 0) begin
      for (int p = 0; p < NUM_CH * cap_rows; p++) begin
        if (cap_cfg.mask[p%NUM_CH]) begin
          for (int j = 0; j < 768; j++) begin
            longint unsigned a;
            logic [WORD_W-1:0] word;
            a = (region_of(cap_cfg, p) + j) % ADDR_SPACE;
            word = pixel_word(p, j / 8);
            if (!memory.exists(a) || memory[a] !== word[8*(j%8)+:8]) begin
              fail($sformatf("pixel %0d byte %0d missing or wrong", p, j));
              break;
            end
          end
        end
      end
      // Nothing beyond the regions of the captured mode
      if (memory.exists((region_of(cap_cfg, NUM_CH * cap_rows)) % ADDR_SPACE))
        fail("write past the last region of the capture");
      captures_ok++;
      if (cap_rows > 1) captures_flash++;
    end else if (fault_err == DMA_OVERRUN) begin
      captures_overrun++;
    end else begin
      captures_err++;
    end
    end_cycle  = now;
    end_status = status;
    capturing  = 0;
  endtask

  // Arm in the cycle after the call, with the expected line
  task automatic arm_capture(dma_cfg_t c);
    int a;
    a = now + 1;
    cfg <= c;
    arm <= 1'b1;
    @(posedge clk);
    arm <= 1'b0;
    start_capture(c, a);
  endtask

  task automatic start_capture(dma_cfg_t c, int a);
    capturing = 1;
    arm_cycle = a;
    cap_cfg = c;
    cap_line = -1;
    cap_parity = 0;
    cap_rows = 0;
    fault_cycle = -1;
    w_first = -1;
    w_bubbles = 0;
    memory.delete();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      words_granted[ch] = 0;
      first_grant[ch]   = -1;
    end
    for (int p = 0; p < PIXELS; p++) begin
      pixel_words[p] = 0;
      beats_written[p] = 0;
      channel_beats_issued[p] = 0;
    end
    total_beats = 0;
    highest_started = -1;
  endtask

  // The captured line is the first whose last coarse shot fires after the
  // arm, the last row's in a flash line, and it sets the layout
  always @(posedge clk) begin
    if (capturing && cap_line < 0 && shot.fire && shot.phase.coarse && shot.phase.last &&
        (!shot.phase.flash || 32'(shot.phase.row) == ROWS - 1) && now > arm_cycle) begin
      cap_line   = line_of_last_coarse[now];
      cap_parity = shot.phase.parity;
      cap_rows   = shot.phase.flash ? ROWS : 1;
    end
  end

  task automatic wait_idle();
    while (capturing) @(posedge clk);
    repeat ($urandom_range(1, 5)) @(posedge clk);
  endtask

  function automatic dma_cfg_t random_cfg(bit any_mask);
    dma_cfg_t c;
    case ($urandom_range(
        0, 3
    ))
      0: c.base = {28'($urandom()), 4'h0};
      1: c.base = 32'hFFFF_F000 + 32'({$urandom_range(0, 255), 4'h0}) - 32'(768 * NUM_CH);
      2: c.base = {20'($urandom()), 8'($urandom_range(200, 255)), 4'h0};
      default: c.base = 32'hFFFF_FFF0 - 32'({$urandom_range(0, 1200), 4'h0});
    endcase
    c.base[3:0] = 4'h0;
    c.mask = NUM_CH'({$urandom(), $urandom()});
    if (any_mask && c.mask == '0) c.mask[$urandom_range(0, NUM_CH-1)] = 1'b1;
    return c;
  endfunction

  // Schedule start, after the banks of earlier lines have settled
  task automatic restart_schedule(int new_kc, int new_kf, int new_period);
    stop_schedule();
    start_schedule(new_kc, new_kf, new_period, flash);
  endtask

  task automatic stop_schedule();
    schedule_on = 0;
    repeat (GATE + 40) @(posedge clk);
  endtask

  task automatic start_schedule(int new_kc, int new_kf, int new_period, bit new_flash);
    kc = new_kc;
    kf = new_kf;
    period = new_period;
    flash = new_flash;
    rows = new_flash ? ROWS : 1;
    origin = now + 2;
    line_base = line_base + 1000;
    parity_base = next_parity;
    schedule_on = 1;
  endtask

  // Parity of the next line, the one after the last line started
  int next_parity = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      next_parity <= 0;
    end else if (shot.fire && shot.phase.coarse && shot.phase.first) begin
      next_parity <= shot.phase.parity ? 0 : 1;
    end
  end

  // Ports closed through reset
  int pin_low_edge = -1;
  int pin_high_cycle = -1;

  always @(posedge clk) begin
    if (rst_pin === 1'b0 && pin_low_edge < 0) pin_low_edge = now + 1;
    if (pin_low_edge >= 0 && now >= pin_low_edge && (pin_high_cycle < 0 || now <= pin_high_cycle + 2)) begin
      if (awvalid !== 1'b0 || wvalid !== 1'b0 || bready !== 1'b0)
        fail($sformatf("AWVALID %b WVALID %b BREADY %b in reset", awvalid, wvalid, bready));
    end
  end

  task automatic pulse_reset(int cycles);
    pin_low_edge   = -1;
    pin_high_cycle = -1;
    rst_pin <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_pin <= 1'b1;
    pin_high_cycle = now + 1;
    capturing = 0;
    drop_memory_side();
    schedule_on = 0;
  endtask

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // Scenarios
  int first_burst;

  initial begin
    int seed;
    dma_cfg_t c;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_pin = 1'b0;
    arm = 1'b0;
    cfg = '0;
    for (int ch = 0; ch < NUM_CH; ch++) gate_delay[ch] = $urandom_range(0, 16);
    repeat (4) @(posedge clk);
    rst_pin <= 1'b1;
    pin_high_cycle = now + 1;
    origin = now + 40;
    line_base = 0;
    parity_base = 0;
    schedule_on = 1;

    // Arm in the first cycle out of reset
    @(posedge clk iff (u_reset.stage_r[0] === 1'b1 && rst_n !== 1'b1));
    c = random_cfg(1);
    cfg <= c;
    arm <= 1'b1;
    start_capture(c, now + 1);
    @(posedge clk);
    arm <= 1'b0;
    wait_idle();

    // Random captures, two coarse shots a line
    repeat (3) begin
      c = random_cfg(1);
      arm_capture(c);
      wait_idle();
    end

    // One coarse shot a line, so the bank is still readable from two lines back
    restart_schedule(1, 1, BASE_PERIOD);
    repeat (3) begin
      c = random_cfg(1);
      arm_capture(c);
      wait_idle();
    end

    // Arm in the fire cycle of a last coarse shot, and in the cycle before
    for (int early = 0; early < 2; early++) begin
      int target;
      last_coarse_cycles.delete();
      while (last_coarse_cycles.size() == 0) @(posedge clk);
      target = last_coarse_cycles[0] + period * (kc + kf) - early;
      while (now + 1 < target) @(posedge clk);
      c = random_cfg(1);
      arm_capture(c);
      wait_idle();
    end

    // ARM and new settings during a capture are ignored, up to the last
    // cycle that reads BUSY
    c = random_cfg(1);
    arm_capture(c);
    arm_while_busy = 1;
    repeat (20) begin
      repeat ($urandom_range(1, 60)) @(posedge clk);
      if (!capturing) break;
      cfg <= random_cfg(1);
    end
    while (capturing) @(posedge clk);
    arm_while_busy = 0;
    repeat (5) @(posedge clk);
    if (status.busy !== 1'b0 || status.done !== 1'b1) fail("ARM while busy started a capture");

    // Mask zero
    c = random_cfg(0);
    c.mask = '0;
    arm_capture(c);
    wait_idle();

    // Ready memory and free banks move 128 bits a cycle
    restart_schedule(1, 2, BASE_PERIOD);
    refuse_percent = 0;
    awready_percent = 100;
    wready_percent = 100;
    b_latency_max = 2;
    c = random_cfg(1);
    c.mask = '1;
    arm_capture(c);
    wait_idle();
    // Both streams run from the first read of channel 1, and the memory side
    // may add the drain of the last two bursts and the pipeline after the
    // last read
    begin
      int start;
      int span;
      int bound;
      start = first_grant[(NUM_CH>1)?1 : 0];
      span  = w_last - start + 1;
      bound = 96 * ((NUM_CH + 1) / 2) + 48;
      $display(
          "full speed: %0d beats, %0d cycles from the first read of channel %0d to the last W beat, %0d bubbles",
          48 * NUM_CH, span, (NUM_CH > 1) ? 1 : 0, w_bubbles);
      if (span > bound) fail($sformatf("full-speed copy took %0d cycles, bound %0d", span, bound));
    end

    // Slow responses hold the outstanding bursts at their limit
    b_latency_min = 100;
    b_latency_max = 200;
    most_outstanding = 0;
    c = random_cfg(1);
    c.mask = '1;
    first_burst = bursts_accepted;
    arm_capture(c);
    wait_idle();
    if (most_outstanding != min_int(DMA_OUTSTANDING, bursts_accepted - first_burst))
      fail($sformatf("slow responses reached only %0d bursts outstanding", most_outstanding));
    b_latency_min   = 0;

    // Error responses, then a clean capture
    refuse_percent  = 20;
    awready_percent = 60;
    wready_percent  = 60;
    b_latency_max   = 12;
    for (int k = 0; k < 2; k++) begin
      c = random_cfg(1);
      err_burst = bursts_accepted + $urandom_range(0, 3 * $countones(c.mask) - 1);
      err_resp = (k == 0) ? 2'b10 : 2'b11;
      arm_capture(c);
      wait_idle();
      if (end_status.err != ((k == 0) ? DMA_SLVERR : DMA_DECERR))
        fail($sformatf("error capture ended with ERR %s", end_status.err.name()));
    end
    err_burst = -1;
    c = random_cfg(1);
    arm_capture(c);
    wait_idle();

    // Overrun with bursts in flight: a slow memory
    restart_schedule(2, 1, 120);
    awready_percent = 3;
    wready_percent = 30;
    refuse_percent = 95;
    c = random_cfg(1);
    c.mask = '1;
    arm_capture(c);
    wait_idle();
    if (end_status.err != DMA_OVERRUN)
      fail($sformatf("slow memory ended with ERR %s", end_status.err.name()));

    // Overrun with nothing outstanding: one channel never granted
    awready_percent = 70;
    wready_percent = 70;
    refuse_percent = 20;
    c = random_cfg(1);
    c.mask = '0;
    c.mask[NUM_CH-1] = 1'b1;
    starve[NUM_CH-1] = 1'b1;
    arm_capture(c);
    wait_idle();
    starve = '0;
    if (end_status.err != DMA_OVERRUN)
      fail($sformatf("starved channel ended with ERR %s", end_status.err.name()));

    // Clean capture after the overruns
    restart_schedule(2, 2, BASE_PERIOD);
    c = random_cfg(1);
    arm_capture(c);
    wait_idle();

    // Flash lines. An arm before the mode change copies the first flash line
    // in the flash layout, and an arm before the change back copies a
    // line-mode line.
    if (ROWS > 1) begin
      int flash_before;
      stop_schedule();
      c = random_cfg(1);
      flash_before = captures_flash;
      arm_capture(c);
      repeat (30) @(posedge clk);
      start_schedule(1, 1, BASE_PERIOD, 1);
      wait_idle();
      if (captures_flash != flash_before + 1) fail("arm before the change to flash mode");

      // Random captures, an arm just after row 0's last coarse shot, which
      // still takes that line, then a ready memory with every channel
      restart_schedule(2, 1, BASE_PERIOD);
      repeat (3) begin
        c = random_cfg(1);
        arm_capture(c);
        wait_idle();
      end
      @(posedge clk iff (shot.fire && shot.phase.coarse && shot.phase.last && shot.phase.row == '0));
      c = random_cfg(1);
      arm_capture(c);
      wait_idle();
      refuse_percent = 0;
      awready_percent = 100;
      wready_percent = 100;
      b_latency_max = 2;
      c = random_cfg(1);
      c.mask = '1;
      arm_capture(c);
      wait_idle();
      refuse_percent = 20;
      awready_percent = 70;
      wready_percent = 70;
      b_latency_max = 6;

      // One channel, so that both streams want its bank in turn, and it is
      // starved in its second row. The overrun still names the channel's
      // row 0 region.
      c = random_cfg(1);
      c.mask = '0;
      c.mask[NUM_CH-1] = 1'b1;
      arm_capture(c);
      wait_idle();
      starve[NUM_CH-1] = 1'b1;
      starve_from = int'(CH_WORDS) + 10;
      c = random_cfg(1);
      c.mask = '0;
      c.mask[NUM_CH-1] = 1'b1;
      arm_capture(c);
      wait_idle();
      starve = '0;
      starve_from = 0;
      if (end_status.err != DMA_OVERRUN || end_status.addr != c.base + 32'(768 * (NUM_CH - 1)))
        fail(
            $sformatf(
            "starved second row ended with ERR %s at 0x%08h", end_status.err.name(), end_status.addr
            ));

      // Back to line mode, with the arm before the change
      flash_before = captures_flash;
      c = random_cfg(1);
      stop_schedule();
      arm_capture(c);
      repeat (30) @(posedge clk);
      start_schedule(2, 2, BASE_PERIOD, 0);
      wait_idle();
      if (captures_flash != flash_before) fail("arm before the change to line mode");
    end

    // Reset in mid-burst, then an arm in the first cycle out of reset. The
    // memory stops taking W beats and then AW, so both valids are held up
    // into the reset.
    c = random_cfg(1);
    c.mask = '1;
    wready_percent = 0;
    arm_capture(c);
    while (wvalid !== 1'b1 && capturing) @(posedge clk);
    awready_percent = 0;
    for (int wait_cycles = 0; wait_cycles < 200; wait_cycles++) begin
      @(posedge clk);
      if (awvalid === 1'b1 && wvalid === 1'b1 && wait_cycles > 2) break;
    end
    if (awvalid !== 1'b1 || wvalid !== 1'b1)
      fail("AWVALID and WVALID not both held before the reset");
    if (!capturing) fail("capture ended before the reset");
    pulse_reset($urandom_range(1, 4));
    awready_percent = 70;
    wready_percent  = 70;
    @(posedge clk iff (u_reset.stage_r[0] === 1'b1 && rst_n !== 1'b1));
    origin = now + 40;
    line_base = line_base + 1000;
    parity_base = 0;
    schedule_on = 1;
    c = random_cfg(1);
    cfg <= c;
    arm <= 1'b1;
    start_capture(c, now + 1);
    @(posedge clk);
    arm <= 1'b0;
    wait_idle();

    repeat (50) @(posedge clk);
    $display("captures: %0d OK (%0d flash), %0d error, %0d overrun (%0d flash)", captures_ok,
             captures_flash, captures_err, captures_overrun, captures_flash_overrun);
    if (captures_ok < 10) fail($sformatf("only %0d clean captures", captures_ok));
    if (captures_err != 2) fail($sformatf("%0d error captures, expected 2", captures_err));
    if (captures_overrun != ((ROWS > 1) ? 3 : 2))
      fail($sformatf("%0d overrun captures", captures_overrun));
    if (ROWS > 1 && (captures_flash < 5 || captures_flash_overrun != 1))
      fail($sformatf(
           "%0d flash captures, %0d flash overruns", captures_flash, captures_flash_overrun));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
