// =============================================================================
// agt_rank_pkg.sv : rank unit types
// =============================================================================

package agt_rank_pkg;

  import agt_pkg::*;

  // Lap count: crossings of a multiple of 2^30 by the class virtual time
  localparam int unsigned LAP_W = 16;
  localparam int unsigned QUARTER_W = 2;
  localparam int unsigned SPAN_W = LEN_W + WEIGHT_W;

  // Largest lead of a start tag over the class virtual time, 3 x 2^27
  localparam int unsigned START_LEAD = 3 * 2 ** 27;

  // Flow tag record
  typedef struct packed {
    logic [VALUE_W-1:0] finish;
    logic [LAP_W-1:0]   lap;
    logic               valid;
  } tag_rec_t;

  // Start tag of a decision, held until its packet starts on the MAC port
  localparam int unsigned START_DEPTH = BUDGET_LEAD;

  typedef struct packed {
    logic               has_tag;
    logic [CLASS_W-1:0] cls;
    logic [VALUE_W-1:0] start;
  } start_rec_t;

  // Virtual time of recent cycles, one word of every class per cycle
  localparam int unsigned HIST_DEPTH = 128;
  localparam int unsigned HIST_ADDR_W = $clog2(HIST_DEPTH);
  localparam int unsigned HIST_W = NUM_CLASS * VALUE_W;

  // Rank copy of the flow table
  typedef struct packed {
    logic [CLASS_W-1:0] cls;
    logic [TIER_W-1:0]  tier;
  } flow_sched_t;

  // Boundaries crossed going forward from a to b, given the top two bits of
  // each and a distance below 3 x 2^30
  function automatic logic [LAP_W-1:0] lap_step(input logic [QUARTER_W-1:0] a,
                                                input logic [QUARTER_W-1:0] b);
    logic [QUARTER_W-1:0] diff;
    diff = b - a;
    return LAP_W'(diff);
  endfunction

  function automatic logic is_tag_prog(input rank_prog_e prog);
    return (prog == RANK_START_TAG) || (prog == RANK_FINISH_TAG);
  endfunction

endpackage
