// =============================================================================
// agt_sched_pkg.sv : scheduling reference models and measurements
// =============================================================================
package agt_sched_pkg;

  // ---------------------------------------------------------------------------
  // Sizes and targets
  // ---------------------------------------------------------------------------
  localparam int  CLASSES            = 8;
  localparam int  TIERS              = 32;
  localparam int  LISTS              = CLASSES * TIERS;
  localparam int  MTU_RESET          = 9216;
  localparam int  MTU_BEATS          = (MTU_RESET + 63) / 64;
  localparam int  BUDGET_BEATS       = 20;  // lead, BUDGET_LEAD of agt_pkg
  localparam int  V_LATENCY          = 2;   // first beat to the first rank that sees its V
  localparam int  V_HISTORY          = 128; // cycles of V kept for the time cycle
  localparam int  V_LAP_BITS         = 30;  // lap of V within which the time cycle counts
  localparam longint START_AHEAD_MAX = 3 * (64'sd1 <<< 27);  // start tag past V of the ranking cycle, most
  localparam longint WINDOW_BEHIND   = 64'sd1 <<< 30;        // PIFO value behind V of its entry, most
  localparam longint WINDOW_AHEAD    = 64'sd1 <<< 29;        // PIFO value ahead of V of its entry, below
  localparam int  FRAME_OVERHEAD     = 20;
  localparam int  TICKS_PER_CYCLE    = 125;
  localparam int  TICKS_PER_BYTE     = 4;
  localparam real LINE_BYTES         = 31.25;
  localparam int  FAIRNESS_CYCLES    = 588;
  localparam real FAIRNESS_TARGET    = 0.999;
  localparam int  PACING_CYCLES      = 256;
  localparam real PACING_TARGET      = 0.99;
  localparam real THROUGHPUT_TARGET  = 0.999;
  localparam real DECISION_TARGET    = 0.5;
  localparam int  SLOT_CYCLES        = 256;
  localparam int  RELEASE_EARLY      = 280;

  typedef enum int {
    RANK_START_TAG  = 0,
    RANK_FINISH_TAG = 1,
    RANK_ARRIVAL    = 2,
    RANK_PACING     = 3,
    RANK_CONSTANT   = 4
  } agt_sched_rank_e;

  typedef enum int {
    DIST_UNIFORM    = 0,
    DIST_TRIANGLE   = 1,
    DIST_INCREASING = 2,
    DIST_DECREASING = 3,
    DIST_UNIMODAL   = 4,
    DIST_BIMODAL    = 5
  } agt_sched_dist_e;

  // One packet as seen at the ports. Times are testbench cycles, and a
  // packet that has not left has first_beat and last_beat at -1.
  typedef struct {
    int     id;
    int     flow;
    int     cls;
    int     length;
    longint arrival;
    longint first_beat;
    longint last_beat;
  } agt_sched_packet_t;

  `include "agt_sched_util.svh"
  `include "agt_sched_wfq.svh"
  `include "agt_sched_pmedian.svh"
  `include "agt_sched_meter.svh"
  `include "agt_sched_tier.svh"
  `include "agt_sched_tier_run.svh"
  `include "agt_sched_scenario.svh"

endpackage
