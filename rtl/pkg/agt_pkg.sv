// =============================================================================
// agt_pkg.sv : shared widths, enums and structs
// =============================================================================

package agt_pkg;

  // ---------------------------------------------------------------------------
  // Fixed sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_SRC = 4;
  localparam int unsigned NUM_CLASS = 8;
  localparam int unsigned MAX_TIERS = 32;
  localparam int unsigned MAX_LISTS = NUM_CLASS * MAX_TIERS;
  localparam int unsigned CELL_BEATS = 4;
  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned CELL_BYTES = CELL_BEATS * BEAT_BYTES;
  localparam int unsigned STAGE_BEATS = 8;
  localparam int unsigned FRAME_GAP = 20;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned FLOW_W = 14;
  localparam int unsigned CELL_W = 13;
  localparam int unsigned CELL_CNT_W = CELL_W + 1;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned TIER_W = 5;
  localparam int unsigned LIST_W = CLASS_W + TIER_W;
  localparam int unsigned SRC_W = 2;
  localparam int unsigned PRIO_W = 3;
  localparam int unsigned VALUE_W = 32;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned BEAT_SEL_W = 2;
  localparam int unsigned PKT_CELLS_W = 7;
  localparam int unsigned PKT_BEATS_W = 9;
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned PACE_W = 24;
  localparam int unsigned PACE_FRAC_W = 12;
  localparam int unsigned RATE_W = 20;
  localparam int unsigned RATE_FRAC_W = 12;
  localparam int unsigned BURST_W = 20;
  localparam int unsigned WR_SEQ_W = 16;
  localparam int unsigned TUSER_IN_W = 32;
  localparam int unsigned TUSER_OUT_W = 5;
  localparam int unsigned APB_ADDR_W = 20;
  localparam int unsigned APB_DATA_W = 32;

  // ---------------------------------------------------------------------------
  // Fixed latencies between units
  // ---------------------------------------------------------------------------
  // Cell data read: request in cycle t, data valid in cycle t + CB_RD_LAT.
  localparam int unsigned CB_RD_LAT = 2;
  // Cell link read: request in cycle t, corrected link valid in t + CB_LINK_LAT.
  // The link pipeline is built to this value and the testbenches check it.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned CB_LINK_LAT = 2;
  /* verilator lint_on UNUSEDPARAM */
  // Admission: request in cycle t, response in cycle t + ADM_LAT.
  localparam int unsigned ADM_LAT = 2;

  // Release requesters at the admission release port
  localparam int unsigned NUM_REL = 3;
  localparam int unsigned REL_EGRESS = 0;
  localparam int unsigned REL_FLUSH = 1;
  localparam int unsigned REL_INGRESS = 2;

  // Packet-free requesters at the cell buffer
  localparam int unsigned NUM_FREE_PKT = 2;
  localparam int unsigned FREE_INGRESS = 0;
  localparam int unsigned FREE_FLUSH = 1;

  // Flow table copies on the configuration bus
  localparam int unsigned NUM_CFG = 3;
  localparam int unsigned CFG_ADMIT = 0;
  localparam int unsigned CFG_RANK = 1;
  localparam int unsigned CFG_PACE = 2;

  // Units with an initialization sweep
  localparam int unsigned NUM_INIT = 6;
  localparam int unsigned INIT_ADMIT = 0;
  localparam int unsigned INIT_CELLBUF = 1;
  localparam int unsigned INIT_FLOWQ = 2;
  localparam int unsigned INIT_RANK = 3;
  localparam int unsigned INIT_PACE = 4;
  localparam int unsigned INIT_TIERS = 5;

  // Units that report SECDED errors
  localparam int unsigned NUM_ECC = 4;
  localparam int unsigned ECC_CELLBUF = 0;
  localparam int unsigned ECC_FLOWQ = 1;
  localparam int unsigned ECC_TIERS = 2;
  localparam int unsigned ECC_PACE = 3;

  // Memories with SECDED, numbered as the MEM field of the ECC registers
  typedef enum logic [2:0] {
    MEM_FREE_LIST   = 3'd0,
    MEM_CELL_LINK   = 3'd1,
    MEM_FLOW_RECORD = 3'd2,
    MEM_PACKET_NEXT = 3'd3,
    MEM_TIER_NODE   = 3'd4,
    MEM_WHEEL_NODE  = 3'd5,
    MEM_WHEEL_SLOT  = 3'd6
  } ecc_mem_e;
  localparam int unsigned NUM_MEM = 7;

  // Widest codeword (tier node, 63 data bits), syndrome and address widths
  localparam int unsigned ECC_CODE_MAX_W = 72;
  localparam int unsigned ECC_SYND_W = 7;
  localparam int unsigned ECC_ADDR_W = 14;

  // Egress lead in beats: a pop is allowed while fewer decided beats are
  // unsent. It covers the 17 cycles from a sent beat to the first MAC beat of
  // the packet chosen after it at one beat per cycle, with three beats to
  // spare for a later dequeue slot.
  localparam int unsigned BUDGET_LEAD = 20;
  localparam int unsigned BUDGET_W = 11;

  // ---------------------------------------------------------------------------
  // Enums
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RANK_START_TAG  = 3'd0,
    RANK_FINISH_TAG = 3'd1,
    RANK_ARRIVAL    = 3'd2,
    RANK_PACING     = 3'd3,
    RANK_CONSTANT   = 3'd4
  } rank_prog_e;

  // Pool that a packet's cells are charged to. POOL_BEYOND is the lossless
  // fallback into shared-pool cells past the class threshold.
  typedef enum logic [1:0] {
    POOL_RESERVE  = 2'd0,
    POOL_SHARED   = 2'd1,
    POOL_HEADROOM = 2'd2,
    POOL_BEYOND   = 2'd3
  } pool_e;

  typedef enum logic [1:0] {
    ADM_ACCEPT          = 2'd0,
    ADM_DROP_CONGESTION = 2'd1,
    ADM_DROP_ERROR      = 2'd2
  } adm_verdict_e;

  // Packet errors, in the order of the error counter registers
  typedef enum logic [3:0] {
    ERR_NONE           = 4'd0,
    ERR_FLOW_RANGE     = 4'd1,
    ERR_FLOW_INVALID   = 4'd2,
    ERR_CLASS_DISABLED = 4'd3,
    ERR_CLASS_MISMATCH = 4'd4,
    ERR_FLUSHING       = 4'd5,
    ERR_LENGTH         = 4'd6,
    ERR_OVERLENGTH     = 4'd7,
    ERR_EARLY_LAST     = 4'd8,
    ERR_KEEP           = 4'd9
  } err_e;
  localparam int unsigned NUM_ERR = 10;

  typedef enum logic [1:0] {
    FEV_ACTIVATE = 2'd0,
    FEV_CONTINUE = 2'd1,
    FEV_IDLE     = 2'd2
  } flow_ev_kind_e;

  typedef enum logic [1:0] {
    CFG_WRITE     = 2'd0,
    CFG_READ      = 2'd1,
    CFG_FLUSH_SET = 2'd2,
    CFG_FLUSH_CLR = 2'd3
  } cfg_op_e;

  typedef enum logic {
    FLUSH_DISCARD = 1'b0,
    FLUSH_DRAIN   = 1'b1
  } flush_mode_e;

  typedef enum logic [1:0] {
    IN_ENQUEUED   = 2'd0,
    IN_DROP_CONG  = 2'd1,
    IN_DROP_ERROR = 2'd2
  } in_outcome_e;

  // ---------------------------------------------------------------------------
  // Source descriptor (TUSER of the first beat)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    ecn;
    logic [LEN_W-1:0]        len;
    logic [CLASS_W-1:0]      cls;
    logic [FLOW_W-1:0] flow;
  } src_desc_t;

  // MAC TUSER
  typedef struct packed {
    logic               aborted;
    logic               ce;
    logic [CLASS_W-1:0] cls;
  } mac_user_t;

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  typedef struct packed {
    pool_e                  pool;
    logic [SRC_W-1:0]       src;
    logic [CLASS_W-1:0]     cls;
    logic [PKT_CELLS_W-1:0] cells;
  } adm_charge_t;

  typedef struct packed {
    logic [SRC_W-1:0] src;
    src_desc_t        desc;
  } adm_req_t;

  typedef struct packed {
    adm_verdict_e verdict;
    err_e         err;
    logic         ce;
    adm_charge_t  charge;
  } adm_rsp_t;

  typedef struct packed {
    logic [NUM_CLASS-1:0][CELL_CNT_W-1:0] class_cells;
    logic [NUM_CLASS-1:0][CELL_CNT_W-1:0] hdrm_cells;
    logic [CELL_CNT_W-1:0]                shared_cells;
  } adm_occ_t;

  // ---------------------------------------------------------------------------
  // Packets
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LEN_W-1:0]  len;
    logic              ce;
    logic [TIME_W-1:0] arrival;
    adm_charge_t       charge;
  } pkt_info_t;

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [CELL_W-1:0]       head;
    pkt_info_t               info;
  } enq_req_t;

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [CELL_W-1:0]       head;
    pkt_info_t               info;
  } egr_desc_t;

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [CLASS_W-1:0] cls;
    logic [LEN_W-1:0] charged_len;
  } deq_req_t;

  // Sent with every dequeue. actual_len is 0 for an empty pop.
  typedef struct packed {
    logic [CLASS_W-1:0] cls;
    logic [LEN_W-1:0]   charged_len;
    logic [LEN_W-1:0]   actual_len;
    logic               empty;
  } refund_t;

  // ---------------------------------------------------------------------------
  // Cell buffer
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CELL_W-1:0]     cell_id;
    logic [BEAT_SEL_W-1:0] beat;
    logic [DATA_W-1:0]     data;
  } cb_wr_t;

  typedef struct packed {
    logic [CELL_W-1:0]     cell_id;
    logic [BEAT_SEL_W-1:0] beat;
  } cb_rd_t;

  typedef struct packed {
    logic [CELL_W-1:0] cell_id;
    logic [CELL_W-1:0] next;
  } cb_link_t;

  typedef struct packed {
    logic [CELL_W-1:0]      head;
    logic [PKT_CELLS_W-1:0] cells;
  } free_pkt_t;

  // ---------------------------------------------------------------------------
  // Scheduling events
  // ---------------------------------------------------------------------------
  typedef struct packed {
    flow_ev_kind_e           kind;
    logic [FLOW_W-1:0] flow;
    logic [LEN_W-1:0]        dep_len;
    logic [LEN_W-1:0]        head_len;
    logic [TIME_W-1:0]       head_arrival;
  } flow_ev_t;

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [LEN_W-1:0] len;
    logic [TIME_W-1:0] arrival;
    logic [TIME_W-1:0] eligible;
  } rank_req_t;

  typedef struct packed {
    logic [LIST_W-1:0] list;
    logic [FLOW_W-1:0] flow;
    logic [VALUE_W-1:0] value;
    logic [LEN_W-1:0] len;
  } tier_app_t;

  typedef struct packed {
    logic [PRIO_W-1:0]  prio_inv;
    logic [VALUE_W-1:0] value;
  } rank_t;

  typedef struct packed {
    rank_t             rank;
    logic [LIST_W-1:0] list;
  } pifo_entry_t;

  typedef struct packed {
    logic [LIST_W-1:0] list;
    logic [FLOW_W-1:0] flow;
    logic [VALUE_W-1:0] value;
    logic [LEN_W-1:0] len;
  } pop_ev_t;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               valid;
    logic               flushing;
    logic [CLASS_W-1:0] cls;
    logic [TIER_W-1:0]  tier;
    logic [PACE_W-1:0]  pace_interval;
  } flow_cfg_t;

  typedef struct packed {
    cfg_op_e                 op;
    logic [FLOW_W-1:0] flow;
    flow_cfg_t               data;
  } cfg_req_t;

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    flush_mode_e             mode;
  } flush_req_t;

  typedef struct packed {
    logic                  enable;
    logic [PRIO_W-1:0]     prio;
    logic                  lossless;
    rank_prog_e            prog;
    logic [3:0]            alpha_shift;
    logic [CELL_CNT_W-1:0] min_cells;
    logic [CELL_CNT_W-1:0] hdrm_cells;
    logic [CELL_CNT_W-1:0] ecn_cells;
    logic [CELL_CNT_W-1:0] xon_offset;
    logic [VALUE_W-1:0]    const_value;
    logic [RATE_W-1:0]     min_rate;
    logic [BURST_W-1:0]    min_burst;
    logic [RATE_W-1:0]     max_rate;
    logic [BURST_W-1:0]    max_burst;
  } class_cfg_t;

  typedef struct packed {
    logic [RATE_W-1:0]  max_rate;
    logic [BURST_W-1:0] max_burst;
  } port_cfg_t;

  // ---------------------------------------------------------------------------
  // Statistics events
  // ---------------------------------------------------------------------------
  typedef struct packed {
    in_outcome_e        outcome;
    err_e               err;
    logic               ce;
    logic [SRC_W-1:0]   src;
    logic [CLASS_W-1:0] cls;
    logic [LEN_W-1:0]   len;
  } in_stat_t;

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [CLASS_W-1:0]      cls;
    logic [LEN_W-1:0]        len;
    logic                    aborted;
  } out_stat_t;

  // ---------------------------------------------------------------------------
  // Memory errors and cell audit
  // ---------------------------------------------------------------------------
  // Injection: flip is XORed into the codeword of the next write of mem.
  typedef struct packed {
    logic                      armed;
    ecc_mem_e                  mem;
    logic [ECC_CODE_MAX_W-1:0] flip;
  } ecc_inject_t;

  // Error seen on a decoded read of one memory, valid for one cycle
  typedef struct packed {
    logic                  corr;
    logic                  fatal;
    logic [ECC_ADDR_W-1:0] addr;
    logic [ECC_SYND_W-1:0] syndrome;
  } ecc_capt_t;

  // Cell audit report. The fault fields are one-cycle pulses; the two counts
  // describe the same cycle.
  typedef struct packed {
    logic                  double_free;
    logic [CELL_W-1:0]     free_cell;
    logic                  double_alloc;
    logic [CELL_W-1:0]     alloc_cell;
    logic [CELL_CNT_W-1:0] list_cells;
    logic [CELL_CNT_W-1:0] owned_cells;
  } audit_rpt_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // a precedes b in serial-number order
  function automatic logic serial_lt(input logic [31:0] a, input logic [31:0] b);
    return 1'((a - b) >> 31);
  endfunction

  function automatic logic [PKT_CELLS_W-1:0] len_cells(input logic [LEN_W-1:0] len);
    logic [LEN_W:0] sum;
    sum = {1'b0, len} + (LEN_W + 1)'(CELL_BYTES - 1);
    return PKT_CELLS_W'(sum >> 8);
  endfunction

  function automatic logic [PKT_BEATS_W-1:0] len_beats(input logic [LEN_W-1:0] len);
    logic [LEN_W:0] sum;
    sum = {1'b0, len} + (LEN_W + 1)'(BEAT_BYTES - 1);
    return PKT_BEATS_W'(sum >> 6);
  endfunction

endpackage
