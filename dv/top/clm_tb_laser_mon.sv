// Laser monitor: slot schedule, row settle hold, dither and shot grouping into lines
module clm_tb_laser_mon
  import clm_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input longint             i_cycle,
    input logic               i_fire,
    input logic   [SUB_W-1:0] i_phase,
    input logic   [ROW_W-1:0] i_row
);
  localparam int FIRST_SLOT = 961;
  localparam longint MIN_SPACING = 8 * PERIOD_MIN - 255;

  int errors = 0;
  int fires = 0;
  int slots = 0;
  int skipped = 0;
  int holds = 0;
  longint last_fire_cycle = -1;
  longint last_slot = -1;
  // Dither of every fire since time zero
  int fire_dither[$];
  longint last_spacing = -1;
  longint last_pulse = -1;
  longint reset_cycle = -1;

  int period = RST_PERIOD;
  logic [15:0] state = RST_SEED;
  bit dither_en = 0;
  bit flash = 0;
  int settle = RST_ROW_SETTLE;
  int line_len = RST_KC + RST_KF;

  // Settings of an update requested in mid-line, taken at the next line start
  bit pending = 0;
  logic [15:0] pending_seed;
  bit pending_dither_en;
  bit pending_flash;
  int pending_settle;
  int pending_len;
  longint first_fire_after = -1;

  bit in_reset = 1;
  longint next_slot = -1;
  bit slot_open = 0;
  longint expected_fire = 0;
  int expected_dither = 0;
  int shot_in_line = 0;
  int last_shot_slot = 0;

  // Row select: the first cycle of its current value, and a slot held for it
  logic [ROW_W-1:0] row_before = '0;
  longint row_since = 0;
  bit held = 0;
  longint held_timer = -1;
  bit held_slot = 0;

  function void fail(string text);
    errors++;
    $error("laser: %s", text);
  endfunction

  // Called by the test when an apply takes place while idle
  function void apply(int new_period, int seed, bit enable, int kc, int kf, bit new_flash = 0,
                      int new_settle = RST_ROW_SETTLE);
    period = new_period;
    state = 16'(seed);
    dither_en = enable;
    flash = new_flash && ROWS > 1;
    settle = new_settle;
    line_len = (flash ? ROWS : 1) * (kc + kf);
  endfunction

  // Called by the test when it writes an update in mid-line. The period must
  // stay the same, because the slot where the apply lands is not known here.
  function void request(int seed, bit enable, int kc, int kf, bit new_flash = 0,
                        int new_settle = RST_ROW_SETTLE);
    if (shot_in_line == 0) fail("update request outside a line");
    pending = 1;
    pending_seed = 16'(seed);
    pending_dither_en = enable;
    pending_flash = new_flash && ROWS > 1;
    pending_settle = new_settle;
    pending_len = (pending_flash ? ROWS : 1) * (kc + kf);
  endfunction

  function bit slot_new_line();
    return pending && shot_in_line == 0;
  endfunction

  function logic [15:0] slot_state();
    return slot_new_line() ? pending_seed : state;
  endfunction

  function bit slot_dither_en();
    return slot_new_line() ? pending_dither_en : dither_en;
  endfunction

  function int slot_settle();
    return slot_new_line() ? pending_settle : settle;
  endfunction

  // Row of the next shot: a line starts on row 0
  function int next_row();
    return (flash && !slot_new_line()) ? shot_in_line % ROWS : 0;
  endfunction

  // The row select shows the next shot's row and has shown it long enough
  function bit row_ready();
    return int'(i_row) == next_row() && i_cycle >= row_since + slot_settle();
  endfunction

  // Earliest cycle in which the laser can fire. A slot that has passed still
  // fires at its dithered cycle, up to 31 cycles later, and a held slot can
  // open in any cycle once the row has settled.
  function longint next_fire();
    if (slot_open) return expected_fire;
    if (held) return i_cycle;
    return next_slot;
  endfunction

  function void open_slot();
    slots++;
    expected_dither = slot_dither_en() ? int'(slot_state() & 16'hFF) : 0;
    expected_fire = i_cycle + (expected_dither >> 3);
    slot_open = 1;
    last_slot = i_cycle;
    next_slot = i_cycle + period;
  endfunction

  always @(negedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      if (i_fire !== 1'b0) fail($sformatf("cycle %0d: fire during reset", i_cycle));
      in_reset = 1;
    end else begin
      if (in_reset) begin
        in_reset = 0;
        reset_cycle = i_cycle;
        next_slot = i_cycle + FIRST_SLOT;
        period = RST_PERIOD;
        state = RST_SEED;
        dither_en = 0;
        flash = 0;
        settle = RST_ROW_SETTLE;
        line_len = RST_KC + RST_KF;
        slot_open = 0;
        shot_in_line = 0;
        pending = 0;
        held = 0;
        held_slot = 0;
        row_before = i_row;
        row_since = i_cycle;
      end
      if (i_row !== row_before) row_since = i_cycle;
      row_before = i_row;

      // A slot whose shot needs another row is held until that row has
      // settled. If no shot comes from it, the timer had run on from the
      // original slot.
      if (i_cycle == next_slot) begin
        if (row_ready()) begin
          open_slot();
          held_slot = 0;
        end else begin
          held = 1;
          held_timer = i_cycle;
        end
      end else if (held && row_ready()) begin
        held = 0;
        holds++;
        open_slot();
        held_slot = 1;
      end

      if (i_fire === 1'b1) begin
        longint pulse;
        pulse = 8 * i_cycle + i_phase;
        if (!slot_open || i_cycle != expected_fire)
          fail($sformatf(
               "cycle %0d: fire off the slot schedule (expected %0d%s)",
               i_cycle,
               slot_open ? expected_fire : -1,
               held ? ", slot held for the row select" : ""
               ));
        else if (i_phase != SUB_W'(expected_dither))
          fail($sformatf("cycle %0d: phase %0d, dither %02h", i_cycle, i_phase, expected_dither));
        else if (int'(i_row) != next_row() || last_slot < row_since + slot_settle())
          fail($sformatf(
               "cycle %0d: shot of row %0d fired with o_row %0d since cycle %0d, slot %0d, settle %0d",
               i_cycle,
               next_row(),
               i_row,
               row_since,
               last_slot,
               slot_settle()
               ));
        if (last_pulse >= 0 && pulse - last_pulse < MIN_SPACING)
          fail($sformatf("cycle %0d: pulses %0d fine bins apart", i_cycle, pulse - last_pulse));
        if (shot_in_line != 0 && slots != last_shot_slot + 1)
          fail($sformatf("cycle %0d: line shot %0d not in the next slot", i_cycle, shot_in_line));
        // No line starts while an update is pending, so this shot follows the apply
        if (slot_new_line()) begin
          state = pending_seed;
          dither_en = pending_dither_en;
          flash = pending_flash;
          settle = pending_settle;
          line_len = pending_len;
          pending = 0;
          first_fire_after = i_cycle;
        end
        state = (state >> 1) ^ (state[0] ? LFSR_TAPS : 16'h0);
        fire_dither.push_back(expected_dither);
        slot_open = 0;
        held_slot = 0;
        shot_in_line = (shot_in_line + 1) % line_len;
        last_shot_slot = slots;
        if (last_fire_cycle >= 0) last_spacing = i_cycle - last_fire_cycle;
        last_fire_cycle = i_cycle;
        last_pulse = pulse;
        fires++;
      end else if (i_fire !== 1'b0) begin
        fail($sformatf("cycle %0d: fire is %b", i_cycle, i_fire));
      end else if (slot_open && i_cycle == expected_fire) begin
        slot_open = 0;
        skipped++;
        if (shot_in_line != 0)
          fail($sformatf("cycle %0d: slot skipped after shot %0d of a line", i_cycle, shot_in_line
               ));
        if (held_slot) begin
          holds--;
          next_slot = held_timer + period;
          held_slot = 0;
        end
      end
    end
  end
endmodule
