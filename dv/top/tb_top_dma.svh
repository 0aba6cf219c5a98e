// Histogram readout: memory model and tests

localparam int DMA_BEATS = DMA_CH_BYTES / (AXI_DATA_W / 8);
localparam logic [1:0] DMA_RESP_SLVERR = 2'b10;
localparam logic [1:0] DMA_RESP_DECERR = 2'b11;
// Cycles allowed between a reclaim and the end of a capture stopped by it,
// for the spec's "within a few cycles"
localparam int DMA_STOP_SLACK = 8;

clm_tb_axi_mem u_mem (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_cycle  (cycle),
    .i_awvalid(awvalid),
    .o_awready(awready),
    .i_awaddr (awaddr),
    .i_awlen  (awlen),
    .i_awsize (awsize),
    .i_awburst(awburst),
    .i_awcache(awcache),
    .i_awprot (awprot),
    .i_wvalid (wvalid),
    .o_wready (wready),
    .i_wdata  (wdata),
    .i_wstrb  (wstrb),
    .i_wlast  (wlast),
    .o_bvalid (bvalid),
    .i_bready (bready),
    .o_bresp  (bresp)
);

// Capture under test
logic [AXI_ADDR_W-1:0] dma_base = '0;
logic [NUM_CH-1:0] dma_mask = '0;
longint dma_arm_cycle = -1;
bit dma_exact = 1;
bit dma_layout_pending = 0;

// DMA bit of the interrupt model. It is exact for a capture that ends on a
// write response or has no channel, and unknown (dma_irq_unknown) from the
// arm of any other until a DONE read shows that it has ended.
longint dma_irq_from = -1;

function automatic bit dma_irq_sets(longint next_cycle);
  if (next_cycle == dma_irq_from) begin
    dma_irq_unknown = 0;
    return 1;
  end
  return dma_exact && !dma_irq_unknown && u_mem.end_cycle >= 0 &&
    next_cycle == u_mem.end_cycle + 2;
endfunction

// Lines in firing order, with the pulse of the first shot and the fire
// cycle of the last coarse shot. The line about to fire is taken on the
// rising edge, so the shot hook of tb_top can run first or last.
clm_tb_line dma_lines[$];
longint dma_first_pulse[$];
longint dma_coarse_fire[$];
clm_tb_line dma_shot_line;
int dma_shot_index;

always @(posedge clk) begin
  dma_shot_line = sb.drive_q.size() != 0 ? sb.drive_q[0] : null;
  if (dma_shot_line != null) dma_shot_index = dma_shot_line.next_shot;
end

