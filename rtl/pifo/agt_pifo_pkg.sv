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

  // Full key: rank, then the list id for classes on a tag program
  typedef struct packed {
    rank_t             rank;
    logic [LIST_W-1:0] tie;
  } pifo_key_t;

  function automatic logic is_tag_prog(input rank_prog_e prog);
    return (prog == RANK_START_TAG) || (prog == RANK_FINISH_TAG);
  endfunction

  function automatic pifo_key_t key_of(input pifo_entry_t entry, input logic tag);
    return '{rank: entry.rank, tie: tag ? entry.list : '0};
  endfunction

  // a sorts strictly ahead of b
  function automatic logic key_lt(input pifo_key_t a, input pifo_key_t b);
    if (a.rank.prio_inv != b.rank.prio_inv) begin
      return a.rank.prio_inv < b.rank.prio_inv;
    end
    if (a.rank.value != b.rank.value) begin
      return serial_lt(a.rank.value, b.rank.value);
    end
    return a.tie < b.tie;
  endfunction

  // a sorts ahead of b or ties with it
  function automatic logic key_le(input pifo_key_t a, input pifo_key_t b);
    return !key_lt(b, a);
  endfunction

  // Clamp threshold for a given time: values at or before it are stale
  function automatic logic [VALUE_W-1:0] age_threshold(input logic [TIME_W-1:0] now);
    return VALUE_W'(now) - (VALUE_W'(1) << AGE_LIMIT_LOG2);
  endfunction

endpackage
