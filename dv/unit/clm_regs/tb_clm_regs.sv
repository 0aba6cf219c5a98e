// Register file testbench with its own field model
module tb_clm_regs;
  import clm_pkg::*;

  import "DPI-C" function int clm_off_id();
  import "DPI-C" function int clm_off_build();
  import "DPI-C" function int clm_off_ctrl();
  import "DPI-C" function int clm_off_status();
  import "DPI-C" function int clm_off_irq_status();
  import "DPI-C" function int clm_off_irq_enable();
  import "DPI-C" function int clm_off_line();
  import "DPI-C" function int clm_off_period();
  import "DPI-C" function int clm_off_line_count();
  import "DPI-C" function int clm_off_dither();
  import "DPI-C" function int clm_off_coinc();
  import "DPI-C" function int clm_off_blank();
  import "DPI-C" function int clm_off_peak();
  import "DPI-C" function int clm_off_walk(input int i);
  import "DPI-C" function int clm_walk_entries();
  import "DPI-C" function int clm_off_ch_mask(input int c);
  import "DPI-C" function int clm_off_ch_t0(input int c);
  import "DPI-C" function int clm_off_ch_cal(input int c);
  import "DPI-C" function int clm_off_ch_singles(input int c);
  import "DPI-C" function int clm_off_ch_accepts(input int c);
  import "DPI-C" function int clm_ch_stride();
  import "DPI-C" function int unsigned clm_id_value();
  import "DPI-C" function int clm_build_num_ch_shift();
  import "DPI-C" function int clm_build_spads_shift();
  import "DPI-C" function int clm_build_win_max_shift();
  import "DPI-C" function int clm_build_zones_shift();
  import "DPI-C" function int unsigned clm_ctrl_en();
  import "DPI-C" function int unsigned clm_ctrl_update();
  import "DPI-C" function int unsigned clm_ctrl_cnt_clr();
  import "DPI-C" function int unsigned clm_status_busy();
  import "DPI-C" function int unsigned clm_status_upd_pending();
  import "DPI-C" function int clm_status_lines_shift();
  import "DPI-C" function int unsigned clm_irq_line();
  import "DPI-C" function int unsigned clm_irq_done();
  import "DPI-C" function int clm_line_kc_shift();
  import "DPI-C" function int clm_line_kf_shift();
  import "DPI-C" function int clm_dither_seed_shift();
  import "DPI-C" function int unsigned clm_dither_en();
  import "DPI-C" function int clm_coinc_n_shift();
  import "DPI-C" function int clm_coinc_window_shift();
  import "DPI-C" function int clm_coinc_holdoff_shift();
  import "DPI-C" function int clm_peak_boxcar_shift();
  import "DPI-C" function int clm_peak_cfar_k_shift();
  import "DPI-C" function int clm_peak_min_sep_shift();

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_FIELDS = 160;

  // Clock and reset distribution as in the top level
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

  // DUT
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic    [  APB_ADDR_W-1:0]       paddr;
  logic    [  APB_DATA_W-1:0]       pwdata;
  logic    [APB_DATA_W/8-1:0]       pstrb;
  logic    [  APB_DATA_W-1:0]       prdata;
  logic                             pready;
  logic                             pslverr;
  logic                             apply;
  logic                             upd_pending;
  logic                             enable;
  logic                             enable_clr;
  logic                             busy;
  logic    [       IRQ_W-1:0]       irq_event;
  logic                             irq;
  cfg_t                             cfg;
  walk_t                            walk;
  ch_cfg_t [      NUM_CH-1:0]       ch_cfg;
  logic                             cnt_clr;
  logic    [      NUM_CH-1:0][31:0] singles;
  logic    [      NUM_CH-1:0][31:0] accepts;

  clm_regs u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_port_rst_n (port_rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .i_apply      (apply),
      .o_upd_pending(upd_pending),
      .o_enable     (enable),
      .i_enable_clr (enable_clr),
      .i_busy       (busy),
      .i_irq_event  (irq_event),
      .o_irq        (irq),
      .o_cfg        (cfg),
      .o_walk       (walk),
      .o_ch_cfg     (ch_cfg),
      .o_cnt_clr    (cnt_clr),
      .i_singles    (singles),
      .i_accepts    (accepts)
  );

  // Watchdog
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle);
    end
  end

  int errors = 0;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  // Field model, written from the register tables of the interface
  typedef struct {
    string name;
    int offset;
    int shift;
    int width;
    longint low;
    longint high;
    longint reset;
    longint staged;
    longint active;
  } field_t;

  field_t fields[MAX_FIELDS];
  int num_fields = 0;
  int first_walk;
  int first_ch;

  function automatic void add_field(string name, int offset, int shift, int width, longint low,
                                    longint high, longint reset);
    fields[num_fields] = '{name, offset, shift, width, low, high, reset, reset, reset};
    num_fields++;
  endfunction

  function automatic int shift_of(int unsigned mask);
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (mask[bit_index]) return bit_index;
    end
    return -1;
  endfunction

  function automatic void build_fields();
    add_field("KC", clm_off_line(), clm_line_kc_shift(), 8, 1, 255, 8);
    add_field("KF", clm_off_line(), clm_line_kf_shift(), 8, 1, 255, 32);
    add_field("P", clm_off_period(), 0, 16, 960, 65535, 960);
    add_field("LINE_COUNT", clm_off_line_count(), 0, 16, 0, 65535, 0);
    add_field("SEED", clm_off_dither(), clm_dither_seed_shift(), 16, 1, 65535, 'hACE1);
    add_field("DITHER_EN", clm_off_dither(), shift_of(clm_dither_en()), 1, 0, 1, 0);
    add_field("N", clm_off_coinc(), clm_coinc_n_shift(), 5, 1, SPADS, 2);
    add_field("WINDOW", clm_off_coinc(), clm_coinc_window_shift(), 6, 2, WIN_MAX, 8);
    add_field("HOLDOFF", clm_off_coinc(), clm_coinc_holdoff_shift(), 6, 8, 32, 8);
    add_field("BLANK", clm_off_blank(), 0, 13, 0, 6143, 0);
    add_field("BOXCAR", clm_off_peak(), clm_peak_boxcar_shift(), 3, 1, 4, 2);
    add_field("CFAR_K", clm_off_peak(), clm_peak_cfar_k_shift(), 8, 0, 255, 'h30);
    add_field("MIN_SEP", clm_off_peak(), clm_peak_min_sep_shift(), 6, 8, 63, 16);
    first_walk = num_fields;
    for (int entry = 0; entry < clm_walk_entries(); entry++) begin
      add_field($sformatf("WALK[%0d]", entry), clm_off_walk(entry), 0, 16, 0, 65535, 0);
    end
    first_ch = num_fields;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      add_field($sformatf("CH_MASK[%0d]", ch), clm_off_ch_mask(ch), 0, SPADS, 0,
                (longint'(1) << SPADS) - 1, (longint'(1) << SPADS) - 1);
      add_field($sformatf("CH_T0[%0d]", ch), clm_off_ch_t0(ch), 0, 10, 0, 1023, 0);
      add_field($sformatf("CH_CAL[%0d]", ch), clm_off_ch_cal(ch), 0, 16, 0, 65535, 0);
    end
  endfunction

  // Other modelled state
  bit model_en;
  bit model_pending;
  int unsigned model_lines;
  bit [IRQ_W-1:0] model_irq_status;
  bit [IRQ_W-1:0] model_irq_enable;

  function automatic void model_reset();
    for (int i = 0; i < num_fields; i++) begin
      fields[i].staged = fields[i].reset;
      fields[i].active = fields[i].reset;
    end
    model_en = 0;
    model_pending = 0;
    model_lines = 0;
    model_irq_status = '0;
    model_irq_enable = '0;
  endfunction

  function automatic longint field_mask(int i);
    return (longint'(1) << fields[i].width) - 1;
  endfunction

  function automatic bit is_staged(int offset);
    for (int i = 0; i < num_fields; i++) begin
      if (fields[i].offset == offset) return 1;
    end
    return 0;
  endfunction

  function automatic bit [31:0] staged_word(int offset);
    bit [31:0] word = '0;
    for (int i = 0; i < num_fields; i++) begin
      if (fields[i].offset == offset) begin
        word |= 32'(fields[i].staged << fields[i].shift);
      end
    end
    return word;
  endfunction

  function automatic void model_apply();
    for (int i = 0; i < num_fields; i++) begin
      longint value = fields[i].staged;
      if (value < fields[i].low) value = fields[i].low;
      if (value > fields[i].high) value = fields[i].high;
      fields[i].active = value;
      fields[i].staged = value;
    end
  endfunction

  function automatic void model_write_staged(int offset, bit [31:0] data, bit [3:0] strb);
    bit [31:0] word = staged_word(offset);
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) word[8*lane+:8] = data[8*lane+:8];
    end
    for (int i = 0; i < num_fields; i++) begin
      if (fields[i].offset == offset) begin
        fields[i].staged = (longint'(word) >> fields[i].shift) & field_mask(i);
      end
    end
  endfunction

  // Expected read data and error of any offset
  function automatic bit is_mapped(int offset);
    if (offset == clm_off_id() || offset == clm_off_build() || offset == clm_off_ctrl()
        || offset == clm_off_status() || offset == clm_off_irq_status()
        || offset == clm_off_irq_enable() || is_staged(
            offset
        )) begin
      return 1;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (offset == clm_off_ch_singles(ch) || offset == clm_off_ch_accepts(ch)) return 1;
    end
    return 0;
  endfunction

  function automatic bit [31:0] expected_read(int offset);
    if (!is_mapped(offset)) return '0;
    if (offset == clm_off_id()) return clm_id_value();
    if (offset == clm_off_build()) begin
      return (32'(NUM_CH) << clm_build_num_ch_shift()) | (32'(SPADS) << clm_build_spads_shift())
          | (32'(WIN_MAX) << clm_build_win_max_shift()) | (32'(ZONES) << clm_build_zones_shift());
    end
    if (offset == clm_off_ctrl()) begin
      return (model_en ? clm_ctrl_en() : 0) | (model_pending ? clm_ctrl_update() : 0);
    end
    if (offset == clm_off_status()) begin
      return (busy ? clm_status_busy() : 0) | (model_pending ? clm_status_upd_pending() : 0)
          | ((model_lines & 32'hFFFF) << clm_status_lines_shift());
    end
    if (offset == clm_off_irq_status()) return 32'(model_irq_status);
    if (offset == clm_off_irq_enable()) return 32'(model_irq_enable);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (offset == clm_off_ch_singles(ch)) return singles[ch];
      if (offset == clm_off_ch_accepts(ch)) return accepts[ch];
    end
    return staged_word(offset);
  endfunction

  // Active copy as seen at the DUT outputs
  function automatic longint dut_active(int i);
    if (i >= first_ch) begin
      int ch = (i - first_ch) / 3;
      case ((i - first_ch) % 3)
        0: return longint'(ch_cfg[ch].mask);
        1: return longint'(ch_cfg[ch].t0);
        default: return longint'(ch_cfg[ch].cal);
      endcase
    end
    if (i >= first_walk) return longint'(walk[i-first_walk]);
    case (i)
      0: return longint'(cfg.kc);
      1: return longint'(cfg.kf);
      2: return longint'(cfg.period);
      3: return longint'(cfg.line_count);
      4: return longint'(cfg.seed);
      5: return longint'(cfg.dither_en);
      6: return longint'(cfg.coinc_n);
      7: return longint'(cfg.window);
      8: return longint'(cfg.holdoff);
      9: return longint'(cfg.blank);
      10: return longint'(cfg.boxcar);
      11: return longint'(cfg.cfar_k);
      default: return longint'(cfg.min_sep);
    endcase
  endfunction

  task automatic check_active(string where);
    for (int i = 0; i < num_fields; i++) begin
      if (dut_active(i) != fields[i].active) begin
        fail($sformatf(
             "%s: active %s is 0x%0h, expected 0x%0h",
             where,
             fields[i].name,
             dut_active(
                 i
             ),
             fields[i].active
             ));
      end
    end
    if (enable !== model_en) fail($sformatf("%s: o_enable %0b", where, enable));
    if (upd_pending !== model_pending) fail($sformatf("%s: o_upd_pending %0b", where, upd_pending));
  endtask

  // APB master. Signals change after the rising edge, results are taken at
  // the falling edge of the access phase.
  int wait_states;

  task automatic apb_transfer(input bit write, input int offset, input bit [31:0] data,
                              input bit [3:0] strb, output bit [31:0] rdata, output bit err,
                              input bit apply_at_access = 0,
                              input bit [IRQ_W-1:0] event_at_access = '0);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= APB_ADDR_W'(offset);
    pwdata  <= write ? data : 32'(~data);
    pstrb   <= write ? strb : '0;
    @(posedge clk);
    penable   <= 1'b1;
    apply     <= apply_at_access;
    irq_event <= event_at_access;
    wait_states = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      wait_states++;
      @(posedge clk);
      apply     <= 1'b0;
      irq_event <= '0;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    psel      <= 1'b0;
    penable   <= 1'b0;
    apply     <= 1'b0;
    irq_event <= '0;
  endtask

  // Model side effects of a completed write
  function automatic void model_write(int offset, bit [31:0] data, bit [3:0] strb);
    if (!is_mapped(offset)) return;
    if (is_staged(offset)) begin
      model_write_staged(offset, data, strb);
    end else if (offset == clm_off_ctrl() && strb[0]) begin
      model_en = (data & clm_ctrl_en()) != 0;
      if ((data & clm_ctrl_update()) != 0) model_pending = 1;
    end else if (offset == clm_off_irq_status() && strb[0]) begin
      model_irq_status &= ~data[IRQ_W-1:0];
    end else if (offset == clm_off_irq_enable() && strb[0]) begin
      model_irq_enable = data[IRQ_W-1:0];
    end
  endfunction

  task automatic reg_write(int offset, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit err;
    apb_transfer(1, offset, data, strb, rdata, err);
    if (err !== !is_mapped(offset)) begin
      fail($sformatf("write 0x%03h: PSLVERR %0b", offset, err));
    end
    model_write(offset, data, strb);
  endtask

  task automatic reg_check(int offset);
    bit [31:0] rdata;
    bit [31:0] expected;
    bit err;
    apb_transfer(0, offset, '0, '0, rdata, err);
    expected = expected_read(offset);
    if (err !== !is_mapped(offset)) begin
      fail($sformatf("read 0x%03h: PSLVERR %0b", offset, err));
    end
    if (rdata !== expected) begin
      fail($sformatf("read 0x%03h: 0x%08h, expected 0x%08h", offset, rdata, expected));
    end
  endtask

  task automatic check_all(string where);
    int offsets[$];
    offsets = '{
        clm_off_id(),
        clm_off_build(),
        clm_off_ctrl(),
        clm_off_status(),
        clm_off_irq_status(),
        clm_off_irq_enable()
    };
    for (int i = 0; i < num_fields; i++) begin
      if (i == 0 || fields[i].offset != fields[i-1].offset) offsets.push_back(fields[i].offset);
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      offsets.push_back(clm_off_ch_singles(ch));
      offsets.push_back(clm_off_ch_accepts(ch));
    end
    foreach (offsets[i]) reg_check(offsets[i]);
    check_active(where);
  endtask

  task automatic update_and_apply();
    reg_write(clm_off_ctrl(), clm_ctrl_update() | (model_en ? clm_ctrl_en() : 0));
    @(negedge clk);
    if (upd_pending !== 1'b1) fail("UPDATE did not set pending");
    @(posedge clk);
    apply <= 1'b1;
    @(posedge clk);
    apply <= 1'b0;
    model_apply();
    model_pending = 0;
    @(negedge clk);
    check_active("after apply");
  endtask

  task automatic pin_reset(int cycles);
    @(posedge clk);
    rst_pin <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_pin <= 1'b1;
    model_reset();
  endtask

  // Test steps
  task automatic test_first_access();
    bit [31:0] rdata;
    bit err;
    int offset = clm_off_period();
    // Released at the edge that starts cycle R, the setup phase is cycle R
    // and the port opens three cycles later (two cycles after the internal reset).
    rst_pin <= 1'b1;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= APB_ADDR_W'(offset);
    pwdata  <= 32'd2000;
    pstrb   <= 4'hF;
    model_reset();
    @(posedge clk);
    penable <= 1'b1;
    wait_states = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      wait_states++;
    end
    err = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    if (wait_states != 2) fail($sformatf("first access: %0d wait states, expected 2", wait_states));
    if (err) fail("first access: PSLVERR");
    model_write(offset, 32'd2000, 4'hF);
    reg_check(offset);
    check_active("first access");
  endtask

  task automatic test_reset_values();
    check_all("reset values");
  endtask

  task automatic test_write_read();
    for (int i = 0; i < num_fields; i++) begin
      if (i == 0 || fields[i].offset != fields[i-1].offset) begin
        reg_write(fields[i].offset, $urandom());
        reg_check(fields[i].offset);
      end
    end
    check_active("staging writes");
    update_and_apply();
    check_all("random apply");
  endtask

  task automatic test_strobes();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < num_fields; i++) begin
        if (i == 0 || fields[i].offset != fields[i-1].offset) begin
          reg_write(fields[i].offset, $urandom(), 4'($urandom()));
        end
      end
      reg_write(clm_off_irq_enable(), $urandom(), 4'($urandom()));
      check_all("byte strobes");
    end
    update_and_apply();
    check_all("byte strobes applied");
  endtask

  task automatic test_clamp();
    for (int limit_side = 0; limit_side < 2; limit_side++) begin
      for (int i = 0; i < first_walk; i++) begin
        longint value;
        bit [31:0] word;
        if (limit_side == 0) begin
          value = (fields[i].low > 0) ? 0 : -1;
        end else begin
          value = (fields[i].high < field_mask(i)) ? field_mask(i) : -1;
        end
        if (value < 0) continue;
        word = staged_word(fields[i].offset);
        word &= ~32'(field_mask(i) << fields[i].shift);
        word |= 32'(value << fields[i].shift);
        reg_write(fields[i].offset, word);
        update_and_apply();
        if (fields[i].active != (limit_side == 0 ? fields[i].low : fields[i].high)) begin
          fail($sformatf("model clamp of %s", fields[i].name));
        end
        reg_check(fields[i].offset);
        // One step inside the limit passes unchanged
        word &= ~32'(field_mask(i) << fields[i].shift);
        word |= 32'((limit_side == 0 ? fields[i].low + 1 : fields[i].high - 1) << fields[i].shift);
        reg_write(fields[i].offset, word);
        update_and_apply();
        reg_check(fields[i].offset);
      end
    end
  endtask

  task automatic test_period_bytes();
    bit [31:0] rdata;
    bit err;
    int offset = clm_off_period();
    reg_write(offset, 32'd960);
    update_and_apply();
    reg_write(offset, 32'h0000_0010, 4'b0001);
    apb_transfer(0, offset, '0, '0, rdata, err);
    if (rdata !== 32'h0000_0310) fail($sformatf("PERIOD after low byte: 0x%08h", rdata));
    if (cfg.period !== 16'd960) fail("active PERIOD changed by a byte write");
    reg_write(offset, 32'h0000_0400, 4'b0010);
    apb_transfer(0, offset, '0, '0, rdata, err);
    if (rdata !== 32'h0000_0410) fail($sformatf("PERIOD after high byte: 0x%08h", rdata));
    update_and_apply();
    if (cfg.period !== 16'd1040) fail($sformatf("active PERIOD %0d, expected 1040", cfg.period));
    reg_check(offset);
  endtask

  task automatic test_unmapped();
    int offsets[$];
    offsets = '{
        'h018,
        'h01C,
        'h03C,
        'h040,
        'h07C,
        'h100,
        'h200,
        'h3FC,
        'hFFC,
        'h001,
        'h402,
        clm_off_ch_mask(0) + 'h0C,
        clm_off_ch_mask(0) + 'h18,
        clm_off_ch_mask(0) + 'h1C
    };
    if (NUM_CH < 32) begin
      offsets.push_back(clm_off_ch_mask(NUM_CH));
      offsets.push_back(clm_off_ch_t0(NUM_CH));
      offsets.push_back(clm_off_ch_singles(NUM_CH));
      offsets.push_back(clm_off_ch_mask(31) + 8);
    end
    foreach (offsets[i]) begin
      if (is_mapped(offsets[i])) fail($sformatf("model maps 0x%03h", offsets[i]));
      reg_write(offsets[i], 32'hFFFF_FFFF);
      reg_check(offsets[i]);
    end
    check_all("after unmapped writes");
  endtask

  task automatic test_read_only();
    int offsets[$];
    offsets = '{
        clm_off_id(),
        clm_off_build(),
        clm_off_status(),
        clm_off_ch_singles(0),
        clm_off_ch_accepts(NUM_CH - 1)
    };
    foreach (offsets[i]) begin
      reg_write(offsets[i], 32'h5A5A_A5A5);
      reg_check(offsets[i]);
    end
    check_all("after read-only writes");
  endtask

  task automatic pulse_event(bit [IRQ_W-1:0] bits);
    @(posedge clk);
    irq_event <= bits;
    @(posedge clk);
    irq_event <= '0;
    model_irq_status |= bits;
    if (bits[IRQ_LINE]) model_lines++;
  endtask

  task automatic test_irq();
    bit [31:0] rdata;
    bit err;
    int offset = clm_off_irq_status();
    int rise_cycle;
    int event_cycle;

    // Status bits set by events, o_irq only through the enable
    reg_write(clm_off_irq_enable(), '0);
    pulse_event(4'b0011);
    reg_check(offset);
    repeat (3) @(negedge clk);
    if (irq !== 1'b0) fail("o_irq with every source disabled");

    // W1C with the event recurring in the same cycle
    apb_transfer(1, offset, 32'h3, 4'hF, rdata, err, 1'b0, 4'(clm_irq_line()));
    model_irq_status = (model_irq_status & ~4'h3) | 4'(clm_irq_line());
    model_lines++;
    reg_check(offset);
    reg_check(clm_off_status());
    reg_write(offset, 32'hF);
    reg_check(offset);

    // Interrupt rises in the cycle after status and enable are both set
    reg_write(clm_off_irq_enable(), clm_irq_done());
    @(posedge clk);
    irq_event <= 4'(clm_irq_done());
    event_cycle = cycle;
    @(posedge clk);
    irq_event <= '0;
    model_irq_status |= 4'(clm_irq_done());
    rise_cycle = -1;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      if (irq === 1'b1 && rise_cycle < 0) rise_cycle = cycle;
    end
    // The counter reads one less at the edge that starts the event cycle E.
    // The status bit is set in E + 1 and o_irq rises in E + 2.
    if (rise_cycle != event_cycle + 3) begin
      fail($sformatf("o_irq rose %0d cycles after the event", rise_cycle - event_cycle));
    end
    reg_write(offset, clm_irq_done());
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("o_irq stayed high after the clear");
    reg_check(offset);
  endtask

  task automatic test_ctrl();
    int pulses = 0;
    int offset = clm_off_ctrl();

    // CNT_CLR pulses once and reads zero
    fork
      reg_write(offset, clm_ctrl_cnt_clr());
      repeat (8) begin
        @(negedge clk);
        if (cnt_clr === 1'b1) pulses++;
      end
    join
    if (pulses != 1) fail($sformatf("CNT_CLR gave %0d pulses", pulses));
    reg_check(offset);

    // EN, cleared by the sequencer
    reg_write(offset, clm_ctrl_en());
    @(negedge clk);
    check_active("EN set");
    reg_check(offset);
    @(posedge clk);
    enable_clr <= 1'b1;
    @(posedge clk);
    enable_clr <= 1'b0;
    model_en = 0;
    @(negedge clk);
    check_active("EN cleared");

    // STATUS follows BUSY and counts lines
    for (int i = 0; i < 5; i++) pulse_event(4'(clm_irq_line()));
    busy <= 1'b1;
    reg_check(clm_off_status());
    busy <= 1'b0;
    reg_check(clm_off_status());
    reg_write(clm_off_irq_status(), 32'hF);
  endtask

  task automatic test_apply_meets();
    bit [31:0] rdata;
    bit err;
    int offset = clm_off_coinc();

    bit [31:0] data;

    // Staged write in the apply cycle: active gets the clamped old value,
    // the written lanes win in staging
    reg_write(offset, 32'h003F_3F00);
    data = 32'h0009_0305;
    apb_transfer(1, offset, data, 4'b0101, rdata, err, 1'b1);
    model_apply();
    model_write_staged(offset, data, 4'b0101);
    @(negedge clk);
    check_active("write in the apply cycle");
    reg_check(offset);

    // UPDATE in the apply cycle stays pending
    reg_write(clm_off_ctrl(), clm_ctrl_update());
    apb_transfer(1, clm_off_ctrl(), clm_ctrl_update(), 4'hF, rdata, err, 1'b1);
    model_apply();
    model_en = 0;
    model_pending = 1;
    @(negedge clk);
    check_active("UPDATE in the apply cycle");
    reg_check(clm_off_ctrl());
    @(posedge clk);
    apply <= 1'b1;
    @(posedge clk);
    apply <= 1'b0;
    model_apply();
    model_pending = 0;
    @(negedge clk);
    check_active("second apply");
  endtask

  task automatic test_reset_mid_access();
    bit [31:0] rdata;
    bit err;
    int offset = clm_off_blank();
    reg_write(offset, 32'd77);
    update_and_apply();
    reg_write(clm_off_line(), 32'h0505);
    // Reset arrives with the setup phase, the access waits it out
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= APB_ADDR_W'(offset);
    pwdata  <= 32'd123;
    pstrb   <= 4'hF;
    rst_pin <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    repeat (4) begin
      @(negedge clk);
      if (pready !== 1'b0) fail("o_pready high in reset");
      @(posedge clk);
    end
    rst_pin <= 1'b1;
    model_reset();
    wait_states = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      wait_states++;
      @(posedge clk);
    end
    err = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    // Closed in cycles R to R + 2 after the pin rises at the start of R
    if (wait_states != 3) fail($sformatf("after reset: %0d wait states, expected 3", wait_states));
    if (err) fail("reset in mid-access: PSLVERR");
    model_write(offset, 32'd123, 4'hF);
    check_all("reset in mid-access");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    apply      = 1'b0;
    enable_clr = 1'b0;
    busy       = 1'b0;
    irq_event  = '0;
    rst_pin    = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      singles[ch] = $urandom();
      accepts[ch] = $urandom();
    end
    build_fields();
    model_reset();

    repeat (5) @(posedge clk);
    test_first_access();
    pin_reset(3);
    test_reset_values();
    test_write_read();
    test_strobes();
    test_clamp();
    test_period_bytes();
    test_unmapped();
    test_read_only();
    test_irq();
    test_ctrl();
    test_apply_meets();
    test_reset_mid_access();

    repeat (4) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
