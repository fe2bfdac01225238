// =============================================================================
// agt_pace_pkg.sv : pacing unit types
// =============================================================================

package agt_pace_pkg;

  import agt_pkg::*;

  localparam int unsigned PACE_SPAN_W = LEN_W + PACE_W;
  localparam int unsigned ELIG_FX_W = TIME_W + PACE_FRAC_W;

  // Age at which a stored earliest time counts as passed
  localparam logic [TIME_W-1:0] SCRUB_AGE = TIME_W'(1) << 30;

  // Bucket level in bytes, 8.12 units, signed with 21 integer bits
  localparam int unsigned LEVEL_W = 34;
  localparam int unsigned DELTA_W = LEN_W + 3;
  // Projected maximum level in whole bytes
  localparam int unsigned PROJ_W = LEVEL_W - RATE_FRAC_W + 1;

  // Eligible time with its fraction of a cycle
  typedef struct packed {
    logic [TIME_W-1:0]      elig;
    logic [PACE_FRAC_W-1:0] frac;
    logic                   valid;
  } time_rec_t;

  // What a wheel release needs, kept while the flow waits
  typedef struct packed {
    logic [LEN_W-1:0]  len;
    logic [TIME_W-1:0] arrival;
    logic [TIME_W-1:0] elig;
  } head_rec_t;

endpackage
