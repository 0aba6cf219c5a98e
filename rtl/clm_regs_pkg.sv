// Write merge, range limit and staging of the register files
package clm_regs_pkg;
  import clm_pkg::*;

  typedef logic [APB_DATA_W-1:0] word_t;

  function automatic word_t merge(word_t old, word_t data, logic [APB_DATA_W/8-1:0] strb);
    word_t result;
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  function automatic logic [15:0] limit(logic [15:0] value, logic [15:0] low, logic [15:0] high);
    if (value < low) begin
      return low;
    end else if (value > high) begin
      return high;
    end
    return value;
  endfunction

  // An apply and a write in the same cycle: the written lanes win
  function automatic word_t staged(word_t current, word_t clamped, logic apply, logic wr,
                                   word_t data, logic [APB_DATA_W/8-1:0] strb, word_t bits);
    word_t result;
    result = apply ? clamped : current;
    if (wr) begin
      result = merge(result, data, strb) & bits;
    end
    return result;
  endfunction

  function automatic logic hit(logic [APB_ADDR_W-1:0] paddr, logic [APB_ADDR_W-1:0] offset);
    return paddr == offset;
  endfunction

endpackage
