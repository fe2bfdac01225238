// =============================================================================
// agt_csr_pkg.sv : register map constants and decode types
// =============================================================================

package agt_csr_pkg;

  import agt_pkg::*;

  // ---------------------------------------------------------------------------
  // Map
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ID_VALUE = 32'h4147_5401;
  localparam int unsigned CNT_W = 48;
  localparam int unsigned CNT_HI_W = CNT_W - APB_DATA_W;
  localparam int unsigned ERR_CNT_W = 32;
  localparam int unsigned WORD_W = 6;
  localparam logic [LEN_W-1:0] MTU_RESET = LEN_W'(9216);
  localparam logic [CELL_CNT_W-1:0] ECN_RESET = '1;

  // Global words (byte address bits 7:2)
  localparam logic [WORD_W-1:0] G_ID = 6'd0;
  localparam logic [WORD_W-1:0] G_STATUS = 6'd1;
  localparam logic [WORD_W-1:0] G_IRQ_STATUS = 6'd2;
  localparam logic [WORD_W-1:0] G_IRQ_ENABLE = 6'd3;
  localparam logic [WORD_W-1:0] G_FLOW_COUNT = 6'd4;
  localparam logic [WORD_W-1:0] G_MTU = 6'd5;
  localparam logic [WORD_W-1:0] G_SHARED_CELLS = 6'd6;
  localparam logic [WORD_W-1:0] G_PORT_RATE = 6'd7;
  localparam logic [WORD_W-1:0] G_PORT_BURST = 6'd8;
  localparam logic [WORD_W-1:0] G_FLUSH_CTRL = 6'd9;
  localparam logic [WORD_W-1:0] G_ECC_CORR = 6'd10;
  localparam logic [WORD_W-1:0] G_FREE_CELLS = 6'd11;
  localparam logic [WORD_W-1:0] G_SHARED_USED = 6'd12;
  localparam logic [WORD_W-1:0] G_TIME = 6'd13;
  localparam logic [WORD_W-1:0] G_ERR_BASE = 6'd16;
  localparam logic [WORD_W-1:0] G_ECC_FATAL = 6'd32;
  localparam logic [WORD_W-1:0] G_ECC_INJECT = 6'd33;
  localparam logic [WORD_W-1:0] G_ECC_CORR_CAPT = 6'd34;
  localparam logic [WORD_W-1:0] G_ECC_FATAL_CAPT = 6'd35;
  localparam logic [WORD_W-1:0] G_AUDIT_CTRL = 6'd40;
  localparam logic [WORD_W-1:0] G_AUDIT_STATUS = 6'd41;
  localparam logic [WORD_W-1:0] G_AUDIT_CELL = 6'd42;
  localparam logic [WORD_W-1:0] G_AUDIT_COUNT = 6'd43;
  localparam logic [WORD_W-1:0] G_AUDIT_FREE = 6'd44;
  localparam logic [WORD_W-1:0] G_AUDIT_OWNED = 6'd45;
  localparam logic [WORD_W-1:0] G_AUDIT_CHARGED = 6'd46;

  // Class block words (byte address bits 5:2)
  localparam logic [WORD_W-1:0] C_CFG = 6'd0;
  localparam logic [WORD_W-1:0] C_MIN_CELLS = 6'd1;
  localparam logic [WORD_W-1:0] C_HDRM_CELLS = 6'd2;
  localparam logic [WORD_W-1:0] C_ECN_CELLS = 6'd3;
  localparam logic [WORD_W-1:0] C_XON_OFFSET = 6'd4;
  localparam logic [WORD_W-1:0] C_CONST_VALUE = 6'd5;
  localparam logic [WORD_W-1:0] C_MIN_RATE = 6'd6;
  localparam logic [WORD_W-1:0] C_MIN_BURST = 6'd7;
  localparam logic [WORD_W-1:0] C_MAX_RATE = 6'd8;
  localparam logic [WORD_W-1:0] C_MAX_BURST = 6'd9;
  localparam logic [WORD_W-1:0] C_OCC_CELLS = 6'd10;
  localparam logic [WORD_W-1:0] C_HDRM_USED = 6'd11;

  // Counters of one class block and one source block
  localparam int unsigned NUM_CLASS_CNT = 7;
  localparam int unsigned NUM_SRC_CNT = 4;
  localparam int unsigned CNT_SEL_W = 3;

  localparam logic [CNT_SEL_W-1:0] CC_PKTS_IN = 3'd0;
  localparam logic [CNT_SEL_W-1:0] CC_BYTES_IN = 3'd1;
  localparam logic [CNT_SEL_W-1:0] CC_PKTS_OUT = 3'd2;
  localparam logic [CNT_SEL_W-1:0] CC_BYTES_OUT = 3'd3;
  localparam logic [CNT_SEL_W-1:0] CC_DROPS = 3'd4;
  localparam logic [CNT_SEL_W-1:0] CC_CE_MARKS = 3'd5;
  localparam logic [CNT_SEL_W-1:0] CC_XOFF = 3'd6;

  localparam logic [CNT_SEL_W-1:0] SC_PKTS_IN = 3'd0;
  localparam logic [CNT_SEL_W-1:0] SC_BYTES_IN = 3'd1;
  localparam logic [CNT_SEL_W-1:0] SC_DROPS = 3'd2;
  localparam logic [CNT_SEL_W-1:0] SC_ERR_DROPS = 3'd3;

  // Register fields
  localparam int unsigned ST_INIT_DONE = 0;
  localparam int unsigned ST_FATAL = 1;
  localparam int unsigned ST_FLUSH_BUSY = 2;
  localparam int unsigned ST_FLUSH_DONE = 3;

  localparam int unsigned IRQ_W = 5;
  localparam int unsigned IRQ_ECC_CORR = 0;
  localparam int unsigned IRQ_ECC_FATAL = 1;
  localparam int unsigned IRQ_FLUSH_DONE = 2;
  localparam int unsigned IRQ_AUDIT = 3;
  localparam int unsigned IRQ_AUDIT_DONE = 4;

  // ECC_INJECT and the capture registers
  localparam int unsigned INJ_MEM_LSB = 0;
  localparam int unsigned INJ_DOUBLE = 7;
  localparam int unsigned INJ_BIT_LSB = 8;
  localparam int unsigned INJ_BIT2_LSB = 16;
  localparam int unsigned INJ_ARM = 31;
  localparam int unsigned CAPT_ADDR_LSB = 0;
  localparam int unsigned CAPT_SYND_LSB = 16;
  localparam int unsigned CAPT_MEM_LSB = 24;
  localparam int unsigned CAPT_VALID = 31;

  // Audit registers
  localparam int unsigned AUD_CHECK = 0;
  localparam int unsigned AUD_IDLE = 1;
  localparam int unsigned AUD_DOUBLE_FREE = 0;
  localparam int unsigned AUD_DOUBLE_ALLOC = 1;
  localparam int unsigned AUD_LOST = 2;
  localparam int unsigned AUD_CHECK_DONE = 8;
  localparam int unsigned AUD_CELL_ALLOC = 16;
  localparam int unsigned AUD_CELL_VALID = 31;
  localparam int unsigned AUD_CNT_W = 16;
  localparam int unsigned CHARGED_W = CELL_CNT_W + 3;

  // INV_WEIGHT values at or above 2^WEIGHT_LIMIT_W are refused
  localparam int unsigned WEIGHT_LIMIT_W = 13;

  localparam int unsigned FLUSH_MODE_BIT = 16;
  localparam int unsigned FLOW_CFG_FLUSH = 9;

  // ---------------------------------------------------------------------------
  // Decoded access
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RGN_NONE      = 3'd0,
    RGN_GLOBAL    = 3'd1,
    RGN_CLASS     = 3'd2,
    RGN_CLASS_CNT = 3'd3,
    RGN_SRC_CNT   = 3'd4,
    RGN_TIER      = 3'd5,
    RGN_FLOW      = 3'd6,
    RGN_FLOW_CNT  = 3'd7
  } csr_region_e;

  // index holds the class, source, list ({class, tier}) or flow. For the
  // counter regions word[0] selects the high half and word[3:1] the counter;
  // for the flow regions word[0] selects the second word.
  typedef struct packed {
    csr_region_e           region;
    logic [FLOW_W-1:0]     index;
    logic [WORD_W-1:0]     word;
    logic                  write;
    logic [APB_DATA_W-1:0] wdata;
  } csr_req_t;

endpackage