always @(negedge clk) begin
  if (rst_n !== 1'b1) begin
    dma_lines.delete();
    dma_first_pulse.delete();
    dma_coarse_fire.delete();
    dma_irq_unknown = 0;
    dma_unknown_before = 0;
    dma_irq_from = -1;
  end else if (laser_fire === 1'b1 && dma_shot_line != null) begin
    if (dma_shot_index == 0) begin
      dma_lines.push_back(dma_shot_line);
      dma_first_pulse.push_back(8 * cycle + laser_phase);
      dma_coarse_fire.push_back(-1);
    end
    if (dma_shot_index == dma_shot_line.cfg.coarse_shots() - 1 && dma_lines.size() != 0)
      dma_coarse_fire[dma_coarse_fire.size()-1] = cycle;
  end

  // The captured line's mode gives the layout, known once its last coarse
  // shot has fired, which is long before the first burst
  if (rst_n === 1'b1 && dma_layout_pending && u_mem.armed) begin
    int entry;
    entry = dma_line_after(dma_arm_cycle);
    if (entry >= 0) begin
      if (dma_lines[entry].cfg.flash != u_mem.flash) begin
        $display("cycle %0d: capture of line %0d in %s layout", cycle, dma_lines[entry].index,
                 dma_lines[entry].cfg.flash ? "flash-mode" : "line-mode");
        u_mem.set_layout(dma_lines[entry].cfg.flash);
      end
      dma_layout_pending = 0;
    end
  end
end

// Captured line of an arm: the first whose last coarse shot fires after it
function automatic int dma_line_after(longint arm);
  foreach (dma_coarse_fire[i]) if (dma_coarse_fire[i] > arm) return i;
  return -1;
endfunction

// Lines queued whose last coarse shot has not fired yet
function automatic int dma_lines_left();
  dma_lines_left = 0;
  foreach (sb.drive_q[i])
  if (sb.drive_q[i].next_shot < sb.drive_q[i].cfg.coarse_shots()) dma_lines_left++;
endfunction

// Cycle in which the first coarse gate of the line two after the captured
// one opens on a channel
function automatic longint dma_reclaim(int entry, int c);
  if (entry < 0 || entry + 2 >= dma_first_pulse.size()) return -1;
  return (dma_first_pulse[entry+2] + dma_lines[entry+2].cfg.t0[c]) >> 3;
endfunction

// Cycles by which spatial coincidence delays the reclaiming line's gates
// inside the block, from that line's own SP_MODE
function automatic int dma_sp_delay(int entry);
  if (entry < 0 || entry + 2 >= dma_lines.size()) return 0;
  return dma_lines[entry+2].cfg.sp_mode > 0 ? SPATIAL_DELAY : 0;
endfunction

// Cycle in which the readout sees that reclaim, which orders it against an
// error response
localparam int DMA_RECLAIM_SEEN = 8;

function automatic longint dma_reclaim_seen(int entry, int c);
  longint reclaim;
  reclaim = dma_reclaim(entry, c);
  return reclaim < 0 ? -1 : reclaim + DMA_RECLAIM_SEEN + dma_sp_delay(entry);
endfunction

// Region of a channel, or of a pixel p = row * NUM_CH + channel in flash mode
function automatic logic [AXI_ADDR_W-1:0] dma_region(int p);
  return dma_base + AXI_ADDR_W'(DMA_CH_BYTES * p);
endfunction

function automatic int dma_regions(int entry);
  return entry < 0 ? NUM_CH : dma_lines[entry].cfg.records();
endfunction

function automatic logic [AXI_ADDR_W-1:0] dma_random_base();
  logic [AXI_ADDR_W-1:0] page;
  page = AXI_ADDR_W'($urandom) & ~AXI_ADDR_W'('hFFF);
  case ($urandom_range(
      0, 3
  ))
    0: return page - AXI_ADDR_W'(16 * $urandom_range(1, 47));
    1: return -AXI_ADDR_W'(16 * $urandom_range(1, 2000));
    default: return AXI_ADDR_W'($urandom) & ~AXI_ADDR_W'('hF);
  endcase
endfunction

function automatic logic [NUM_CH-1:0] dma_random_mask();
  logic [NUM_CH-1:0] mask;
  case ($urandom_range(
      0, 3
  ))
    0: mask = '1;
    1: mask = NUM_CH'(1) << $urandom_range(0, NUM_CH - 1);
    default: mask = NUM_CH'({$urandom, $urandom});
  endcase
  if (mask == '0) mask[$urandom_range(0, NUM_CH-1)] = 1'b1;
  return mask;
endfunction

// Interrupts compared cycle by cycle, with DMA alone enabled so that o_irq
// shows its timing
task automatic dma_irq_setup();
  irq_check = 1;
  apb.write(clm_tb_reg("IRQ_STATUS", 0), 32'hF);
  apb.write(clm_tb_reg("IRQ_ENABLE", 0), 32'h4);
endtask

// Base, mask and ARM. With at >= 0 the ARM access phase is placed in that cycle.
task automatic dma_arm(logic [AXI_ADDR_W-1:0] base, logic [NUM_CH-1:0] mask, bit exact = 1,
                       longint at = -1);
  apb.write(int'(REG_DMA_BASE), base);
  apb.write(int'(REG_DMA_MASK), 32'(mask));
  dma_base = {base[AXI_ADDR_W-1:DMA_ALIGN_W], DMA_ALIGN_W'(0)};
  dma_mask = mask;
  dma_exact = exact;
  dma_irq_from = -1;
  if (!exact) dma_irq_unknown = 1;
  dma_layout_pending = 0;
  u_mem.expect_capture(dma_base, dma_mask, cfg.flash);

  if (at >= 0) begin
    logic [31:0] data;
    logic err;
    do @(negedge clk); while (cycle < at - 2);
    @(posedge clk);
    apb.transfer(1, int'(REG_DMA_CTRL), 32'h1, 4'hF, data, err, 1);
    if (access_cycle != at)
      sb.fail($sformatf("testbench: ARM placed in cycle %0d, wanted %0d", access_cycle, at));
  end else begin
    apb.write(int'(REG_DMA_CTRL), 32'h1);
  end
  dma_arm_cycle = access_cycle;
  dma_layout_pending = 1;
  if (mask == '0) dma_irq_from = dma_arm_cycle + 3;
  $display("cycle %0d: ARM, base %08h mask %0h", dma_arm_cycle, dma_base, dma_mask);
endtask

// Poll DMA_STATUS until DONE; returns the last read with BUSY and the DONE read
task automatic dma_wait_end(string where, output logic [31:0] status, output longint last_busy,
                            output longint done_read);
  longint when;
  last_busy = -1;
  forever begin
    read_timed(int'(REG_DMA_STATUS), status, when);
    if (status !== 32'h1) break;
    last_busy = when;
    if (cycle > watchdog - 10) break;
  end
  done_read = when;
  if (dma_irq_unknown) dma_irq_from = done_read + 2;
  if (status[0] !== 1'b0 || status[1] !== 1'b1 || status[31:6] !== '0 || status[3:2] !== '0)
    sb.fail($sformatf("%s: DMA_STATUS reads %08h in cycle %0d", where, status, done_read));

  // A capture that ends on a response ends in the cycle after it
  if (dma_exact) begin
    longint end_expected;
    if (dma_mask == '0) end_expected = dma_arm_cycle + 2;
    else if (u_mem.end_cycle >= 0) end_expected = u_mem.end_cycle + 1;
    else end_expected = -1;
    if (end_expected < 0)
      sb.fail($sformatf(
              "%s: DONE read in cycle %0d with %0d of %0d responses given",
              where,
              done_read,
              u_mem.responses,
              u_mem.bursts_expected
              ));
    else if (done_read < end_expected || last_busy >= end_expected)
      sb.fail($sformatf(
              "%s: BUSY read in cycle %0d and DONE in cycle %0d, expected the end in cycle %0d",
              where,
              last_busy,
              done_read,
              end_expected
              ));
  end
  $display("%s: DMA_STATUS %08h, BUSY last read in cycle %0d, DONE read in cycle %0d", where,
           status, last_busy, done_read);
endtask

// One process runs every call, see configure
string dma_image_where;
int dma_image_entry;
bit dma_image_busy = 0;

task automatic dma_check_image(string where, int entry);
  dma_image_where = where;
  dma_image_entry = entry;
  dma_image_busy  = 1;
  wait (!dma_image_busy);
endtask

initial
  forever begin
    wait (dma_image_busy);
    dma_check_image_run(dma_image_where, dma_image_entry);
    dma_image_busy = 0;
  end

task automatic dma_check_image_run(string where, int entry);
  clm_tb_line line;
  int wrong;
  int compared;
  if (entry < 0) begin
    sb.fail($sformatf("%s: no line fired its last coarse shot after the ARM", where));
    return;
  end
  line = dma_lines[entry];
  wrong = 0;
  compared = 0;
  for (int p = 0; p < line.cfg.records(); p++) begin
    if (!dma_mask[p%NUM_CH]) continue;
    for (int w = 0; w < CH_WORDS; w++)
    for (int k = 0; k < WORD_BINS; k++) begin
      logic [AXI_ADDR_W-1:0] addr;
      logic [7:0] expected;
      logic [7:0] seen;
      addr = dma_region(p) + AXI_ADDR_W'(WORD_BINS * w + k);
      expected = line.chist[p][w][BIN_W*k+:BIN_W];
      seen = u_mem.read_byte(addr);
      compared++;
      if (seen !== expected && wrong++ < 4)
        sb.fail($sformatf(
                "%s: line %0d row %0d channel %0d bin %0d at %08h is %02h, model %02h",
                where,
                line.index,
                p / NUM_CH,
                p % NUM_CH,
                WORD_BINS * w + k,
                addr,
                seen,
                expected
                ));
    end
  end
  $display("%s: line %0d captured, %0d bytes compared, %0d wrong", where, line.index, compared,
           wrong);
endtask

// End of a capture without error: status, address, image and interrupt
task automatic dma_finish(string where);
  logic [31:0] status;
  longint last_busy;
  longint done_read;
  dma_wait_end(where, status, last_busy, done_read);
  if (status[5:4] !== 2'(DMA_OK))
    sb.fail($sformatf("%s: ERR %0d, expected OK", where, status[5:4]));
  apb.check(int'(REG_DMA_ADDR), 0);
  u_mem.check_idle(where);
  if (u_mem.responses != u_mem.bursts_expected)
    sb.fail($sformatf(
            "%s: %0d responses taken of %0d bursts", where, u_mem.responses, u_mem.bursts_expected
            ));
  if (dma_mask != '0) dma_check_image(where, dma_line_after(dma_arm_cycle));
  else if (u_mem.offers != 0)
    sb.fail($sformatf("%s: %0d bursts with no channel", where, u_mem.offers));
  dma_irq_clear(where);
endtask

// DMA read back set from the next cycle, then cleared
task automatic dma_irq_clear(string where);
  logic [31:0] data;
  apb.read(clm_tb_reg("IRQ_STATUS", 0), data);
  if (data[2] !== 1'b1) sb.fail($sformatf("%s: IRQ_STATUS %08h without DMA", where, data));
  apb.write(clm_tb_reg("IRQ_STATUS", 0), 32'h4);
endtask

// Burst start covering an address of a channel region, by the cutting rule
function automatic logic [AXI_ADDR_W-1:0] dma_burst_of(int c, logic [AXI_ADDR_W-1:0] addr);
  logic [AXI_ADDR_W-1:0] start;
  int left;
  start = dma_region(c);
  left  = DMA_BEATS;
  while (left > 0) begin
    int beats;
    beats = u_mem.rule_beats(start, left);
    if (addr - start < AXI_ADDR_W'(16 * beats)) return start;
    start += AXI_ADDR_W'(16 * beats);
    left -= beats;
  end
  return '1;
endfunction

// Register fields: base low bits, mask width, ARM reads zero
task automatic dma_registers();
  logic [NUM_CH-1:0] all;
  all = '1;
  apb.check(int'(REG_DMA_BASE), 0);
  apb.check(int'(REG_DMA_MASK), 0);
  apb.check(int'(REG_DMA_STATUS), 0);
  apb.check(int'(REG_DMA_ADDR), 0);
  apb.write(int'(REG_DMA_BASE), 32'hFFFF_FFFF);
  apb.check(int'(REG_DMA_BASE), 32'hFFFF_FFF0);
  apb.write(int'(REG_DMA_MASK), 32'hFFFF_FFFF);
  apb.check(int'(REG_DMA_MASK), 32'(all));
  apb.check(int'(REG_DMA_CTRL), 0);
  apb.write(int'(REG_DMA_BASE), 32'h1234_5678, 4'b0010);
  apb.check(int'(REG_DMA_BASE), 32'hFFFF_56F0);
  apb.write(int'(REG_DMA_MASK), 0);
endtask

// Fire cycle of the next last coarse shot, once the shot before it has fired
task automatic dma_next_coarse_fire(output longint fire);
  fire = -1;
  while (fire < 0 && cycle < watchdog - 10) begin
    @(negedge clk);
    if (cfg.kc >= 2 && u_laser.shot_in_line == cfg.kc - 1 && !u_laser.slot_open)
      fire = u_laser.next_slot + (u_laser.dither_en ? longint'(u_laser.state[7:0] >> 3) : 0);
  end
endtask

task automatic test_dma_capture();
  int done;
  cfg_random_channels();
  cfg.kc = $urandom_range(2, 3);
  cfg.kf = $urandom_range(2, 3);
  cfg.period = $urandom_range(960, 1100);
  scene_returns(2, 10.0, 2.5, 2.0e-3);
  dma_registers();
  dma_irq_setup();
  u_mem.set_ready($urandom_range(50, 100), $urandom_range(50, 100), 1, $urandom_range(1, 24));
  $display("memory: AWREADY %0.0f%%, WREADY %0.0f%%, response after %0d to %0d cycles",
           u_mem.aw_percent, u_mem.w_percent, u_mem.b_min, u_mem.b_max);
  run_lines(8, 0);

  done = 0;
  for (int pass = 0; pass < 4; pass++) begin
    string where;
    where = $sformatf("capture %0d", pass);
    repeat ($urandom_range(0, 2000)) @(posedge clk);
    if (dma_lines_left() < 2) break;
    case (pass)
      // ARM again while busy, with other settings, which must change nothing
      0: begin
        logic [AXI_ADDR_W-1:0] other;
        dma_arm(dma_random_base(), dma_random_mask());
        repeat ($urandom_range(0, 20)) @(posedge clk);
        other = dma_random_base() & ~AXI_ADDR_W'('hF);
        apb.write(int'(REG_DMA_BASE), other);
        apb.write(int'(REG_DMA_MASK), 32'(~dma_mask));
        apb.write(int'(REG_DMA_CTRL), 32'h1);
        apb.check(int'(REG_DMA_BASE), other);
        apb.check(int'(REG_DMA_STATUS), 32'h1);
      end
      // ARM in the cycle of a last coarse shot, or one cycle either side
      1: begin
        longint fire;
        int offset;
        dma_next_coarse_fire(fire);
        offset = $urandom_range(0, 2) - 1;
        dma_arm(dma_random_base(), dma_random_mask(), 1, fire + offset);
        $display("ARM %0d cycles from the fire of a last coarse shot", offset);
      end
      // No channel, then every channel
      2: begin
        dma_arm(dma_random_base(), '0);
        dma_finish("capture with no channel");
        dma_arm(dma_random_base(), '1);
      end
      // ARM in the last cycle of a capture, the cycle of its last response,
      // which must be ignored
      default: begin
        logic [31:0] data;
        logic err;
        longint last;
        dma_arm(dma_random_base(), dma_random_mask());
        u_mem.hold_last_until = watchdog;
        do
        @(negedge clk);
        while (!(u_mem.responses == u_mem.bursts_expected - 1 && u_mem.flight.size() == 1 &&
                 u_mem.flight[0].response_cycle >= 0) && cycle < watchdog - 10);
        last = cycle + 8;
        if (u_mem.flight.size() != 0 && u_mem.flight[0].response_cycle > cycle)
          last = u_mem.flight[0].response_cycle + 8;
        u_mem.hold_last_until = last;
        do @(negedge clk); while (cycle < last - 2);
        @(posedge clk);
        apb.transfer(1, int'(REG_DMA_CTRL), 32'h1, 4'hF, data, err, 1);
        if (access_cycle != last || u_mem.end_cycle != last)
          sb.fail($sformatf(
                  "testbench: ARM in cycle %0d, last response in cycle %0d, wanted both in %0d",
                  access_cycle,
                  u_mem.end_cycle,
                  last
                  ));
        u_mem.hold_last_until = -1;
      end
    endcase
    dma_finish(where);
    done++;
    u_mem.set_ready($urandom_range(50, 100), $urandom_range(50, 100), 1, $urandom_range(1, 24));
  end
  if (done < 3) sb.fail($sformatf("testbench: only %0d captures ran", done));
  wait_idle();
endtask

task automatic test_dma_bandwidth();
  int entry;
  longint reclaim;
  longint finish;
  cfg_random_channels();
  cfg.kc = 1;
  cfg.kf = 1;
  cfg.period = 960;
  scene_returns(2, 10.0, 2.5, 2.0e-3);
  dma_irq_setup();
  u_mem.set_ready(100, 100, 1, 1);
  dma_arm(dma_random_base(), '1);
  run_lines(3, 0);
  dma_finish("capture of every channel");

  // Before any bank is reclaimed
  entry = dma_line_after(dma_arm_cycle);
  while (dma_first_pulse.size() < entry + 3 && cycle < watchdog - 10) @(posedge clk);
  reclaim = -1;
  for (int c = 0; c < NUM_CH; c++)
    if (reclaim < 0 || dma_reclaim(entry, c) < reclaim) reclaim = dma_reclaim(entry, c);
  finish = u_mem.end_cycle + 1;
  $display("MEASURE dma_capture %0d %0d", finish - dma_coarse_fire[entry],
           reclaim - dma_coarse_fire[entry]);
  if (finish >= reclaim)
    sb.fail($sformatf(
            "capture ended in cycle %0d, the first bank was reclaimed in %0d", finish, reclaim));
  wait_idle();

  // Every pixel of every row in flash mode
  if (ROWS == 1) $display("one row: MODE reads 0, so the flash pass runs in line mode");
  flash_channels();
  cfg.kc = 1;
  cfg.kf = 1;
  cfg.period = 960;
  // A settle time of 0 holds no shot, so the slots stay P apart and the
  // banks are reclaimed as early as the period allows
  cfg.row_settle = 0;
  scene_flash(2, 10.0, 2.5, 2.0e-3);
  u_mem.set_ready(100, 100, 1, 1);
  dma_arm(dma_random_base(), '1);
  run_lines(3, 0);
  dma_finish("flash capture of every pixel");

  // Before any of its banks is reclaimed
  entry = dma_line_after(dma_arm_cycle);
  while (dma_first_pulse.size() < entry + 3 && cycle < watchdog - 10) @(posedge clk);
  reclaim = -1;
  for (int c = 0; c < NUM_CH; c++)
    if (reclaim < 0 || dma_reclaim(entry, c) < reclaim) reclaim = dma_reclaim(entry, c);
  finish = u_mem.end_cycle + 1;
  if (ROWS > 1)
    $display("MEASURE dma_flash_capture %0d %0d", finish - dma_coarse_fire[entry],
             reclaim - dma_coarse_fire[entry]);
  else
    $display("line-mode capture in place of flash mode: end %0d, first reclaim %0d",
             finish - dma_coarse_fire[entry], reclaim - dma_coarse_fire[entry]);
  if (!u_mem.flash && ROWS > 1) sb.fail("the flash line was not captured in flash layout");
  if (finish >= reclaim)
    sb.fail($sformatf(
            "flash capture ended in cycle %0d, the first bank was reclaimed in %0d", finish,
            reclaim));
  wait_idle();
  flash_wait_row_zero();
endtask

// Overrun: ERR, a masked channel's base in DMA_ADDR, no burst after the
// reclaim, and the end after the last response or soon after the reclaim
task automatic dma_check_overrun(string where, int entry, logic [31:0] status, longint last_busy,
                                 longint done_read, bit may_finish);
  logic [AXI_ADDR_W-1:0] addr;
  logic [AXI_ADDR_W-1:0] offset;
  int c;
  longint reclaim;
  longint end_first;
  longint end_last;
  int p;
  if (status[5:4] == 2'(DMA_OK) && may_finish) begin
    $display("%s: no overrun, the block held the whole capture", where);
    apb.check(int'(REG_DMA_ADDR), 0);
    dma_check_image(where, entry);
    return;
  end
  if (status[5:4] !== 2'(DMA_OVERRUN)) begin
    sb.fail($sformatf("%s: ERR %0d, expected OVERRUN", where, status[5:4]));
    return;
  end
  apb.read(int'(REG_DMA_ADDR), addr);
  offset = addr - dma_base;
  p = int'(offset / DMA_CH_BYTES);
  c = p % NUM_CH;
  // In flash mode DMA_ADDR is the base of the channel's row 0 region
  if (offset % DMA_CH_BYTES != 0 || p >= NUM_CH || !dma_mask[c]) begin
    sb.fail($sformatf("%s: DMA_ADDR %08h is no masked channel's base", where, addr));
    return;
  end
  if (u_mem.beats_written[p] == DMA_BEATS)
    sb.fail($sformatf("%s: channel %0d lost, but all of its data was written", where, c));
  reclaim = dma_reclaim(entry, c);
  if (reclaim < 0) begin
    sb.fail($sformatf("%s: overrun of channel %0d with no reclaim", where, c));
    return;
  end
  // The block overwrites the bank SP_DELAY cycles later with spatial
  // coincidence on, and the stop moves with it
  reclaim += dma_sp_delay(entry);
  foreach (u_mem.offer_cycles[i])
    if (u_mem.offer_cycles[i] > reclaim + DMA_STOP_SLACK)
      sb.fail($sformatf(
              "%s: burst offered in cycle %0d, channel %0d was reclaimed in cycle %0d",
              where,
              u_mem.offer_cycles[i],
              c,
              reclaim
              ));
  if (u_mem.last_response_cycle > reclaim + DMA_STOP_SLACK) begin
    end_first = u_mem.last_response_cycle + 1;
    end_last  = end_first;
  end else begin
    end_first = reclaim;
    end_last  = reclaim + DMA_STOP_SLACK;
    if (u_mem.last_response_cycle >= end_last) end_last = u_mem.last_response_cycle + 1;
  end
  if (last_busy >= end_last || done_read < end_first)
    sb.fail($sformatf(
            "%s: BUSY read in cycle %0d and DONE in %0d, expected the end in cycles %0d to %0d",
            where,
            last_busy,
            done_read,
            end_first,
            end_last
            ));
  $display("%s: channel %0d lost, reclaimed in cycle %0d with a delay of %0d, %0d of %0d beats written",
           where, c, reclaim, dma_sp_delay(entry), u_mem.beats_written[p], DMA_BEATS);
endtask

task automatic test_dma_overrun();
  cfg_random_channels();
  cfg.kc = 1;
  cfg.kf = $urandom_range(1, 2);
  cfg.period = 960;
  scene_returns(2, 10.0, 2.5, 2.0e-3);
  dma_irq_setup();
  for (int pass = 0; pass < 2; pass++) begin
    string where;
    logic [31:0] status;
    longint last_busy;
    longint done_read;
    int entry;
    real percent;
    where   = pass ? "slow memory" : "stalled memory";
    // Slow enough that less than a burst is taken before the reclaim,
    // because the block may hold a good part of a channel
    percent = 0.05 * NUM_CH;
    if (pass) u_mem.set_ready(percent, percent, 1, 40);
    else u_mem.set_stall(1);
    dma_arm(dma_random_base(), '1, 0);
    run_lines(3, 0);

    // The memory speeds up once every bank of the captured line is gone
    begin
      longint last;
      do begin
        @(posedge clk);
        entry = dma_line_after(dma_arm_cycle);
      end while ((entry < 0 || dma_first_pulse.size() < entry + 3) && cycle < watchdog - 10);
      last = 0;
      for (int c = 0; c < NUM_CH; c++)
      if (dma_reclaim(entry, c) > last) last = dma_reclaim(entry, c);
      while (cycle < last + 64) @(posedge clk);
      u_mem.set_ready(100, 100, 1, 8);
    end

    dma_wait_end(where, status, last_busy, done_read);
    entry = dma_line_after(dma_arm_cycle);
    u_mem.check_idle(where);
    dma_check_overrun(where, entry, status, last_busy, done_read, !pass && NUM_CH <= 2);
    dma_irq_clear(where);
    u_mem.set_ready(100, 100, 1, 4);
    wait_idle();
  end
endtask

task automatic test_dma_error();
  bit decerr_first;
  cfg_random_channels();
  cfg.kc = 2;
  cfg.kf = 2;
  scene_returns(2, 10.0, 2.5, 2.0e-3);
  dma_irq_setup();
  u_mem.set_ready($urandom_range(50, 100), $urandom_range(50, 100), 1, $urandom_range(8, 40));
  run_lines(8, 0);
  decerr_first = $urandom_range(0, 1);
  for (int pass = 0; pass < 3; pass++) begin
    logic [1:0] resp;
    logic [AXI_ADDR_W-1:0] base;
    logic [NUM_CH-1:0] mask;
    logic [AXI_ADDR_W-1:0] error_addr;
    logic [AXI_ADDR_W-1:0] burst;
    logic [31:0] status;
    longint last_busy;
    longint done_read;
    int c;
    string where;
    if (dma_lines_left() < 2) begin
      sb.fail("testbench: no line left for the next capture");
      break;
    end
    base = dma_random_base();
    mask = dma_random_mask();
    if (pass == 2) begin
      u_mem.set_error(2'b00, 0);
      dma_arm(base, mask);
      dma_finish("capture after the errors");
      break;
    end

    resp  = (pass == 0) == decerr_first ? DMA_RESP_DECERR : DMA_RESP_SLVERR;
    where = resp == DMA_RESP_SLVERR ? "SLVERR" : "DECERR";
    do c = $urandom_range(0, NUM_CH - 1); while (!mask[c]);
    error_addr = base + AXI_ADDR_W'(DMA_CH_BYTES * c + $urandom_range(0, DMA_CH_BYTES - 1));
    u_mem.set_error(resp, error_addr);
    dma_arm(base, mask);
    burst = dma_burst_of(c, error_addr);
    dma_wait_end(where, status, last_busy, done_read);
    if (status[5:4] !== (resp == DMA_RESP_SLVERR ? 2'(DMA_SLVERR) : 2'(DMA_DECERR)))
      sb.fail($sformatf("%s: ERR %0d", where, status[5:4]));
    apb.check(int'(REG_DMA_ADDR), burst);
    if (!u_mem.stopped || u_mem.first_error_addr !== burst)
      sb.fail($sformatf(
              "%s: the error went to the burst at %08h, expected %08h",
              where,
              u_mem.first_error_addr,
              burst
              ));
    u_mem.check_idle(where);
    $display("%s at %08h, burst %08h, %0d of %0d bursts issued", where, error_addr, burst,
             u_mem.offers, u_mem.bursts_expected);
    dma_irq_clear(where);
  end
  wait_idle();
endtask

task automatic test_dma_4k();
  cfg_random_channels();
  cfg.kc = 2;
  cfg.kf = 2;
  scene_returns(2, 10.0, 2.5, 2.0e-3);
  dma_irq_setup();
  u_mem.set_ready($urandom_range(60, 100), $urandom_range(60, 100), 1, $urandom_range(1, 16));
  run_lines(4, 0);
  for (int pass = 0; pass < 2; pass++) begin
    logic [AXI_ADDR_W-1:0] page;
    int below;
    string where;
    // Below a 4 KB boundary by a count of beats that is no whole burst
    do below = $urandom_range(1, DMA_BEATS - 1); while (below % DMA_BURST_MAX == 0);
    page  = pass ? '0 : (AXI_ADDR_W'($urandom) & ~AXI_ADDR_W'('hFFF));
    where = pass ? "base below 2^32" : "base below a 4 KB boundary";
    dma_arm(page - AXI_ADDR_W'(16 * below), '1);
    dma_finish(where);
    $display("%s: %0d bursts cut at a 4 KB boundary", where, u_mem.splits);
    if (u_mem.splits == 0) sb.fail($sformatf("%s: no burst was cut", where));
  end
  wait_idle();
endtask

// Reset, then an ARM started in the first cycle after it
task automatic dma_reset_arm(int cycles);
  logic [31:0] data;
  logic err;
  @(posedge clk);
  rst_n <= 1'b0;
  apb.idle();
  sb.on_reset();
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  dma_base  = '0;
  dma_mask  = '0;
  dma_exact = 1;
  u_mem.expect_capture('0, '0);
  apb.transfer(1, int'(REG_DMA_CTRL), 32'h1, 4'hF, data, err, 1);
  dma_arm_cycle = access_cycle;
  dma_irq_from  = dma_arm_cycle + 3;
  if (err !== 1'b0) sb.fail("ARM in the first cycle after reset: PSLVERR");

  // DMA enabled at once, so that o_irq shows the cycle the bit is set
  apb.transfer(1, clm_tb_reg("IRQ_ENABLE", 0), 32'h4, 4'hF, data, err, 1);
  if (access_cycle != dma_arm_cycle + 2)
    sb.fail($sformatf(
            "testbench: IRQ_ENABLE written in cycle %0d after an ARM in %0d",
            access_cycle,
            dma_arm_cycle
            ));
  if (dma_arm_cycle != u_laser.reset_cycle + 3)
    sb.fail($sformatf(
            "ARM in the first cycle after reset completed in cycle %0d, reset ended in %0d",
            dma_arm_cycle,
            u_laser.reset_cycle
            ));
endtask

task automatic test_dma_reset();
  cfg_random_channels();
  cfg.kc = 2;
  cfg.kf = 2;
  scene_returns(2, 10.0, 2.5, 2.0e-3);
  dma_irq_setup();
  u_mem.set_ready(30, 30, 1, 10);
  dma_arm(dma_random_base(), '1);
  run_lines(3, 0);

  // Reset in mid-burst
  do @(negedge clk); while (!u_mem.mid_burst && cycle < watchdog - 10);
  $display("cycle %0d: reset with %0d bursts open", cycle, u_mem.flight.size());
  dma_reset_arm(4);
  dma_finish("ARM in the first cycle after reset");
  apb.check(int'(REG_DMA_BASE), 0);
  apb.check(int'(REG_DMA_MASK), 0);

  // A capture after the reset
  dma_irq_setup();
  u_mem.set_ready($urandom_range(50, 100), $urandom_range(50, 100), 1, 12);
  scene_returns(2, 10.0, 2.5, 2.0e-3);
  dma_arm(dma_random_base(), dma_random_mask());
  run_lines(2, 0);
  dma_finish("capture after reset");
  wait_idle();
endtask

// Rise of o_irq after an arm, with DMA alone enabled
longint dma_irq_rise = -1;
logic   dma_irq_before = 1'b0;
always @(negedge clk) begin
  if (rst_n !== 1'b1) begin
    dma_irq_before = 1'b0;
  end else begin
    if (irq === 1'b1 && dma_irq_before !== 1'b1 && dma_irq_rise < 0) dma_irq_rise = cycle;
    dma_irq_before = irq;
  end
end

// Cycle in which each channel's bank takes the last tap word of a line
`ifndef CLM_TB_PORTS_ONLY
longint dma_complete[NUM_CH][$];
for (genvar c = 0; c < NUM_CH; c++) begin : g_dma_tap
  int words = 0;
  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      words = 0;
      dma_complete[c].delete();
    end else if (u_dut.g_chan[c].u_chan.tap_valid === 1'b1) begin
      words++;
      if (words == CH_WORDS) begin
        dma_complete[c].push_back(cycle);
        words = 0;
      end
    end
  end
end
`endif

// Random draws of a capture
function automatic logic [AXI_ADDR_W-1:0] dma_draw_base(output string kind);
  logic [AXI_ADDR_W-1:0] page;
  page = AXI_ADDR_W'($urandom) & ~AXI_ADDR_W'('hFFF);
  case ($urandom_range(
      0, 5
  ))
    0: begin
      kind = "on a 4 KB boundary";
      return page;
    end
    1: begin
      kind = "just below a 4 KB boundary";
      return page - AXI_ADDR_W'(16 * $urandom_range(1, 15));
    end
    2: begin
      kind = "across a 4 KB boundary";
      return page - AXI_ADDR_W'(16 * $urandom_range(16, DMA_BEATS * NUM_CH));
    end
    3: begin
      kind = "wrapping at 2^32";
      return -AXI_ADDR_W'(16 * $urandom_range(1, DMA_BEATS * NUM_CH));
    end
    4: begin
      kind = "regions ending at 2^32";
      return -AXI_ADDR_W'(DMA_CH_BYTES * NUM_CH);
    end
    default: begin
      kind = "random";
      return AXI_ADDR_W'($urandom) & ~AXI_ADDR_W'('hF);
    end
  endcase
endfunction

function automatic logic [NUM_CH-1:0] dma_draw_mask(output string kind);
  logic [NUM_CH-1:0] mask;
  case ($urandom_range(
      0, 4
  ))
    0: begin
      kind = "every channel";
      mask = '1;
    end
    1: begin
      kind = "one channel";
      mask = NUM_CH'(1) << $urandom_range(0, NUM_CH - 1);
    end
    2: begin
      kind = "sparse";
      mask = '0;
      repeat ($urandom_range(2, 3)) mask[$urandom_range(0, NUM_CH-1)] = 1'b1;
    end
    3: begin
      kind = "top channel";
      mask = '0;
      mask[NUM_CH-1] = 1'b1;
      if ($urandom_range(0, 1)) mask[$urandom_range(0, NUM_CH-1)] = 1'b1;
    end
    default: begin
      kind = "random";
      mask = NUM_CH'({$urandom, $urandom});
    end
  endcase
  if (mask == '0) mask[$urandom_range(0, NUM_CH-1)] = 1'b1;
  return mask;
endfunction

// Memory timing of a capture, with a stall window that starts from the next cycles
function automatic string dma_draw_memory();
  u_mem.stall_from  = -1;
  u_mem.stall_until = -1;
  case ($urandom_range(
      0, 5
  ))
    0: u_mem.set_ready(100, 100, 1, $urandom_range(1, 4));
    1:
    u_mem.set_ready($urandom_range(40, 100), $urandom_range(40, 100), 1, $urandom_range(1, 30));
    2: u_mem.set_ready($urandom_range(10, 40), $urandom_range(10, 40), 1, $urandom_range(1, 60));
    3:
    u_mem.set_ready($urandom_range(50, 100), $urandom_range(50, 100), $urandom_range(1, 100),
                    $urandom_range(100, 300));
    default: begin
      u_mem.set_ready($urandom_range(50, 100), $urandom_range(50, 100), 1, $urandom_range(1, 30));
      u_mem.stall_from  = cycle + $urandom_range(0, 4000);
      u_mem.stall_until = u_mem.stall_from + $urandom_range(200, 6000);
    end
  endcase
  return $sformatf(
      "AWREADY %0.0f%%, WREADY %0.0f%%, response after %0d to %0d cycles, stall %0d to %0d",
      u_mem.aw_percent,
      u_mem.w_percent,
      u_mem.b_min,
      u_mem.b_max,
      u_mem.stall_from,
      u_mem.stall_until
  );
endfunction

// Error response on one burst of the capture just armed, drawn by number
function automatic string dma_draw_error();
  u_mem.set_error(2'b00, 0);
  u_mem.error_number = -1;
  if (u_mem.bursts_expected == 0 || $urandom_range(0, 2) != 0) return "none";
  u_mem.error_resp   = $urandom_range(0, 1) ? DMA_RESP_SLVERR : DMA_RESP_DECERR;
  u_mem.error_number = $urandom_range(0, u_mem.bursts_expected - 1);
  return $sformatf(
      "%s on burst %0d of %0d",
      u_mem.error_resp == DMA_RESP_SLVERR ? "SLVERR" : "DECERR",
      u_mem.error_number,
      u_mem.bursts_expected
  );
endfunction

function automatic void dma_memory_reset_knobs();
  u_mem.set_error(2'b00, 0);
  u_mem.error_number = -1;
  u_mem.stall_from   = -1;
  u_mem.stall_until  = -1;
  u_mem.hold_until   = -1;
  u_mem.accept_limit = -1;
  u_mem.set_ready(100, 100, 1, 4);
endfunction

// Bytes that a capture stopped early did write must be the model's
task automatic dma_check_written(string where, int entry);
  clm_tb_line line;
  int wrong;
  int written;
  if (entry < 0) begin
    sb.fail($sformatf("%s: no line fired its last coarse shot after the ARM", where));
    return;
  end
  line = dma_lines[entry];
  wrong = 0;
  written = 0;
  for (int p = 0; p < line.cfg.records(); p++) begin
    if (!dma_mask[p%NUM_CH]) continue;
    for (int j = 0; j < DMA_CH_BYTES; j++) begin
      logic [AXI_ADDR_W-1:0] addr;
      logic [7:0] expected;
      logic [7:0] seen;
      addr = dma_region(p) + AXI_ADDR_W'(j);
      if (!u_mem.has_byte(addr)) continue;
      written++;
      expected = line.chist[p][j/WORD_BINS][BIN_W*(j%WORD_BINS)+:BIN_W];
      seen = u_mem.read_byte(addr);
      if (seen !== expected && wrong++ < 4)
        sb.fail($sformatf(
                "%s: line %0d row %0d channel %0d bin %0d at %08h is %02h, model %02h",
                where,
                line.index,
                p / NUM_CH,
                p % NUM_CH,
                j,
                addr,
                seen,
                expected
                ));
    end
  end
  $display("%s: line %0d, %0d bytes written before the stop, %0d wrong", where, line.index,
           written, wrong);
endtask

// A masked region whose bank may have been reclaimed before all of it was
// read: reclaimed before its last beat was taken. Returns its reclaim cycle.
function automatic longint dma_maybe_lost(int entry, int p);
  longint reclaim;
  if (!dma_mask[p%NUM_CH] || p >= dma_regions(entry)) return -1;
  reclaim = dma_reclaim_seen(entry, p % NUM_CH);
  if (reclaim < 0) return -1;
  if (u_mem.written_cycle[p] >= 0 && u_mem.written_cycle[p] <= reclaim) return -1;
  return reclaim;
endfunction

// Outcome of a capture against everything the ports show. An error response
// taken no later than the first possible loss decides ERR and DMA_ADDR. A
// possible loss first allows OVERRUN, or the other outcome when the block
// held the channel.
task automatic dma_check_outcome(string where, output int outcome);
  logic [31:0] status;
  logic [31:0] addr;
  longint last_busy;
  longint done_read;
  longint error_cycle;
  longint lost_first;
  int entry;
  bit error_first;
  dma_wait_end(where, status, last_busy, done_read);
  entry = dma_line_after(dma_arm_cycle);
  u_mem.check_idle(where);
  apb.read(int'(REG_DMA_ADDR), addr);
  outcome = int'(status[5:4]);

  error_cycle = u_mem.stopped ? u_mem.error_cycle : -1;
  lost_first = -1;
  for (int p = 0; p < dma_regions(entry); p++) begin
    longint reclaim;
    reclaim = dma_maybe_lost(entry, p);
    if (reclaim >= 0 && (lost_first < 0 || reclaim < lost_first)) lost_first = reclaim;
  end
  error_first = error_cycle >= 0 && (lost_first < 0 || error_cycle <= lost_first);
  $display("%s: ERR %0d, DMA_ADDR %08h, error response in cycle %0d, first possible loss in %0d",
           where, outcome, addr, error_cycle, lost_first);

  // Outcomes allowed
  if (error_first && outcome != int'(u_mem.first_error == DMA_RESP_SLVERR ? DMA_SLVERR : DMA_DECERR))
    sb.fail($sformatf("%s: ERR %0d, the error response came first", where, outcome));
  if (!error_first && lost_first < 0 && error_cycle < 0 && outcome != int'(DMA_OK))
    sb.fail($sformatf("%s: ERR %0d with no fault", where, outcome));
  if (!error_first && lost_first >= 0 && outcome != int'(DMA_OVERRUN) &&
    outcome != (error_cycle >= 0 ? int'(u_mem.first_error == DMA_RESP_SLVERR ? DMA_SLVERR :
                                    DMA_DECERR) : int'(DMA_OK)))
    sb.fail($sformatf("%s: ERR %0d after a possible loss", where, outcome));

  // Each outcome's own checks
  case (outcome)
    int'(DMA_OK): begin
      if (addr !== 0) sb.fail($sformatf("%s: DMA_ADDR %08h after a clean capture", where, addr));
      if (u_mem.responses != u_mem.bursts_expected)
        sb.fail(
            $sformatf(
            "%s: %0d responses taken of %0d bursts", where, u_mem.responses, u_mem.bursts_expected
            ));
      if (u_mem.end_cycle < 0 || done_read <= u_mem.end_cycle || last_busy > u_mem.end_cycle)
        sb.fail($sformatf(
                "%s: BUSY read in cycle %0d and DONE in %0d, last response in %0d",
                where,
                last_busy,
                done_read,
                u_mem.end_cycle
                ));
      if (dma_mask != '0) dma_check_image(where, entry);
    end
    int'(DMA_OVERRUN): begin
      int p;
      dma_check_overrun(where, entry, status, last_busy, done_read, 0);
      p = int'((addr - dma_base) / DMA_CH_BYTES);
      if (p < dma_regions(entry) && (addr - dma_base) % DMA_CH_BYTES == 0) begin
        if (dma_maybe_lost(entry, p) < 0)
          sb.fail($sformatf("%s: region %0d reported lost, but it was written in time", where, p
                  ));
        else if (error_cycle >= 0 && dma_reclaim_seen(entry, p % NUM_CH) >= error_cycle)
          sb.fail($sformatf(
                  "%s: region %0d reclaim seen in cycle %0d, the error response came in %0d",
                  where,
                  p,
                  dma_reclaim_seen(
                      entry, p % NUM_CH
                  ),
                  error_cycle
                  ));
      end
      dma_check_written(where, entry);
    end
    default: begin
      if (addr !== u_mem.first_error_addr)
        sb.fail($sformatf(
                "%s: DMA_ADDR %08h, the first error response was for %08h",
                where,
                addr,
                u_mem.first_error_addr
                ));
      if (u_mem.end_cycle < 0 || done_read <= u_mem.end_cycle || last_busy > u_mem.end_cycle)
        sb.fail($sformatf(
                "%s: BUSY read in cycle %0d and DONE in %0d, last response in %0d",
                where,
                last_busy,
                done_read,
                u_mem.end_cycle
                ));
      dma_check_written(where, entry);
    end
  endcase

  // o_irq rises two cycles after the end
  if (outcome != int'(DMA_OVERRUN) && u_mem.end_cycle >= 0) begin
    if (dma_irq_rise != u_mem.end_cycle + 3)
      sb.fail($sformatf(
              "%s: o_irq rose in cycle %0d, the capture ended in %0d",
              where,
              dma_irq_rise,
              u_mem.end_cycle + 1
              ));
  end else if (dma_irq_rise < last_busy + 3 || dma_irq_rise > done_read + 2) begin
    sb.fail($sformatf(
            "%s: o_irq rose in cycle %0d, BUSY read in %0d and DONE in %0d",
            where,
            dma_irq_rise,
            last_busy,
            done_read
            ));
  end
  dma_irq_clear(where);
endtask

// ARM with the o_irq rise tracked from it
task automatic dma_arm_tracked(logic [AXI_ADDR_W-1:0] base, logic [NUM_CH-1:0] mask,
                               longint at = -1);
  if (irq !== 1'b0) sb.fail("o_irq high before an ARM");
  dma_irq_rise = -1;
  dma_arm(base, mask, 0, at);
endtask

task automatic test_dma_random();
  int captures;
  int outcomes [4];
  outcomes = '{0, 0, 0, 0};
  captures = $urandom_range(3, 4);
  dma_irq_setup();
  for (int pass = 0; pass < captures; pass++) begin
    string where;
    string base_kind;
    string mask_kind;
    string memory;
    string error;
    string arm_kind;
    logic [AXI_ADDR_W-1:0] base;
    logic [NUM_CH-1:0] mask;
    int lines;
    int outcome;
    where = $sformatf("capture %0d", pass);

    // Lines and scene
    cfg_random_channels();
    cfg.kc = $urandom_range(1, 2);
    cfg.kf = $urandom_range(1, 2);
    cfg.period = $urandom_range(960, 1100);
    lines = $urandom_range(3, 4);
    scene_returns($urandom_range(1, ZONES + 1), 4.0 + 16.0 * uniform(), 1.5 + 1.5 * uniform(),
                  1.0e-4 + 4.0e-3 * uniform());

    // Capture
    base   = dma_draw_base(base_kind);
    mask   = dma_draw_mask(mask_kind);
    memory = dma_draw_memory();
    $display("%s: %0d lines of KC %0d KF %0d at P %0d, base %08h (%s), mask %0h (%s)", where,
             lines, cfg.kc, cfg.kf, cfg.period, base, base_kind, mask, mask_kind);
    $display("%s: memory %s", where, memory);

    case ($urandom_range(
        0, 3
    ))
      0: begin
        arm_kind = "before the run";
        dma_arm_tracked(base, mask);
        error = dma_draw_error();
        run_lines(lines, 0);
      end
      1: begin
        int wait_cycles;
        run_lines(lines, 0);
        wait_cycles = $urandom_range(0, (cfg.kc + cfg.kf) * cfg.period);
        arm_kind = $sformatf("%0d cycles into the run", wait_cycles);
        repeat (wait_cycles) @(posedge clk);
        dma_arm_tracked(base, mask);
        error = dma_draw_error();
      end
      2: begin
        longint fire;
        int offset;
        run_lines(lines, 0);
        offset = $urandom_range(0, 2) - 1;
        if (cfg.kc >= 2) begin
          dma_next_coarse_fire(fire);
          arm_kind = $sformatf("%0d cycles from the fire of a last coarse shot", offset);
          dma_arm_tracked(base, mask, fire + offset);
        end else begin
          int first;
          first = dma_coarse_fire.size();
          while (dma_coarse_fire.size() == first && cycle < watchdog - 10) @(posedge clk);
          arm_kind = "just after the fire of a last coarse shot";
          dma_arm_tracked(base, mask);
        end
        error = dma_draw_error();
      end
      default: begin
        int first;
        int wait_cycles;
        run_lines(lines, 0);
        first = dma_coarse_fire.size();
        while ((dma_coarse_fire.size() == first || dma_coarse_fire[first] < 0) &&
             cycle < watchdog - 10)
        @(posedge clk);
        wait_cycles = $urandom_range(0, 700);
        arm_kind = $sformatf("%0d cycles after the fire of a last coarse shot", wait_cycles);
        repeat (wait_cycles) @(posedge clk);
        dma_arm_tracked(base, mask);
        error = dma_draw_error();
      end
    endcase
    $display("%s: ARM %s, error %s", where, arm_kind, error);

    // Base and mask rewritten during the capture, which keeps its own
    if ($urandom_range(0, 2) == 0) begin
      logic [AXI_ADDR_W-1:0] other;
      other = AXI_ADDR_W'($urandom) & ~AXI_ADDR_W'('hF);
      $display("%s: DMA_BASE %08h and DMA_MASK %0h written after the ARM", where, other, ~mask);
      apb.write(int'(REG_DMA_BASE), other);
      apb.write(int'(REG_DMA_MASK), 32'(~mask));
      apb.check(int'(REG_DMA_BASE), other);
    end

    dma_check_outcome(where, outcome);
    outcomes[outcome]++;
    dma_memory_reset_knobs();
    wait_idle();
  end
  $display("outcomes: %0d OK, %0d SLVERR, %0d DECERR, %0d OVERRUN", outcomes[0], outcomes[1],
           outcomes[2], outcomes[3]);
endtask

// Every channel on one time zero, so that all banks are reclaimed in one cycle
function automatic void dma_same_t0(int t0);
  foreach (cfg.t0[c]) cfg.t0[c] = t0;
endfunction

function automatic int dma_lowest(logic [NUM_CH-1:0] mask);
  for (int c = 0; c < NUM_CH; c++) if (mask[c]) return c;
  return -1;
endfunction

// Captured line of the last ARM, once the line two after it has fired
task automatic dma_wait_reclaim(output int entry, output longint reclaim);
  do begin
    @(negedge clk);
    entry = dma_line_after(dma_arm_cycle);
  end while ((entry < 0 || dma_first_pulse.size() < entry + 3) && cycle < watchdog - 10);
  reclaim = dma_reclaim(entry, dma_lowest(dma_mask));
endtask

// The memory takes the first burst only, holds its error response to a
// cycle set against the cycle in which the readout sees the reclaim of every
// bank, and takes the rest once the banks are gone
task automatic test_dma_err_overrun();
  int offsets[$];
  offsets = '{-1, 0, 1};
  offsets.shuffle();
  dma_irq_setup();
  foreach (offsets[pass]) begin
    string where;
    logic [1:0] resp;
    int entry;
    int outcome;
    int offset;
    longint reclaim;
    offset = offsets[pass];
    where = $sformatf("SP_MODE %0d, error response %0d cycles from the reclaim seen", cfg.sp_mode,
                      offset);
    cfg_random_channels();
    cfg.kc = 1;
    cfg.kf = 1;
    cfg.period = 960;
    dma_same_t0($urandom_range(600, 1023));
    scene_returns(2, 10.0, 2.5, 2.0e-3);
    dma_memory_reset_knobs();
    u_mem.set_ready(100, 100, 1, 1);
    u_mem.accept_limit = 1;
    u_mem.hold_until = watchdog;
    resp = $urandom_range(0, 1) ? DMA_RESP_SLVERR : DMA_RESP_DECERR;
    dma_arm_tracked(dma_random_base(), '1);
    u_mem.error_resp   = resp;
    u_mem.error_number = 0;
    $display("%s: T0 %0d on every channel, %s on the first burst", where, cfg.t0[0],
             resp == DMA_RESP_SLVERR ? "SLVERR" : "DECERR");
    run_lines(3, 0);

    dma_wait_reclaim(entry, reclaim);
    reclaim = dma_reclaim_seen(entry, dma_lowest(dma_mask));
    if (u_mem.flight.size() == 0 || u_mem.flight[0].complete_cycle < 0 ||
      cycle >= reclaim + offset - 1)
      sb.fail($sformatf(
              "testbench: first burst not complete in cycle %0d, reclaim in %0d", cycle, reclaim
              ));
    u_mem.hold_until = reclaim + offset;
    while (cycle < reclaim + 32) @(posedge clk);
    u_mem.accept_limit = -1;
    if (u_mem.error_cycle != reclaim + offset)
      sb.fail($sformatf(
              "testbench: error response in cycle %0d, wanted %0d",
              u_mem.error_cycle,
              reclaim + offset
              ));

    dma_check_outcome(where, outcome);
    if (offset > 0 && NUM_CH >= 3 && outcome != int'(DMA_OVERRUN))
      sb.fail($sformatf("%s: ERR %0d, the banks were reclaimed first", where, outcome));
    dma_memory_reset_knobs();
    wait_idle();
  end
endtask

// Several masked channels lost in one cycle, with the memory stalled from
// the ARM until every bank of the captured line has been reclaimed
task automatic test_dma_lost_many();
  dma_irq_setup();
  for (int pass = 0; pass < 2; pass++) begin
    string where;
    logic [NUM_CH-1:0] mask;
    logic [31:0] addr;
    int entry;
    int outcome;
    longint reclaim;
    mask = '1;
    if (pass == 1 && NUM_CH > 3) begin
      mask = '0;
      while ($countones(mask) < 3) mask[$urandom_range(0, NUM_CH-1)] = 1'b1;
    end
    where = $sformatf("stalled memory, mask %0h", mask);
    cfg_random_channels();
    cfg.kc = 1;
    cfg.kf = $urandom_range(1, 2);
    cfg.period = 960;
    dma_same_t0($urandom_range(0, 1023));
    scene_returns(2, 10.0, 2.5, 2.0e-3);
    dma_memory_reset_knobs();
    u_mem.set_stall(1);
    dma_arm_tracked(dma_random_base(), mask);
    run_lines(3, 0);

    dma_wait_reclaim(entry, reclaim);
    while (cycle < reclaim + 64) @(posedge clk);
    u_mem.set_ready(100, 100, 1, 8);
    dma_check_outcome(where, outcome);
    if ($countones(mask) >= 3 && outcome != int'(DMA_OVERRUN))
      sb.fail($sformatf("%s: ERR %0d, expected OVERRUN", where, outcome));
    apb.read(int'(REG_DMA_ADDR), addr);
    $display("%s: T0 %0d on every channel, DMA_ADDR %08h, channel %0d, lowest masked %0d", where,
             cfg.t0[0], addr, int'((addr - dma_base) / DMA_CH_BYTES), dma_lowest(mask));
    dma_memory_reset_knobs();
    wait_idle();
  end
endtask

// Last gate end of a line's first shot on a channel
function automatic longint dma_gate_end(int entry, int c);
  return (dma_first_pulse[entry] + dma_lines[entry].cfg.t0[c] + GATE_BINS - 1) >> 3;
endfunction

// ARM in the cycle a masked channel's bank completes, or one cycle either
// side. The bank completes long after the line's last coarse shot, so the
// next line is captured in every case.
task automatic test_dma_arm_complete();
`ifdef CLM_TB_PORTS_ONLY
  sb.fail("top_dma_arm_complete needs the verification access points");
`else
  int offsets[$];
  int c;
  int first;
  int done_before;
  longint delay;
  offsets = '{-1, 0, 1};
  offsets.shuffle();
  cfg_random_channels();
  cfg.kc = 1;
  cfg.kf = 1;
  cfg.period = $urandom_range(960, 1100);

  // Without dither the gate ends of a channel keep one sub-phase, and so
  // the bank completes the same number of cycles after each.
  cfg.dither_en = 0;
  scene_returns(2, 10.0, 2.5, 2.0e-3);
  dma_irq_setup();
  dma_memory_reset_knobs();
  c = $urandom_range(0, NUM_CH - 1);
  first = dma_first_pulse.size();
  done_before = dma_complete[c].size();
  run_lines(7, 0);

  // Completion after the gate end, learnt from the first line
  while (dma_complete[c].size() == done_before && cycle < watchdog - 10) @(posedge clk);
  delay = dma_complete[c][done_before] - dma_gate_end(first, c);
  $display("channel %0d: bank complete %0d cycles after its last coarse gate", c, delay);

  foreach (offsets[pass]) begin
    string where;
    int line;
    int entry;
    longint target;
    logic [NUM_CH-1:0] mask;
    line = first + 1 + 2 * pass;
    where = $sformatf(
        "ARM %0d cycles from the completion of channel %0d, line %0d",
        offsets[pass],
        c,
        line - first
    );
    while (dma_first_pulse.size() <= line && cycle < watchdog - 10) @(posedge clk);
    target = dma_gate_end(line, c) + delay + offsets[pass];
    if (target < cycle + 16)
      sb.fail($sformatf("testbench: %s: cycle %0d has passed", where, target));
    mask = dma_random_mask();
    mask[c] = 1'b1;
    dma_arm(dma_random_base(), mask, 1, target);
    dma_finish(where);
    entry = dma_line_after(dma_arm_cycle);
    if (entry != line + 1)
      sb.fail($sformatf("testbench: %s: line %0d captured", where, entry - first));
    if (dma_complete[c].size() <= done_before + line - first ||
      dma_complete[c][done_before+line-first] != target - offsets[pass])
      sb.fail(
          $sformatf(
          "testbench: %s: the bank did not complete in cycle %0d", where, target - offsets[pass]
          ));
  end
  wait_idle();
`endif
endtask

// Reset while a burst is on the bus, with random memory timing, and a
// random capture after it
task automatic test_dma_reset_burst();
  for (int pass = 0; pass < 2; pass++) begin
    string where;
    string base_kind;
    string mask_kind;
    string memory;
    string error;
    logic [AXI_ADDR_W-1:0] base;
    logic [NUM_CH-1:0] mask;
    int cut;
    int outcome;
    where = $sformatf("reset %0d", pass);
    cfg_random_channels();
    cfg.kc = $urandom_range(1, 2);
    cfg.kf = $urandom_range(1, 2);
    cfg.period = $urandom_range(960, 1100);
    scene_returns(2, 10.0, 2.5, 2.0e-3);
    dma_irq_setup();
    dma_memory_reset_knobs();
    u_mem.set_ready($urandom_range(20, 100), $urandom_range(20, 100), 1, $urandom_range(1, 60));
    base = dma_draw_base(base_kind);
    mask = dma_draw_mask(mask_kind);
    dma_arm_tracked(base, mask);
    cut = $urandom_range(1, u_mem.bursts_expected);
    $display(
        "%s: base %08h (%s), mask %0h (%s), AWREADY %0.0f%% WREADY %0.0f%%, response after %0d to %0d cycles, cut in burst %0d",
        where, base, base_kind, mask, mask_kind, u_mem.aw_percent, u_mem.w_percent, u_mem.b_min,
        u_mem.b_max, cut);
    run_lines(3, 0);

    // Cut in mid-burst
    do @(negedge clk); while (!(u_mem.mid_burst && u_mem.offers >= cut) && cycle < watchdog - 10);
    $display("cycle %0d: reset with %0d bursts open, %0d responses taken", cycle,
             u_mem.flight.size(), u_mem.responses);
    // A reset shorter than four cycles is left out, because the testbench
    // observes the channels' access points before the staged reset reaches them.
    hold_reset($urandom_range(4, 8));
    dma_base = '0;
    dma_mask = '0;
    apb.check(int'(REG_DMA_STATUS), 0);
    apb.check(int'(REG_DMA_ADDR), 0);
    apb.check(int'(REG_DMA_BASE), 0);
    apb.check(int'(REG_DMA_MASK), 0);
    apb.check(clm_tb_reg("IRQ_STATUS", 0), 0);

    // A capture after the reset, under new random timing
    cfg_random_channels();
    cfg.kc = $urandom_range(1, 2);
    cfg.kf = $urandom_range(1, 2);
    cfg.period = $urandom_range(960, 1100);
    scene_returns(2, 10.0, 2.5, 2.0e-3);
    dma_irq_setup();
    base   = dma_draw_base(base_kind);
    mask   = dma_draw_mask(mask_kind);
    memory = dma_draw_memory();
    dma_arm_tracked(base, mask);
    error = dma_draw_error();
    $display("%s: then base %08h (%s), mask %0h (%s), memory %s, error %s", where, base,
             base_kind, mask, mask_kind, memory, error);
    run_lines(3, 0);
    dma_check_outcome($sformatf("capture after %s", where), outcome);
    dma_memory_reset_knobs();
    wait_idle();
  end
endtask
