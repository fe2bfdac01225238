// =============================================================================
// agt_pifo_pkg.sv : PIFO slot phases and key order
// =============================================================================

package agt_pifo_pkg;

  import agt_pkg::*;

  // Two-cycle replace slot
  typedef enum logic {
    PHASE_A = 1'b0,
    PHASE_B = 1'b1
  } pifo_phase_e;

  // Age past which time values are clamped
  localparam int unsigned AGE_LIMIT_LOG2 = 30;

  // a sorts strictly ahead of b
  function automatic logic key_lt(input rank_t a, input rank_t b);
    if (a.prio_inv != b.prio_inv) begin
      return a.prio_inv < b.prio_inv;
    end
    return serial_lt(a.value, b.value);
  endfunction

  // a sorts ahead of b or ties with it
  function automatic logic key_le(input rank_t a, input rank_t b);
    return !key_lt(b, a);
  endfunction

  // Clamp threshold for a given time: values at or before it are stale
  function automatic logic [VALUE_W-1:0] age_threshold(input logic [TIME_W-1:0] now);
    return VALUE_W'(now) - (VALUE_W'(1) << AGE_LIMIT_LOG2);
  endfunction

endpackage
