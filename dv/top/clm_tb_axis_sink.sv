// Record stream sink with programmable ready
module clm_tb_axis_sink
  import clm_pkg::*;
  import clm_tb_sb_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  longint              i_cycle,
    input  logic                i_tvalid,
    output logic                o_tready,
    input  logic   [BEAT_W-1:0] i_tdata,
    input  logic                i_tlast,
    input  logic                i_tuser
);
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STALL
  } ready_mode_e;

  ready_mode_e mode = READY_ALWAYS;
  int percent = 50;
  longint stall_until = 0;
  int errors = 0;
  int accepted = 0;

  logic ready_r = 1'b0;
  bit held = 0;
  logic [BEAT_W-1:0] held_data;
  logic held_last;
  logic held_user;

  function void set_always();
    mode = READY_ALWAYS;
  endfunction

  function void set_random(int p);
    mode = READY_RANDOM;
    percent = p;
    sb.ready_always = 0;
  endfunction

  function void set_stall(longint cycles);
    mode = READY_STALL;
    stall_until = i_cycle + cycles;
    sb.ready_always = 0;
  endfunction

  function void fail(string text);
    errors++;
    $error("stream: %s", text);
  endfunction

  // The sink shares the reset of the block
  assign o_tready = ready_r & i_rst_n;

  always @(posedge i_clk) begin
    case (mode)
      READY_ALWAYS: ready_r <= 1'b1;
      READY_RANDOM: ready_r <= ($urandom_range(0, 99) < percent);
      default:      ready_r <= (i_cycle + 1 >= stall_until);
    endcase
  end

  always @(negedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      held = 0;
    end else if (i_tvalid === 1'b1) begin
      if (held && (i_tdata !== held_data || i_tlast !== held_last || i_tuser !== held_user))
        fail($sformatf(
             "cycle %0d: beat changed while waiting (%016h tuser %b to %016h tuser %b)",
             i_cycle,
             held_data,
             held_user,
             i_tdata,
             i_tuser
             ));
      if (o_tready === 1'b1) begin
        held = 0;
        accepted++;
        sb.beat(i_cycle, i_tdata, i_tlast, i_tuser);
      end else begin
        held = 1;
        held_data = i_tdata;
        held_last = i_tlast;
        held_user = i_tuser;
      end
    end else begin
      if (i_tvalid !== 1'b0) fail($sformatf("cycle %0d: tvalid is %b", i_cycle, i_tvalid));
      if (held) fail($sformatf("cycle %0d: tvalid fell before the beat was taken", i_cycle));
      held = 0;
    end
  end
endmodule
