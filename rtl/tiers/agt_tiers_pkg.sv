// =============================================================================
// agt_tiers_pkg.sv : tier list records and nodes
// =============================================================================

package agt_tiers_pkg;

  import agt_pkg::*;

  // Flow and head length of a list record slot
  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [LEN_W-1:0] len;
  } slot_t;

  localparam int unsigned SLOT_W = $bits(slot_t);

  // Tier node of a flow: its successor in the list
  typedef struct packed {
    logic [CLASS_W-1:0] cls;
    logic [FLOW_W-1:0]  next;
    logic [VALUE_W-1:0] value;
    logic [LEN_W-1:0]   len;
  } tier_node_t;

  localparam int unsigned NODE_W = $bits(tier_node_t);

  // List record, control part
  typedef struct packed {
    logic head_valid;
    logic next1_valid;
    logic next2_valid;
    logic refill;
    logic queued;
  } list_ctl_t;

  // The data part of a list record is held by field in agt_tiers_regfile:
  // the head slot, the two next slots with their values, and the tail.

  // Age past which time values are clamped
  localparam int unsigned AGE_LIMIT_LOG2 = 30;

  function automatic logic [VALUE_W-1:0] age_threshold(input logic [TIME_W-1:0] now);
    return VALUE_W'(now) - (VALUE_W'(1) << AGE_LIMIT_LOG2);
  endfunction

  function automatic logic is_time_prog(input rank_prog_e prog);
    return (prog == RANK_ARRIVAL) || (prog == RANK_PACING);
  endfunction

endpackage
