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

  // Tag window around the virtual time V of a class. A tag is kept from
  // V - 2^30 to V + 2^29 - 1 and taken as the nearer edge outside it.
  localparam int unsigned WINDOW_AHEAD_LOG2 = 29;
  localparam int unsigned WINDOW_BEHIND_LOG2 = 30;
  localparam int unsigned WINDOW_SEL_W = 3;

  typedef enum logic [1:0] {
    WINDOW_KEEP   = 2'd0,
    WINDOW_AHEAD  = 2'd1,
    WINDOW_BEHIND = 2'd2
  } window_e;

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

  // Edges of the tag window for a virtual time
  function automatic logic [VALUE_W-1:0] window_ahead_edge(input logic [VALUE_W-1:0] vtime);
    return vtime + (VALUE_W'(1) << WINDOW_AHEAD_LOG2) - VALUE_W'(1);
  endfunction

  function automatic logic [VALUE_W-1:0] window_behind_edge(input logic [VALUE_W-1:0] vtime);
    return vtime - (VALUE_W'(1) << WINDOW_BEHIND_LOG2);
  endfunction

  // Side of the window a tag falls on, from the top bits of tag - V. Below
  // 2^29 and from 2^32 - 2^30 on the tag is kept.
  function automatic window_e window_side(input logic [VALUE_W-1:0] value,
                                          input logic [VALUE_W-1:0] vtime);
    case (WINDOW_SEL_W'((value - vtime) >> (VALUE_W - WINDOW_SEL_W)))
      3'b001, 3'b010, 3'b011: return WINDOW_AHEAD;
      3'b100, 3'b101:         return WINDOW_BEHIND;
      default:                return WINDOW_KEEP;
    endcase
  endfunction

  // Clamp threshold for a given time: values at or before it are stale
  function automatic logic [VALUE_W-1:0] age_threshold(input logic [TIME_W-1:0] now);
    return VALUE_W'(now) - (VALUE_W'(1) << AGE_LIMIT_LOG2);
  endfunction

endpackage
