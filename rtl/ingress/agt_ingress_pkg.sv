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

  // Data slots per source. A beat keeps its slot from its write into the
  // staging RAM until the cell buffer takes it, so a source can have its
  // staged beats, the merged beat queue and the write output register in
  // flight at once.
  localparam int unsigned SLOTS = 16;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned STAGE_ADDR_W = SRC_W + SLOT_W;
  localparam int unsigned BYTE_SEL_W = $clog2(BEAT_BYTES);

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  // TKEEP reduced to what the length check compares. A keep of the low n
  // bytes has prefix set and bytes = n mod 64.
  typedef struct packed {
    logic                  full;
    logic                  prefix;
    logic [BYTE_SEL_W-1:0] bytes;
  } keep_code_t;

  typedef struct packed {
    logic       last;
    keep_code_t keep;
    src_desc_t  desc;
  } stage_beat_t;

  typedef struct packed {
    logic [SRC_W-1:0]  src;
    logic [SLOT_W-1:0] slot;
    logic              first;
    logic [TIME_W-1:0] stamp;
    stage_beat_t       beat;
  } merged_beat_t;

  // ---------------------------------------------------------------------------
  // Write contexts
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CTX_IDLE,
    CTX_WRITE,
    CTX_DISCARD
  } ctx_state_e;

  typedef struct packed {
    logic [CELL_W-1:0]       cur_cell;
    logic [CELL_W-1:0]       head;
    logic [BEAT_SEL_W-1:0]   offset;
    logic [PKT_BEATS_W-1:0]  beats;
    logic [PKT_BEATS_W-1:0]  exp_beats;
    logic [PKT_CELLS_W-1:0]  cells;
    logic [LEN_W-1:0]        len;
    logic [FLOW_W-1:0] flow;
    logic                    ce;
    adm_charge_t             charge;
  } ctx_t;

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

  // ---------------------------------------------------------------------------
  // Functions
  // ---------------------------------------------------------------------------
  // s precedes done in 16-bit serial-number order
  function automatic logic seq_before(input logic [WR_SEQ_W-1:0] s,
                                      input logic [WR_SEQ_W-1:0] done);
    logic [WR_SEQ_W-1:0] diff;
    diff = s - done;
    return diff[WR_SEQ_W-1];
  endfunction

  function automatic keep_code_t keep_encode(input logic [KEEP_W-1:0] keep);
    keep_code_t code;
    code.full   = &keep;
    code.prefix = (keep[KEEP_W-1:1] & ~keep[KEEP_W-2:0]) == '0;
    code.bytes  = '0;
    for (int b = KEEP_W - 1; b >= 0; b--) begin
      if (!keep[b]) begin
        code.bytes = BYTE_SEL_W'(b);
      end
    end
    return code;
  endfunction

endpackage
