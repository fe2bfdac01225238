// =============================================================================
// agt_ingress_pkg.sv : ingress-internal beat and queue types
// =============================================================================

package agt_ingress_pkg;

  import agt_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned BEATQ_DEPTH = 6;
  localparam int unsigned CQ_DEPTH = 8;

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              last;
    logic [KEEP_W-1:0] keep;
    logic [DATA_W-1:0] data;
    src_desc_t         desc;
  } stage_beat_t;

  typedef struct packed {
    logic [SRC_W-1:0]  src;
    logic              first;
    logic [TIME_W-1:0] stamp;
    stage_beat_t       beat;
  } merged_beat_t;

  // ---------------------------------------------------------------------------
  // Completion queue
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CQ_ENQ  = 2'd0,
    CQ_BAD  = 2'd1,
    CQ_DROP = 2'd2
  } cq_kind_e;

  typedef struct packed {
    cq_kind_e                kind;
    in_outcome_e             outcome;
    err_e                    err;
    logic [WR_SEQ_W-1:0]     last_seq;
    logic [FLOW_W-1:0] flow;
    logic [CELL_W-1:0]       head;
    logic [PKT_CELLS_W-1:0]  cells;
    logic [SRC_W-1:0]        src;
    logic [CLASS_W-1:0]      cls;
    pkt_info_t               info;
  } cq_entry_t;

  // s precedes done in 16-bit serial-number order
  function automatic logic seq_before(input logic [WR_SEQ_W-1:0] s,
                                      input logic [WR_SEQ_W-1:0] done);
    logic [WR_SEQ_W-1:0] diff;
    diff = s - done;
    return diff[WR_SEQ_W-1];
  endfunction

endpackage
