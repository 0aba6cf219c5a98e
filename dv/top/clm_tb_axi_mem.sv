// AXI4 write slave with a sparse byte memory and the readout's protocol checks
module clm_tb_axi_mem
  import clm_pkg::*;
  import clm_tb_sb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  longint                    i_cycle,
    input  logic                      i_awvalid,
    output logic                      o_awready,
    input  logic   [  AXI_ADDR_W-1:0] i_awaddr,
    input  logic   [             7:0] i_awlen,
    input  logic   [             2:0] i_awsize,
    input  logic   [             1:0] i_awburst,
    input  logic   [             3:0] i_awcache,
    input  logic   [             2:0] i_awprot,
    input  logic                      i_wvalid,
    output logic                      o_wready,
    input  logic   [  AXI_DATA_W-1:0] i_wdata,
    input  logic   [AXI_DATA_W/8-1:0] i_wstrb,
    input  logic                      i_wlast,
    output logic                      o_bvalid,
    input  logic                      i_bready,
    output logic   [             1:0] o_bresp
);
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int CH_BEATS = DMA_CH_BYTES / BEAT_BYTES;
  localparam int PAGE_BYTES = 4096;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  class clm_tb_burst;
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
    // Region of the burst: a channel in line mode, a pixel in flash mode
    int channel;
    int number;
    logic [1:0] resp;
    bit accepted = 0;
    int received = 0;
    longint complete_cycle = -1;
    longint response_cycle = -1;
  endclass

  // Knobs
  real aw_percent = 100.0;
  real w_percent = 100.0;
  int b_min = 1;
  int b_max = 1;
  bit stalled = 0;
  logic [1:0] error_resp = RESP_OKAY;
  logic [AXI_ADDR_W-1:0] error_addr = '0;
  longint hold_last_until = -1;
  // Stall window, responses held back to a cycle, error by burst number,
  // and a limit on the bursts taken (AW and W) in a capture
  longint stall_from = -1;
  longint stall_until = -1;
  longint hold_until = -1;
  int error_number = -1;
  int accept_limit = -1;

  logic [7:0] mem[bit [AXI_ADDR_W-1:0]];

  // Expected capture, from the arm. A flash-mode capture has a region per
  // pixel, p = row * NUM_CH + channel, and its layout may be set again
  // once the captured line is known.
  bit armed = 0;
  bit flash = 0;
  logic [AXI_ADDR_W-1:0] base = '0;
  logic [NUM_CH-1:0] mask = '0;
  int bursts_expected = 0;
  logic [AXI_ADDR_W-1:0] next_addr[PIXELS];
  int beats_left[PIXELS];
  int beats_written[PIXELS];
  bit started[PIXELS];
  longint written_cycle[PIXELS];
  int accepted = 0;

  // Capture results
  int offers = 0;
  int responses = 0;
  int splits = 0;
  longint offer_cycles[$];
  longint last_response_cycle = -1;
  longint end_cycle = -1;
  bit stopped = 0;
  longint error_cycle = -1;
  logic [1:0] first_error = RESP_OKAY;
  logic [AXI_ADDR_W-1:0] first_error_addr = '0;

  // Bursts offered and not yet answered, in order
  clm_tb_burst flight[$];
  clm_tb_burst aw_waiting;
  int w_index = 0;
  int outstanding = 0;
  int max_outstanding = 0;
  bit mid_burst = 0;

  // Handshake state of the previous cycle
  bit aw_held = 0;
  logic [AXI_ADDR_W-1:0] held_awaddr;
  logic [7:0] held_awlen;
  logic [2:0] held_awsize;
  logic [1:0] held_awburst;
  logic [3:0] held_awcache;
  logic [2:0] held_awprot;
  bit w_held = 0;
  bit response_taken = 0;
  logic [AXI_DATA_W-1:0] held_wdata;
  logic [AXI_DATA_W/8-1:0] held_wstrb;
  logic held_wlast;

  bit in_reset = 1;
  longint release_cycle = -1;

  function void fail(string text);
    sb.fail($sformatf("memory, cycle %0d: %s", i_cycle, text));
  endfunction

  function void set_ready(real aw, real w, int latency_min, int latency_max);
    aw_percent = aw;
    w_percent = w;
    b_min = latency_min < 1 ? 1 : latency_min;
    b_max = latency_max < b_min ? b_min : latency_max;
    stalled = 0;
  endfunction

  function void set_stall(bit stall);
    stalled = stall;
  endfunction

  function void set_error(logic [1:0] resp, logic [AXI_ADDR_W-1:0] addr);
    error_resp = resp;
    error_addr = addr;
  endfunction

  function logic [7:0] read_byte(logic [AXI_ADDR_W-1:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'hxx;
  endfunction

  function bit has_byte(logic [AXI_ADDR_W-1:0] addr);
    return mem.exists(addr);
  endfunction

  // Beats of the next burst of a region, by the cutting rule
  function int rule_beats(logic [AXI_ADDR_W-1:0] addr, int left);
    int to_page;
    to_page = (PAGE_BYTES - int'(addr % PAGE_BYTES)) / BEAT_BYTES;
    rule_beats = DMA_BURST_MAX;
    if (left < rule_beats) rule_beats = left;
    if (to_page < rule_beats) rule_beats = to_page;
  endfunction

  function int regions();
    return flash ? PIXELS : NUM_CH;
  endfunction

  function bit region_masked(int p);
    return p < regions() && mask[p%NUM_CH];
  endfunction

  function void set_layout(bit capture_flash);
    if (offers != 0)
      fail($sformatf("layout set to flash %0b after %0d bursts", capture_flash, offers));
    flash = capture_flash;
    bursts_expected = 0;
    for (int p = 0; p < PIXELS; p++) begin
      logic [AXI_ADDR_W-1:0] addr;
      int left;
      next_addr[p] = base + AXI_ADDR_W'(DMA_CH_BYTES * p);
      beats_left[p] = region_masked(p) ? CH_BEATS : 0;
      beats_written[p] = 0;
      written_cycle[p] = -1;
      started[p] = 0;
      addr = next_addr[p];
      left = beats_left[p];
      while (left > 0) begin
        int beats;
        beats = rule_beats(addr, left);
        addr += AXI_ADDR_W'(BEAT_BYTES * beats);
        left -= beats;
        bursts_expected++;
      end
    end
  endfunction

  function void expect_capture(logic [AXI_ADDR_W-1:0] capture_base, logic [NUM_CH-1:0] capture_mask,
                               bit capture_flash = 0);
    armed  = 1;
    base   = capture_base;
    mask   = capture_mask;
    offers = 0;
    set_layout(capture_flash);
    accepted = 0;
    responses = 0;
    splits = 0;
    offer_cycles.delete();
    last_response_cycle = -1;
    end_cycle = -1;
    stopped = 0;
    error_cycle = -1;
    first_error = RESP_OKAY;
    first_error_addr = '0;
    mem.delete();
  endfunction

  function bit in_region(logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_ADDR_W-1:0] offset;
    offset = addr - base;
    if (!armed || offset >= AXI_ADDR_W'(DMA_CH_BYTES * regions())) return 0;
    return region_masked(int'(offset / DMA_CH_BYTES));
  endfunction

  function bit idle();
    return flight.size() == 0 && !aw_held && !w_held;
  endfunction

  // Everything offered has been answered
  function void check_idle(string where);
    if (flight.size() != 0 || aw_held || w_held)
      fail($sformatf(
           "%s: %0d bursts still open (AW waiting %0b, W waiting %0b)",
           where,
           flight.size(),
           aw_held,
           w_held
           ));
  endfunction

  // A new write address, against the transfer rules and the cutting rule
  function void check_offer(clm_tb_burst burst);
    int channel;
    int expected;
    int busy;
    if (i_awsize !== 3'd4 || i_awburst !== 2'd1 || i_awcache !== 4'd0 || i_awprot !== 3'd0)
      fail($sformatf(
           "AW %08h: AWSIZE %0d AWBURST %0d AWCACHE %0d AWPROT %0d",
           i_awaddr,
           i_awsize,
           i_awburst,
           i_awcache,
           i_awprot
           ));
    if (i_awaddr[DMA_ALIGN_W-1:0] !== '0) fail($sformatf("AW %08h not 16-byte aligned", i_awaddr));
    if (int'(i_awaddr % PAGE_BYTES) + BEAT_BYTES * burst.beats > PAGE_BYTES)
      fail($sformatf("AW %08h with %0d beats crosses a 4 KB boundary", i_awaddr, burst.beats));
    if (stopped && i_cycle > error_cycle)
      fail($sformatf("AW %08h issued after the error response", i_awaddr));
    if (!armed) begin
      fail($sformatf("AW %08h with no capture armed", i_awaddr));
      return;
    end

    channel = -1;
    for (int p = 0; p < regions(); p++)
    if (region_masked(p) && beats_left[p] > 0 && next_addr[p] == i_awaddr) channel = p;
    if (channel < 0) begin
      fail($sformatf(
           "AW %08h len %0d is not the next burst of any masked %s (base %08h mask %0h)",
           i_awaddr,
           i_awlen,
           flash ? "pixel" : "channel",
           base,
           mask
           ));
      return;
    end
    burst.channel = channel;
    expected = rule_beats(i_awaddr, beats_left[channel]);
    if (burst.beats != expected)
      fail($sformatf(
           "channel %0d: AW %08h has %0d beats, the cutting rule gives %0d",
           channel,
           i_awaddr,
           burst.beats,
           expected
           ));
    if (expected < DMA_BURST_MAX && expected < beats_left[channel]) splits++;

    // Channels start in order, two at a time. The two of a pair may start
    // either way round, so one lower channel may still be waiting. The
    // order of the pixels of a flash-mode capture is not specified, and
    // there at most two pixels may be in progress.
    if (!flash && !started[channel]) begin
      int waiting;
      waiting = 0;
      for (int c = 0; c < channel; c++) if (mask[c] && !started[c]) waiting++;
      for (int c = channel - 1; c >= 0 && waiting == 1; c--)
      if (mask[c]) begin
        if (started[c]) waiting = 2;
        break;
      end
      if (waiting > 1) fail($sformatf("channel %0d started before lower masked channels", channel));
    end
    started[channel] = 1;
    next_addr[channel] += AXI_ADDR_W'(BEAT_BYTES * expected);
    beats_left[channel] -= expected;
    busy = 0;
    for (int p = 0; p < regions(); p++) if (started[p] && beats_left[p] > 0) busy++;
    if (busy > 2) fail($sformatf("region %0d makes %0d regions in progress", channel, busy));
  endfunction

  function void take_beat(clm_tb_burst burst);
    logic [AXI_ADDR_W-1:0] addr;
    bit last;
    addr = burst.addr + AXI_ADDR_W'(BEAT_BYTES * burst.received);
    last = burst.received == burst.beats - 1;
    if (i_wstrb !== '1) fail($sformatf("beat at %08h: WSTRB %04h", addr, i_wstrb));
    if (i_wlast !== last)
      fail($sformatf(
           "beat %0d of the %0d-beat burst at %08h: WLAST %b",
           burst.received,
           burst.beats,
           burst.addr,
           i_wlast
           ));
    if (!in_region(addr)) fail($sformatf("beat written at %08h, outside the masked regions", addr));
    if (burst.resp == RESP_OKAY)
      for (int k = 0; k < BEAT_BYTES; k++) mem[addr+AXI_ADDR_W'(k)] = i_wdata[8*k+:8];
    if (burst.channel >= 0) begin
      beats_written[burst.channel]++;
      if (beats_written[burst.channel] == CH_BEATS) written_cycle[burst.channel] = i_cycle;
    end
    burst.received++;
    if (burst.received == burst.beats) w_index++;
    mid_burst = burst.received != burst.beats;
  endfunction

  function void take_response(clm_tb_burst burst);
    void'(flight.pop_front());
    w_index--;
    outstanding--;
    responses++;
    last_response_cycle = i_cycle;
    if (burst.resp != RESP_OKAY && !stopped) begin
      stopped = 1;
      error_cycle = i_cycle;
      first_error = burst.resp;
      first_error_addr = burst.addr;
    end
  endfunction

  function bit stall_now();
    return stalled || (i_cycle >= stall_from && i_cycle < stall_until);
  endfunction

  function bit below_limit(int number);
    return accept_limit < 0 || number < accept_limit;
  endfunction

  function bit chance(real percent);
    return $urandom_range(0, 99_999) < int'(percent * 1000.0);
  endfunction

  always @(negedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      // A burst cut by reset is dropped without a response
      o_awready = 1'b0;
      o_wready  = 1'b0;
      o_bvalid  = 1'b0;
      o_bresp   = RESP_OKAY;
      flight.delete();
      aw_waiting = null;
      w_index = 0;
      outstanding = 0;
      mid_burst = 0;
      aw_held = 0;
      w_held = 0;
      response_taken = 0;
      armed = 0;
      in_reset = 1;
    end else begin
      clm_tb_burst target;
      if (in_reset) release_cycle = i_cycle;
      in_reset = 0;

      if (i_cycle >= release_cycle + 3 && i_bready !== 1'b1)
        fail($sformatf("BREADY %b out of reset", i_bready));

      // Write response, in order, held until taken. It goes first, so that a
      // response and an address in the same cycle leave the count unchanged.
      if (response_taken) o_bvalid = 1'b0;
      response_taken = 0;
      if (!o_bvalid && !stall_now() && flight.size() != 0 && flight[0].complete_cycle >= 0) begin
        if (flight[0].response_cycle < 0)
          flight[0].response_cycle = flight[0].complete_cycle + $urandom_range(b_min, b_max);
        // The last response of a capture can be held to a chosen cycle
        if (i_cycle >= flight[0].response_cycle &&
            (stopped || responses != bursts_expected - 1 || i_cycle >= hold_last_until) &&
            i_cycle >= hold_until) begin
          o_bvalid = 1'b1;
          o_bresp  = flight[0].resp;
        end
      end
      if (o_bvalid && i_bready === 1'b1) begin
        take_response(flight[0]);
        response_taken = 1;
      end

      // Write address
      o_awready = !stall_now() && below_limit(accepted) && chance(aw_percent);
      if (i_awvalid === 1'b1) begin
        if (aw_held) begin
          if (i_awaddr !== held_awaddr || i_awlen !== held_awlen || i_awsize !== held_awsize ||
              i_awburst !== held_awburst || i_awcache !== held_awcache || i_awprot !== held_awprot)
            fail($sformatf("AW payload changed while waiting (%08h to %08h)", held_awaddr, i_awaddr
                 ));
        end else begin
          clm_tb_burst burst;
          burst = new();
          burst.addr = i_awaddr;
          burst.beats = int'(i_awlen) + 1;
          burst.channel = -1;
          burst.number = offers;
          check_offer(burst);
          burst.resp = RESP_OKAY;
          if (error_resp != RESP_OKAY && (error_number >= 0 ? burst.number == error_number :
              error_addr - burst.addr < AXI_ADDR_W'(BEAT_BYTES * burst.beats)))
            burst.resp = error_resp;
          flight.push_back(burst);
          aw_waiting = burst;
          offers++;
          offer_cycles.push_back(i_cycle);
        end
        if (o_awready) begin
          aw_waiting.accepted = 1;
          accepted++;
          if (aw_waiting.received == aw_waiting.beats) aw_waiting.complete_cycle = i_cycle;
          aw_waiting = null;
          aw_held = 0;
          outstanding++;
          if (outstanding > max_outstanding) max_outstanding = outstanding;
          if (outstanding > DMA_OUTSTANDING)
            fail($sformatf("%0d bursts outstanding, at most %0d", outstanding, DMA_OUTSTANDING));
        end else begin
          aw_held = 1;
          held_awaddr = i_awaddr;
          held_awlen = i_awlen;
          held_awsize = i_awsize;
          held_awburst = i_awburst;
          held_awcache = i_awcache;
          held_awprot = i_awprot;
        end
      end else begin
        if (i_awvalid !== 1'b0) fail($sformatf("AWVALID is %b", i_awvalid));
        else if (aw_held) fail("AWVALID fell before the address was taken");
        aw_held = 0;
      end

      // Write data, taken only once its burst has been offered
      target   = w_index < flight.size() ? flight[w_index] : null;
      o_wready = !stall_now() && target != null && below_limit(target.number) && chance(w_percent);
      if (i_wvalid === 1'b1) begin
        if (w_held && (i_wdata !== held_wdata || i_wstrb !== held_wstrb || i_wlast !== held_wlast))
          fail("W payload changed while waiting");
        if (target == null) fail("W beat offered before the AW of its burst");
        if (o_wready) begin
          take_beat(target);
          if (target.received == target.beats && target.accepted) target.complete_cycle = i_cycle;
          w_held = 0;
        end else begin
          w_held = 1;
          held_wdata = i_wdata;
          held_wstrb = i_wstrb;
          held_wlast = i_wlast;
        end
      end else begin
        if (i_wvalid !== 1'b0) fail($sformatf("WVALID is %b", i_wvalid));
        else if (w_held) fail("WVALID fell before the beat was taken");
        w_held = 0;
      end

      // The capture ends on this response
      if (response_taken && ((!stopped && responses == bursts_expected) ||
                             (stopped && flight.size() == 0)))
        end_cycle = i_cycle;
    end
  end
endmodule
