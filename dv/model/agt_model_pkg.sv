// =============================================================================
// agt_model_pkg.sv : reference model of the packet path
// =============================================================================
package agt_model_pkg;

  // ---------------------------------------------------------------------------
  // Sizes and codes
  // ---------------------------------------------------------------------------
  localparam int NUM_SRC    = 4;
  localparam int NUM_CLASS  = 8;
  localparam int BEAT_BYTES = 64;
  localparam int CELL_BYTES = 256;
  localparam int MAX_FLOWS  = 16384;
  localparam int MAX_TIERS  = 32;
  localparam int MTU_RESET  = 9216;
  localparam int ECN_RESET  = 'h3FFF;

  // INV_WEIGHT holds 0 to INV_WEIGHT_MAX, reset 1
  localparam int INV_WEIGHT_MAX   = 8191;
  localparam int INV_WEIGHT_RESET = 1;

  typedef enum int {
    START_TAG  = 0,
    FINISH_TAG = 1,
    ARRIVAL    = 2,
    PACING     = 3,
    CONSTANT   = 4
  } agt_rank_e;

  typedef enum int {
    DISCARD = 0,
    DRAIN   = 1
  } agt_flush_e;

  typedef enum int {
    ERR_NONE           = 0,
    ERR_FLOW_RANGE     = 1,
    ERR_FLOW_INVALID   = 2,
    ERR_CLASS_DISABLED = 3,
    ERR_CLASS_MISMATCH = 4,
    ERR_FLUSHING       = 5,
    ERR_LENGTH         = 6,
    ERR_OVERLENGTH     = 7,
    ERR_EARLY_LAST     = 8,
    ERR_KEEP           = 9
  } agt_err_e;

  typedef enum int {
    POOL_NONE,
    POOL_RESERVE,
    POOL_SHARED,
    POOL_HEADROOM,
    POOL_BEYOND,
    POOL_DROP,
    POOL_HOLD
  } agt_pool_e;

  typedef enum int {
    FATE_PENDING,
    FATE_SENT,
    FATE_SKIPPED,
    FATE_DROPPED,
    FATE_ERROR,
    FATE_DISCARDED,
    FATE_ABORTED,
    FATE_RESET
  } agt_fate_e;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int unsigned REG_ID             = 'h00000;
  localparam int unsigned REG_STATUS         = 'h00004;
  localparam int unsigned REG_IRQ_STATUS     = 'h00008;
  localparam int unsigned REG_IRQ_ENABLE     = 'h0000C;
  localparam int unsigned REG_FLOW_COUNT     = 'h00010;
  localparam int unsigned REG_MTU            = 'h00014;
  localparam int unsigned REG_SHARED_CELLS   = 'h00018;
  localparam int unsigned REG_PORT_MAX_RATE  = 'h0001C;
  localparam int unsigned REG_PORT_MAX_BURST = 'h00020;
  localparam int unsigned REG_FLUSH_CTRL     = 'h00024;
  localparam int unsigned REG_ECC_CORR_COUNT = 'h00028;
  localparam int unsigned REG_FREE_CELLS     = 'h0002C;
  localparam int unsigned REG_SHARED_USED    = 'h00030;
  localparam int unsigned REG_TIME           = 'h00034;
  localparam int unsigned REG_ERR_COUNT      = 'h00040;
  localparam int unsigned REG_ECC_FATAL_COUNT = 'h00080;
  localparam int unsigned REG_ECC_INJECT     = 'h00084;
  localparam int unsigned REG_ECC_CORR_CAPT  = 'h00088;
  localparam int unsigned REG_ECC_FATAL_CAPT = 'h0008C;
  localparam int unsigned REG_AUDIT_CTRL     = 'h000A0;
  localparam int unsigned REG_AUDIT_STATUS   = 'h000A4;
  localparam int unsigned REG_AUDIT_CELL     = 'h000A8;
  localparam int unsigned REG_AUDIT_COUNT    = 'h000AC;
  localparam int unsigned REG_AUDIT_FREE     = 'h000B0;
  localparam int unsigned REG_AUDIT_OWNED    = 'h000B4;
  localparam int unsigned REG_AUDIT_CHARGED  = 'h000B8;

  localparam int unsigned CLASS_BASE         = 'h01000;
  localparam int unsigned CLASS_COUNTER_BASE = 'h02000;
  localparam int unsigned SOURCE_COUNTER_BASE = 'h03000;
  localparam int unsigned TIER_BASE          = 'h04000;
  localparam int unsigned FLOW_BASE          = 'h40000;
  localparam int unsigned FLOW_BYTES_BASE    = 'h80000;
  localparam int unsigned BLOCK_STRIDE       = 'h40;

  localparam int unsigned CLS_CFG            = 'h00;
  localparam int unsigned CLS_MIN_CELLS      = 'h04;
  localparam int unsigned CLS_HDRM_CELLS     = 'h08;
  localparam int unsigned CLS_ECN_CELLS      = 'h0C;
  localparam int unsigned CLS_XON_OFFSET     = 'h10;
  localparam int unsigned CLS_CONST_VALUE    = 'h14;
  localparam int unsigned CLS_MIN_RATE       = 'h18;
  localparam int unsigned CLS_MIN_BURST      = 'h1C;
  localparam int unsigned CLS_MAX_RATE       = 'h20;
  localparam int unsigned CLS_MAX_BURST      = 'h24;
  localparam int unsigned CLS_OCC_CELLS      = 'h28;
  localparam int unsigned CLS_HDRM_USED      = 'h2C;

  localparam int unsigned CNT_PKTS_IN        = 'h00;
  localparam int unsigned CNT_BYTES_IN       = 'h08;
  localparam int unsigned CNT_PKTS_OUT       = 'h10;
  localparam int unsigned CNT_BYTES_OUT      = 'h18;
  localparam int unsigned CNT_DROPS          = 'h20;
  localparam int unsigned CNT_CE_MARKS       = 'h28;
  localparam int unsigned CNT_XOFF_EVENTS    = 'h30;
  localparam int unsigned SRC_PKTS_IN        = 'h00;
  localparam int unsigned SRC_BYTES_IN       = 'h08;
  localparam int unsigned SRC_DROPS          = 'h10;
  localparam int unsigned SRC_ERR_DROPS      = 'h18;

  localparam int unsigned ID_VALUE           = 32'h4147_5401;

  localparam int unsigned STATUS_INIT_DONE   = 0;
  localparam int unsigned STATUS_FATAL       = 1;
  localparam int unsigned STATUS_FLUSH_BUSY  = 2;
  localparam int unsigned STATUS_FLUSH_DONE  = 3;

  localparam int unsigned IRQ_ECC_CORR       = 0;
  localparam int unsigned IRQ_ECC_FATAL      = 1;
  localparam int unsigned IRQ_FLUSH_DONE     = 2;
  localparam int unsigned IRQ_AUDIT          = 3;
  localparam int unsigned IRQ_AUDIT_DONE     = 4;
  localparam int unsigned IRQ_ALL            = 'h1F;

  localparam int unsigned AUDIT_CHECK        = 0;
  localparam int unsigned AUDIT_IDLE         = 1;
  localparam int unsigned AUDIT_DOUBLE_FREE  = 0;
  localparam int unsigned AUDIT_DOUBLE_ALLOC = 1;
  localparam int unsigned AUDIT_LOST         = 2;
  localparam int unsigned AUDIT_CHECK_DONE   = 8;

  // ---------------------------------------------------------------------------
  // Memories with SECDED
  // ---------------------------------------------------------------------------
  typedef enum int {
    MEM_FREE_LIST   = 0,
    MEM_CELL_LINK   = 1,
    MEM_FLOW_RECORD = 2,
    MEM_PACKET_NEXT = 3,
    MEM_TIER_NODE   = 4,
    MEM_WHEEL_NODE  = 5,
    MEM_WHEEL_SLOT  = 6
  } agt_mem_e;

  localparam int NUM_MEMS = 7;

  // Codeword widths at the default and the reduced size
  localparam int CODE_BITS_DEFAULT [NUM_MEMS] = '{19, 19, 35, 19, 71, 20, 36};
  localparam int CODE_BITS_REDUCED [NUM_MEMS] = '{19, 19, 28, 15, 71, 15, 27};

  // Wheel of the pacing unit, the same at both sizes
  localparam int WHEEL_SLOTS_RESET = 4096;
  localparam int SLOT_CYCLES_RESET = 256;

  // Fields of ECC_INJECT and of the capture registers
  function automatic logic [31:0] ecc_inject_word(int mem, bit double_flip, int bit1, int bit2, bit arm);
    return {arm, 8'h0, 7'(bit2), 1'b0, 7'(bit1), double_flip, 4'h0, 3'(mem)};
  endfunction

  typedef struct {
    bit valid;
    int mem;
    int syndrome;
    int addr;
  } agt_ecc_capture_t;

  function automatic agt_ecc_capture_t ecc_capture(logic [31:0] word);
    agt_ecc_capture_t c;
    c.valid    = word[31];
    c.mem      = word[26:24];
    c.syndrome = word[22:16];
    c.addr     = word[13:0];
    return c;
  endfunction

  // Bit 0 is the overall parity and bits 1 up are Hamming positions, so the
  // syndrome of a set of flips is the exclusive OR of their positions
  function automatic int ecc_syndrome(int bit1, int bit2 = -1);
    return (bit2 < 0) ? bit1 : (bit1 ^ bit2);
  endfunction

  typedef struct {
    logic [31:0] status;
    int          free_cells;
    int          owned;
    int          charged;
    logic [31:0] fault_cell;
    logic [31:0] count;
  } agt_audit_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int beats_of(int len);
    return (len <= 0) ? 1 : (len + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic int cells_of(int len);
    return (len + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  // Byte enables that a correct source drives on beat `beat` of a packet
  function automatic logic [63:0] keep_of(int len, int beat);
    int rem;
    if (beat < beats_of(len) - 1) return '1;
    rem = len % BEAT_BYTES;
    return (rem == 0) ? '1 : ((64'd1 << rem) - 64'd1);
  endfunction

  function automatic logic [63:0] mix64(logic [63:0] x);
    x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
    x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
    return x ^ (x >> 31);
  endfunction

  // Payload of one beat. Bytes 0 to 3 of the first beat carry the packet uid
  // so that the scoreboard can name a packet of four bytes or more directly.
  function automatic logic [511:0] beat_data(int unsigned uid, int beat);
    logic [511:0] data;
    for (int w = 0; w < 8; w++)
      data[w*64 +: 64] = mix64({uid, 16'(beat), 16'(w)} + 64'h9E3779B97F4A7C15);
    if (beat == 0) data[31:0] = uid;
    return data;
  endfunction

  // Unit conversions of the register tasks
  function automatic int unsigned mbps_to_interval(real mbps);
    if (mbps <= 0.0) return 0;
    return int'(400.0e6 * 4096.0 / (mbps * 1.0e6 / 8.0));
  endfunction

  function automatic int unsigned gbps_to_rate(real gbps);
    if (gbps <= 0.0) return 0;
    return int'(gbps * 1.0e9 / 8.0 / 400.0e6 * 4096.0);
  endfunction

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------
  class agt_rng;
    logic [63:0] state;

    function new(longint unsigned seed);
      state = mix64(seed + 64'h2545F4914F6CDD1D);
      if (state == 0) state = 1;
    endfunction

    function logic [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545F4914F6CDD1D;
    endfunction

    // Uniform in lo..hi, both included
    function int range(int lo, int hi);
      logic [63:0] span;
      if (hi <= lo) return lo;
      span = 64'(hi - lo) + 1;
      return lo + int'(next() % span);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Packet record
  // ---------------------------------------------------------------------------
  class agt_pkt;
    int unsigned uid;
    int          src;
    int          flow;
    int          cls;
    int          len;
    bit          ecn;
    logic [31:0] tuser;

    // injected beat fault
    agt_err_e    fault;
    int          fault_beat;
    int          beats;

    // expectation
    agt_err_e    exp_err;
    bit          exact;
    agt_pool_e   exp_pool;
    bit          exp_ce;
    bit          lossless;
    bit          may_discard;
    bit          must_discard;
    bit          force_start;

    // admission registers in force at the first beat
    int          cfg_min;
    int          cfg_alpha;
    int          cfg_ecn;
    int          cfg_shared;
    int          epoch;

    // observation
    longint      t_first;
    longint      t_last;
    longint      t_out_first;
    longint      t_out_last;
    longint      t_release;
    agt_fate_e   fate;
    bit          ce;
    agt_pkt      passed_by;
    longint      src_beat_first;
    longint      src_beat_last;
    bit          maybe_held;
    int          abort_beats;

    function new(int unsigned uid, int src, int flow, int cls, int len, bit ecn);
      this.uid      = uid;
      this.src      = src;
      this.flow     = flow;
      this.cls      = cls;
      this.len      = len;
      this.ecn      = ecn;
      this.fault    = ERR_NONE;
      this.exp_err  = ERR_NONE;
      this.exp_pool = POOL_NONE;
      this.fate     = FATE_PENDING;
      this.t_first  = -1;
      this.t_last   = -1;
      this.t_release = -1;
      this.beats    = beats_of(len);
      set_descriptor(flow, cls, len, ecn);
    endfunction

    function void set_descriptor(int flow, int cls, int len, bit ecn);
      tuser = {ecn, 14'(len), 3'(cls), 14'(flow)};
    endfunction

    // Beats on the wire once a fault is applied
    function void inject(agt_err_e code, int beat);
      fault      = code;
      fault_beat = beat;
      case (code)
        ERR_OVERLENGTH: beats = beats_of(len) + 1 + beat;
        ERR_EARLY_LAST: beats = beat + 1;
        default:        beats = beats_of(len);
      endcase
    endfunction

    function logic [63:0] wire_keep(int beat);
      if (fault == ERR_KEEP && beat == fault_beat) begin
        logic [63:0] good = keep_of(len, beat);
        case (uid % 3)
          0:       return good ^ (64'd1 << (uid % 64));
          1:       return (good == '1) ? 64'h7FFF_FFFF_FFFF_FFFF : ~good;
          default: return '0;
        endcase
      end
      if (beat >= beats_of(len)) return '1;
      if (fault == ERR_EARLY_LAST) return '1;
      return keep_of(len, beat);
    endfunction

    function string image();
      return $sformatf("uid %0d src %0d flow %0d class %0d len %0d", uid, src, flow, cls, len);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Register mirror
  // ---------------------------------------------------------------------------
  class agt_model_cfg;
    int flows;
    int cells;
    int tiers;

    int flow_count;
    int mtu;
    int shared_cells;

    bit cls_enable [NUM_CLASS];
    int prio       [NUM_CLASS];
    bit lossless   [NUM_CLASS];
    int rank       [NUM_CLASS];
    int alpha      [NUM_CLASS];
    int min_cells  [NUM_CLASS];
    int hdrm_cells [NUM_CLASS];
    int ecn_cells  [NUM_CLASS];
    int xon_offset [NUM_CLASS];
    int unsigned const_value [NUM_CLASS];
    int inv_weight [NUM_CLASS][MAX_TIERS];

    bit flow_valid [];
    int flow_cls   [];
    int flow_tier  [];
    bit flushing   [];

    function new(int flows, int cells, int tiers);
      this.flows = flows;
      this.cells = cells;
      this.tiers = tiers;
      flow_valid = new[MAX_FLOWS];
      flow_cls   = new[MAX_FLOWS];
      flow_tier  = new[MAX_FLOWS];
      flushing   = new[MAX_FLOWS];
      reset();
    endfunction

    function void reset();
      flow_count   = flows;
      mtu          = MTU_RESET;
      shared_cells = cells;
      for (int c = 0; c < NUM_CLASS; c++) begin
        cls_enable[c] = 0;
        prio[c]       = 0;
        lossless[c]   = 0;
        rank[c]       = 0;
        alpha[c]      = 0;
        min_cells[c]  = 0;
        hdrm_cells[c] = 0;
        ecn_cells[c]  = ECN_RESET;
        xon_offset[c] = 0;
        const_value[c] = 0;
        for (int t = 0; t < MAX_TIERS; t++) inv_weight[c][t] = INV_WEIGHT_RESET;
      end
      for (int f = 0; f < MAX_FLOWS; f++) begin
        flow_valid[f] = 0;
        flow_cls[f]   = 0;
        flow_tier[f]  = 0;
        flushing[f]   = 0;
      end
    endfunction

    // Code width of a memory at this build's size
    function int code_bits(int mem);
      if (flows == 16384 && cells == 8192 && tiers == 32) return CODE_BITS_DEFAULT[mem];
      if (flows == 1024 && cells == 1024 && tiers == 4) return CODE_BITS_REDUCED[mem];
      return -1;
    endfunction

    function int shared_formula();
      int total = cells;
      for (int c = 0; c < NUM_CLASS; c++) total -= min_cells[c] + hdrm_cells[c];
      return (total < 0) ? 0 : total;
    endfunction

    // A CLASS_CFG write is refused when it leaves two enabled classes of one
    // priority with different programs, or two enabled tag classes together.
    function bit class_cfg_refused(int cls, bit enable, int prio_new, int rank_new);
      if (rank_new > CONSTANT) return 1;
      if (!enable) return 0;
      for (int c = 0; c < NUM_CLASS; c++) begin
        if (c == cls || !cls_enable[c] || prio[c] != prio_new) continue;
        if (rank[c] != rank_new) return 1;
        if (rank_new == START_TAG || rank_new == FINISH_TAG) return 1;
      end
      return 0;
    endfunction

    // CONSTANT values lie in 0 to 2^31 - 1, so a write with bit 31 set is
    // refused and the class keeps its value
    function bit const_value_refused(logic [31:0] value);
      return value[31];
    endfunction

    // L x INV_WEIGHT stays below 2^27, so a write with any of bits 15:13 set
    // is refused and the tier keeps its weight. Bits 31:16 are unused.
    function bit inv_weight_refused(logic [31:0] value);
      return value[15:13] != 0;
    endfunction

    // First failing descriptor check, 0 when the packet passes
    function agt_err_e check_descriptor(int flow, int cls, int len);
      if (flow >= flow_count || flow >= flows) return ERR_FLOW_RANGE;
      if (!flow_valid[flow])                    return ERR_FLOW_INVALID;
      if (!cls_enable[cls])                     return ERR_CLASS_DISABLED;
      if (flow_cls[flow] != cls)                return ERR_CLASS_MISMATCH;
      if (flushing[flow])                       return ERR_FLUSHING;
      if (len == 0 || len > mtu)                return ERR_LENGTH;
      return ERR_NONE;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Admission model
  // ---------------------------------------------------------------------------
  // Exact when packets are admitted and released one at a time in a known
  // order. The scoreboard only uses it where a test makes the order known.
  // A lossless packet that passes the source hold always finds a pool, so
  // POOL_HOLD from admit() marks a packet the hold should have stopped.
  class agt_model_admit;
    agt_model_cfg cfg;

    int reserve_occ [NUM_CLASS];
    int shared_occ  [NUM_CLASS];
    int occ         [NUM_CLASS];
    int hdrm_used   [NUM_CLASS];
    int hdrm_src    [NUM_SRC][NUM_CLASS];
    bit xoff        [NUM_SRC][NUM_CLASS];
    int xoff_events [NUM_CLASS];
    int shared_used;

    function new(agt_model_cfg cfg);
      this.cfg = cfg;
      reset();
    endfunction

    function void reset();
      shared_used = 0;
      for (int c = 0; c < NUM_CLASS; c++) begin
        reserve_occ[c] = 0;
        shared_occ[c]  = 0;
        occ[c]         = 0;
        hdrm_used[c]   = 0;
        xoff_events[c] = 0;
        for (int s = 0; s < NUM_SRC; s++) begin
          hdrm_src[s][c] = 0;
          xoff[s][c]     = 0;
        end
      end
    endfunction

    // Source hold of a lossless first beat of class c and length len, with
    // the cells of the packets merged in the three cycles before it that may
    // be charged to class c (pending_own) or only to the shared pool
    // (pending_other). The beat waits unless one pool has room for its own
    // cells. A lossy beat, a beat of a disabled class, or one whose length
    // fails the descriptor check, is never held.
    function bit held(int c, int len, int pending_own = 0, int pending_other = 0);
      int n = cells_of(len);
      if (!cfg.lossless[c] || !cfg.cls_enable[c] || len == 0 || len > cfg.mtu) return 0;
      return cfg.min_cells[c] - reserve_occ[c] - pending_own < n &&
             cfg.hdrm_cells[c] - hdrm_used[c] - pending_own < n &&
             cfg.shared_cells - shared_used - pending_own - pending_other < n;
    endfunction

    // A lossless packet larger than every pool limit of its class is held
    // even with the pools empty, until a limit is raised, the MTU register is
    // lowered below its length or the class loses LOSSLESS or ENABLE
    function bit never_fits(int c, int len);
      int n = cells_of(len);
      if (!cfg.lossless[c] || !cfg.cls_enable[c] || len == 0 || len > cfg.mtu) return 0;
      return n > cfg.min_cells[c] && n > cfg.hdrm_cells[c] && n > cfg.shared_cells;
    endfunction

    function int threshold(int c);
      int free_shared = cfg.shared_cells - shared_used;
      if (free_shared < 0) free_shared = 0;
      return free_shared >> cfg.alpha[c];
    endfunction

    // Pool the packet is charged to, with the CE mark, and the state updated
    function agt_pool_e admit(agt_pkt p);
      int n = cells_of(p.len);
      int c = p.cls;
      int s = p.src;
      agt_pool_e pool;
      int occ_before = occ[c];

      // A pair in XOFF tries the headroom ahead of the usual order
      if (cfg.lossless[c] && xoff[s][c] && hdrm_used[c] + n <= cfg.hdrm_cells[c])
        pool = POOL_HEADROOM;
      else if (reserve_occ[c] + n <= cfg.min_cells[c])
        pool = POOL_RESERVE;
      else if (shared_occ[c] + n <= threshold(c))
        pool = POOL_SHARED;
      else if (!cfg.lossless[c])
        pool = POOL_DROP;
      else if (xoff[s][c])
        pool = (shared_used + n <= cfg.shared_cells) ? POOL_BEYOND : POOL_HOLD;
      else begin
        xoff[s][c] = 1;
        xoff_events[c]++;
        pool = POOL_HEADROOM;
      end

      if (pool == POOL_HEADROOM && hdrm_used[c] + n > cfg.hdrm_cells[c])
        pool = (shared_used + n <= cfg.shared_cells) ? POOL_BEYOND : POOL_HOLD;

      case (pool)
        POOL_RESERVE:  reserve_occ[c] += n;
        POOL_SHARED:   begin shared_occ[c] += n; shared_used += n; end
        POOL_BEYOND:   begin shared_occ[c] += n; shared_used += n; end
        POOL_HEADROOM: begin hdrm_used[c] += n; hdrm_src[s][c] += n; end
        default: ;
      endcase
      if (pool inside {POOL_RESERVE, POOL_SHARED, POOL_BEYOND, POOL_HEADROOM}) occ[c] += n;

      p.exp_pool = pool;
      p.exp_ce   = (pool != POOL_DROP && pool != POOL_HOLD) && !cfg.lossless[c] && p.ecn &&
                   occ_before >= cfg.ecn_cells[c];
      return pool;
    endfunction

    function void free(agt_pkt p);
      int n = cells_of(p.len);
      int c = p.cls;
      case (p.exp_pool)
        POOL_RESERVE:  reserve_occ[c] -= n;
        POOL_SHARED:   begin shared_occ[c] -= n; shared_used -= n; end
        POOL_BEYOND:   begin shared_occ[c] -= n; shared_used -= n; end
        POOL_HEADROOM: begin hdrm_used[c] -= n; hdrm_src[p.src][c] -= n; end
        default: return;
      endcase
      occ[c] -= n;
      p.exp_pool = POOL_NONE;
    endfunction

    // XON once the pair holds no headroom and the class's shared cells are
    // zero or, with the offset added, at most its threshold. A shared-pool
    // charge of any class in the cycle before voids the threshold term, and
    // one of class c the zero term.
    function bit xon_due(int s, int c, bit charged_any = 0, bit charged_own = 0);
      return hdrm_src[s][c] == 0 &&
             ((shared_occ[c] == 0 && !charged_own) ||
              (shared_occ[c] + cfg.xon_offset[c] <= threshold(c) && !charged_any));
    endfunction

    function void update_xon();
      for (int c = 0; c < NUM_CLASS; c++)
        for (int s = 0; s < NUM_SRC; s++)
          if (xoff[s][c] && xon_due(s, c)) xoff[s][c] = 0;
    endfunction
  endclass

endpackage
