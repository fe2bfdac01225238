// =============================================================================
// agt_egress_pkg.sv : egress internal types and depths
// =============================================================================

package agt_egress_pkg;

  import agt_pkg::*;

  // ---------------------------------------------------------------------------
  // Depths
  // ---------------------------------------------------------------------------
  // Full rate needs the output FIFO to cover the three reads in flight plus the
  // beat being sent.
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 6;
  localparam int unsigned REL_DEPTH = 8;
  localparam int unsigned RD_STAGES = CB_RD_LAT + 1;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  localparam int unsigned BEAT_OFS_W = $clog2(BEAT_BYTES);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  // Per-beat control that travels beside a read
  typedef struct packed {
    logic                    last;
    logic                    aborted;
    logic                    ce;
    logic [CLASS_W-1:0]      cls;
    logic [FLOW_W-1:0] flow;
    logic [LEN_W-1:0]        len;
  } beat_meta_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    beat_meta_t        meta;
  } out_beat_t;

  // Byte enables of a packet's last beat
  function automatic logic [KEEP_W-1:0] last_keep(input logic [BEAT_OFS_W-1:0] tail);
    return (tail == '0) ? '1 : ((KEEP_W'(1) << tail) - KEEP_W'(1));
  endfunction

endpackage
