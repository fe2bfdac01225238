// =============================================================================
// agt_flowq_pkg.sv : flow queue internal types
// =============================================================================

package agt_flowq_pkg;

  import agt_pkg::*;

  // ---------------------------------------------------------------------------
  // Output FIFO depths
  // ---------------------------------------------------------------------------
  // The event FIFO must cover every enqueue and dequeue between acceptance
  // and the event push (five at full rate) plus one queued event and the two
  // requests of the next slot, or the slot rate drops.
  localparam int unsigned EGR_DEPTH = 4;
  localparam int unsigned FEV_DEPTH = 8;
  localparam int unsigned FLUSH_DEPTH = 4;
  localparam int unsigned CREDIT_W = 4;

  // Cycles after a flush is accepted before i_flush_busy answers for its flow
  localparam int unsigned FLUSH_BUSY_LAT = 2;
  localparam int unsigned BUSY_CNT_W = 2;

  // Arrival times older than this are reported at this age
  localparam logic [TIME_W-1:0] AGE_LIMIT = TIME_W'(1) << 30;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OP_NONE  = 2'd0,
    OP_ENQ   = 2'd1,
    OP_DEQ   = 2'd2,
    OP_FLUSH = 2'd3
  } fq_op_e;

  // One operation on a flow record. busy_ok and mode are used by flush ops.
  typedef struct packed {
    fq_op_e                  kind;
    logic [FLOW_W-1:0] flow;
    flush_mode_e             mode;
    logic                    busy_ok;
  } fq_op_t;

  typedef struct packed {
    logic [CELL_W-1:0] head;
    logic [CELL_W-1:0] tail;
    logic              nonempty;
    logic              sched;
  } fq_rec_t;

  // Resolved record on its way to the flow record memory. head_pending marks
  // a pop whose new head is still being read from the packet-next memory.
  typedef struct packed {
    logic                    valid;
    logic [FLOW_W-1:0] flow;
    fq_rec_t                 rec;
    logic                    head_pending;
  } fq_result_t;

  // One flow event in the event pipeline. reserved marks an enqueue or
  // dequeue that holds an event FIFO credit; push marks an event to send.
  typedef struct packed {
    logic     push;
    logic     reserved;
    logic     from_deq;
    flow_ev_t ev;
  } fq_ev_stage_t;

  typedef enum logic {
    FQ_INIT = 1'b0,
    FQ_RUN  = 1'b1
  } fq_state_e;

  typedef enum logic [1:0] {
    FL_IDLE = 2'd0,
    FL_RUN  = 2'd1,
    FL_OUT  = 2'd2
  } fl_state_e;

endpackage
