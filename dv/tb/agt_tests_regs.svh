// =============================================================================
// agt_tests_regs.svh : register map through the C register header
// =============================================================================

// -----------------------------------------------------------------------------
// Register header lookups (dv/tb/agt_regs_dpi.c)
// -----------------------------------------------------------------------------
import "DPI-C" function int agt_hdr_addr(input string name, input int index, output int addr);
import "DPI-C" function int agt_hdr_field(input string name, output int shift, output int mask);
import "DPI-C" function int agt_hdr_const(input string name, output int value);

typedef enum int {
  ACC_RW,
  ACC_RO,
  ACC_W1C,
  ACC_WO
} agt_access_e;

// -----------------------------------------------------------------------------
// Register map of the specification
// -----------------------------------------------------------------------------
class agt_field_spec;
  string       name;
  string       macro;
  int          lsb;
  int          width;
  agt_access_e access;
  logic [31:0] reset;

  function new(string name, string macro, int lsb, int width, agt_access_e access, logic [31:0] reset);
    this.name   = name;
    this.macro  = macro;
    this.lsb    = lsb;
    this.width  = width;
    this.access = access;
    this.reset  = reset;
  endfunction

  function logic [31:0] mask();
    return 32'(((64'd1 << width) - 64'd1) << lsb);
  endfunction
endclass

class agt_reg_spec;
  string          name;
  int             index;
  int unsigned    spec_addr;
  int unsigned    addr;
  bit             known;
  agt_access_e    access;
  bit             counter;
  bit             dynamic;
  logic [31:0]    value;
  agt_field_spec  fields [$];

  function new(string name, int index, int unsigned spec_addr, agt_access_e access);
    this.name      = name;
    this.index     = index;
    this.spec_addr = spec_addr;
    this.access    = access;
    this.counter   = 0;
    this.dynamic   = 0;
  endfunction

  function void field(string name, string macro, int lsb, int width, agt_access_e access, logic [31:0] reset = 0);
    agt_field_spec f = new(name, macro, lsb, width, access, reset);
    fields.push_back(f);
  endfunction

  function logic [31:0] mask_of(agt_access_e access);
    logic [31:0] m = '0;
    foreach (fields[i]) if (fields[i].access == access) m |= fields[i].mask();
    return m;
  endfunction

  function logic [31:0] used_mask();
    logic [31:0] m = '0;
    foreach (fields[i]) m |= fields[i].mask();
    return m;
  endfunction

  function logic [31:0] reset_word();
    logic [31:0] w = '0;
    foreach (fields[i]) if (fields[i].access != ACC_WO) w |= (fields[i].reset << fields[i].lsb) & fields[i].mask();
    return w;
  endfunction

  // Value read after an accepted write of `data` over `old`
  function logic [31:0] after_write(logic [31:0] old, logic [31:0] data);
    return (data & mask_of(ACC_RW)) | (old & mask_of(ACC_RO)) | (old & ~data & mask_of(ACC_W1C));
  endfunction

  function string image();
    return (index >= 0) ? $sformatf("%s[%0d] (0x%05h)", name, index, addr) : $sformatf("%s (0x%05h)", name, addr);
  endfunction
endclass

// -----------------------------------------------------------------------------
// regs: every register of the map, addressed through sw/agt_regs.h
// -----------------------------------------------------------------------------
// Offsets, shifts and masks come from the header and are checked against the
// map typed in from the specification. Reset values, writable bits, refused
// writes and the W1C and WO behavior are checked at the APB port.
class agt_test_regs extends agt_test;
  localparam int FLOW_STEP = 97;

  agt_reg_spec map [$];
  agt_reg_spec by_name [string];

  agt_pkt      flushed;

  // Class table as written, for the CLASS_CFG refusal rule. BUSY follows
  // the scheduler lists, which the ports do not show, so it is read before
  // every CLASS_CFG write.
  bit          cls_enable [NUM_CLASS];
  int          cls_prio   [NUM_CLASS];
  int          cls_rank   [NUM_CLASS];
  bit          cls_busy   [NUM_CLASS];

  function new(agt_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Map
  // ---------------------------------------------------------------------------
  function agt_reg_spec add(string name, int index, int unsigned spec_addr, agt_access_e access);
    agt_reg_spec r = new(name, index, spec_addr, access);
    map.push_back(r);
    by_name[(index >= 0) ? $sformatf("%s[%0d]", name, index) : name] = r;
    return r;
  endfunction

  function void add_counter(string name, int index, int unsigned spec_addr);
    agt_reg_spec r = add(name, index, spec_addr, ACC_RO);
    r.counter = 1;
    r.field("LOW", "", 0, 32, ACC_RO);
  endfunction

  function void build_map();
    agt_reg_spec r;
    int          flows = env.cfg.flows;
    int          sample [$];
    string       irq [5] = '{"ECC_CORR", "ECC_FATAL", "FLUSH_DONE", "AUDIT", "AUDIT_DONE"};
    string       class_counters [7] = '{"CLASS_PKTS_IN", "CLASS_BYTES_IN", "CLASS_PKTS_OUT", "CLASS_BYTES_OUT",
                                        "CLASS_DROPS", "CLASS_CE_MARKS", "CLASS_XOFF_EVENTS"};
    string       source_counters [4] = '{"SRC_PKTS_IN", "SRC_BYTES_IN", "SRC_DROPS", "SRC_ERR_DROPS"};

    // global registers
    r = add("ID", -1, 'h00000, ACC_RO);
    r.field("ID", "", 0, 32, ACC_RO, 32'h4147_5401);
    r = add("STATUS", -1, 'h00004, ACC_RO);
    r.field("INIT_DONE", "STATUS_INIT_DONE", 0, 1, ACC_RO, 1);
    r.field("FATAL", "STATUS_FATAL", 1, 1, ACC_RO);
    r.field("FLUSH_BUSY", "STATUS_FLUSH_BUSY", 2, 1, ACC_RO);
    r.field("FLUSH_DONE", "STATUS_FLUSH_DONE", 3, 1, ACC_RO);
    r = add("IRQ_STATUS", -1, 'h00008, ACC_W1C);
    foreach (irq[i]) r.field(irq[i], {"IRQ_", irq[i]}, i, 1, ACC_W1C);
    r = add("IRQ_ENABLE", -1, 'h0000C, ACC_RW);
    foreach (irq[i]) r.field(irq[i], {"IRQ_", irq[i]}, i, 1, ACC_RW);
    r = add("FLOW_COUNT", -1, 'h00010, ACC_RW);
    r.field("FLOW_COUNT", "FLOW_COUNT", 0, 15, ACC_RW, flows);
    r = add("MTU", -1, 'h00014, ACC_RW);
    r.field("MTU", "MTU", 0, 14, ACC_RW, 9216);
    r = add("SHARED_CELLS", -1, 'h00018, ACC_RW);
    r.field("SHARED_CELLS", "SHARED_CELLS", 0, 14, ACC_RW, env.cfg.cells);
    r = add("PORT_MAX_RATE", -1, 'h0001C, ACC_RW);
    r.field("PORT_MAX_RATE", "PORT_MAX_RATE", 0, 20, ACC_RW);
    r = add("PORT_MAX_BURST", -1, 'h00020, ACC_RW);
    r.field("PORT_MAX_BURST", "PORT_MAX_BURST", 0, 20, ACC_RW);
    r = add("FLUSH_CTRL", -1, 'h00024, ACC_WO);
    r.field("FLOW", "FLUSH_CTRL_FLOW", 0, 14, ACC_WO);
    r.field("MODE", "FLUSH_CTRL_MODE", 16, 1, ACC_WO);
    r = add("ECC_CORR_COUNT", -1, 'h00028, ACC_RO);
    r.field("COUNT", "", 0, 32, ACC_RO);
    r = add("FREE_CELLS", -1, 'h0002C, ACC_RO);
    r.field("FREE_CELLS", "FREE_CELLS", 0, 14, ACC_RO, env.cfg.cells);
    r = add("SHARED_USED", -1, 'h00030, ACC_RO);
    r.field("SHARED_USED", "SHARED_USED", 0, 14, ACC_RO);
    r = add("TIME", -1, 'h00034, ACC_RO);
    r.field("TIME", "", 0, 32, ACC_RO);
    r.dynamic = 1;
    for (int e = 1; e <= 9; e++) begin
      r = add("ERR_COUNT", e, 'h00040 + 4 * e, ACC_RO);
      r.field("COUNT", "", 0, 32, ACC_RO);
    end
    r = add("ECC_FATAL_COUNT", -1, 'h00080, ACC_RO);
    r.field("COUNT", "", 0, 32, ACC_RO);
    r = add("ECC_INJECT", -1, 'h00084, ACC_RW);
    r.field("MEM", "ECC_INJECT_MEM", 0, 3, ACC_RW);
    r.field("DOUBLE", "ECC_INJECT_DOUBLE", 7, 1, ACC_RW);
    r.field("BIT", "ECC_INJECT_BIT", 8, 7, ACC_RW);
    r.field("BIT2", "ECC_INJECT_BIT2", 16, 7, ACC_RW);
    r.field("ARM", "ECC_INJECT_ARM", 31, 1, ACC_RW);
    for (int i = 0; i < 2; i++) begin
      r = add((i == 0) ? "ECC_CORR_CAPT" : "ECC_FATAL_CAPT", -1, 'h00088 + 4 * i, ACC_W1C);
      r.field("ADDR", "ECC_CAPT_ADDR", 0, 14, ACC_RO);
      r.field("SYNDROME", "ECC_CAPT_SYNDROME", 16, 7, ACC_RO);
      r.field("MEM", "ECC_CAPT_MEM", 24, 3, ACC_RO);
      r.field("VALID", "ECC_CAPT_VALID", 31, 1, ACC_W1C);
    end
    r = add("AUDIT_CTRL", -1, 'h000A0, ACC_RW);
    r.field("CHECK", "AUDIT_CTRL_CHECK", 0, 1, ACC_WO);
    r.field("IDLE", "AUDIT_CTRL_IDLE", 1, 1, ACC_RW);
    r = add("AUDIT_STATUS", -1, 'h000A4, ACC_W1C);
    r.field("DOUBLE_FREE", "AUDIT_STATUS_DOUBLE_FREE", 0, 1, ACC_W1C);
    r.field("DOUBLE_ALLOC", "AUDIT_STATUS_DOUBLE_ALLOC", 1, 1, ACC_W1C);
    r.field("LOST", "AUDIT_STATUS_LOST", 2, 1, ACC_W1C);
    r.field("CHECK_DONE", "AUDIT_STATUS_CHECK_DONE", 8, 1, ACC_W1C);
    r = add("AUDIT_CELL", -1, 'h000A8, ACC_W1C);
    r.field("CELL", "AUDIT_CELL_CELL", 0, 13, ACC_RO);
    r.field("ALLOC", "AUDIT_CELL_ALLOC", 16, 1, ACC_RO);
    r.field("VALID", "AUDIT_CELL_VALID", 31, 1, ACC_W1C);
    r = add("AUDIT_COUNT", -1, 'h000AC, ACC_RO);
    r.field("FREES", "AUDIT_COUNT_FREES", 0, 16, ACC_RO);
    r.field("ALLOCS", "AUDIT_COUNT_ALLOCS", 16, 16, ACC_RO);
    r = add("AUDIT_FREE", -1, 'h000B0, ACC_RO);
    r.field("FREE", "AUDIT_FREE", 0, 14, ACC_RO);
    r = add("AUDIT_OWNED", -1, 'h000B4, ACC_RO);
    r.field("OWNED", "AUDIT_OWNED", 0, 14, ACC_RO);
    r = add("AUDIT_CHARGED", -1, 'h000B8, ACC_RO);
    r.field("CHARGED", "AUDIT_CHARGED", 0, 17, ACC_RO);

    // class table
    for (int c = 0; c < NUM_CLASS; c++) begin
      int unsigned base = 'h01000 + 'h40 * c;
      r = add("CLASS_CFG", c, base + 'h00, ACC_RW);
      r.field("ENABLE", "CLASS_CFG_ENABLE", 0, 1, ACC_RW);
      r.field("PRIO", "CLASS_CFG_PRIO", 1, 3, ACC_RW);
      r.field("LOSSLESS", "CLASS_CFG_LOSSLESS", 4, 1, ACC_RW);
      r.field("RANK", "CLASS_CFG_RANK", 5, 3, ACC_RW);
      r.field("ALPHA_SHIFT", "CLASS_CFG_ALPHA_SHIFT", 8, 4, ACC_RW);
      r = add("MIN_CELLS", c, base + 'h04, ACC_RW);
      r.field("CELLS", "CELLS", 0, 14, ACC_RW);
      r = add("HDRM_CELLS", c, base + 'h08, ACC_RW);
      r.field("CELLS", "CELLS", 0, 14, ACC_RW);
      r = add("ECN_CELLS", c, base + 'h0C, ACC_RW);
      r.field("CELLS", "CELLS", 0, 14, ACC_RW, 'h3FFF);
      r = add("XON_OFFSET", c, base + 'h10, ACC_RW);
      r.field("CELLS", "CELLS", 0, 14, ACC_RW);
      r = add("CONST_VALUE", c, base + 'h14, ACC_RW);
      r.field("VALUE", "", 0, 32, ACC_RW);
      r = add("MIN_RATE", c, base + 'h18, ACC_RW);
      r.field("RATE", "RATE", 0, 20, ACC_RW);
      r = add("MIN_BURST", c, base + 'h1C, ACC_RW);
      r.field("BURST", "BURST", 0, 20, ACC_RW);
      r = add("MAX_RATE", c, base + 'h20, ACC_RW);
      r.field("RATE", "RATE", 0, 20, ACC_RW);
      r = add("MAX_BURST", c, base + 'h24, ACC_RW);
      r.field("BURST", "BURST", 0, 20, ACC_RW);
      r = add("OCC_CELLS", c, base + 'h28, ACC_RO);
      r.field("CELLS", "CELLS", 0, 14, ACC_RO);
      r = add("HDRM_USED", c, base + 'h2C, ACC_RO);
      r.field("CELLS", "CELLS", 0, 14, ACC_RO);
    end

    // tier table, index 32c + t
    for (int c = 0; c < NUM_CLASS; c++)
      for (int t = 0; t < env.cfg.tiers; t++) begin
        r = add("INV_WEIGHT", 32 * c + t, 'h04000 + 4 * (32 * c + t), ACC_RW);
        r.field("INV_WEIGHT", "INV_WEIGHT", 0, 16, ACC_RW, 1);
      end

    // counters
    for (int c = 0; c < NUM_CLASS; c++)
      foreach (class_counters[k]) add_counter(class_counters[k], c, 'h02000 + 'h40 * c + 8 * k);
    for (int s = 0; s < NUM_SRC; s++)
      foreach (source_counters[k]) add_counter(source_counters[k], s, 'h03000 + 'h40 * s + 8 * k);

    // flow table and flow byte counters, every FLOW_STEP-th flow and the last
    for (int f = 0; f < flows; f += FLOW_STEP) sample.push_back(f);
    if (sample[$] != flows - 1) sample.push_back(flows - 1);
    foreach (sample[i]) begin
      int f = sample[i];
      r = add("FLOW_CFG", f, 'h40000 + 8 * f, ACC_RW);
      r.field("VALID", "FLOW_CFG_VALID", 0, 1, ACC_RW);
      r.field("CLASS", "FLOW_CFG_CLASS", 1, 3, ACC_RW);
      r.field("TIER", "FLOW_CFG_TIER", 4, 5, ACC_RW);
      r.field("FLUSHING", "FLOW_CFG_FLUSHING", 9, 1, ACC_RO);
      r = add("PACE_INTERVAL", f, 'h40004 + 8 * f, ACC_RW);
      r.field("INTERVAL", "PACE_INTERVAL", 0, 24, ACC_RW);
      add_counter("FLOW_BYTES", f, 'h80000 + 8 * f);
    end
    foreach (map[i]) map[i].value = map[i].reset_word();
  endfunction

  // ---------------------------------------------------------------------------
  // Header against the map
  // ---------------------------------------------------------------------------
  function void check_const(string name, int want);
    int value;
    if (!agt_hdr_const(name, value)) tb_error($sformatf("header: AGT_%s missing", name));
    else tb_check(value == want, $sformatf("header: AGT_%s is 0x%0h, the specification gives 0x%0h", name, value, want));
  endfunction

  function void check_header();
    string checked [string];
    int    errors = tb_errors;
    foreach (map[i]) begin
      agt_reg_spec r = map[i];
      int          addr;
      r.known = agt_hdr_addr(r.name, (r.index >= 0) ? r.index : 0, addr);
      r.addr  = r.known ? int'(addr) : r.spec_addr;
      if (!r.known) tb_error($sformatf("header: no offset macro for %s", r.name));
      else tb_check(r.addr == r.spec_addr, $sformatf("header: %s at 0x%05h, the specification gives 0x%05h",
                                                     r.name, r.addr, r.spec_addr));
      foreach (r.fields[k]) begin
        agt_field_spec f = r.fields[k];
        int            shift;
        int            mask;
        if (f.macro == "" || checked.exists(f.macro)) continue;
        checked[f.macro] = 1;
        if (!agt_hdr_field(f.macro, shift, mask)) begin
          tb_error($sformatf("header: no AGT_%s_SHIFT or AGT_%s_MASK for %s.%s", f.macro, f.macro, r.name, f.name));
          continue;
        end
        tb_check(shift == f.lsb && 32'(mask) == f.mask(),
                 $sformatf("header: %s.%s (AGT_%s) shift %0d mask 0x%08h, the specification gives %0d and 0x%08h",
                           r.name, f.name, f.macro, shift, mask, f.lsb, f.mask()));
      end
    end

    check_const("ID_VALUE", 32'h4147_5401);
    check_const("MTU_RESET", 9216);
    check_const("ECN_CELLS_RESET", 'h3FFF);
    check_const("INV_WEIGHT_RESET", 1);
    check_const("NUM_CLASS", 8);
    check_const("NUM_SRC", 4);
    check_const("MAX_TIERS", 32);
    check_const("MAX_FLOWS", 16384);
    check_const("CNT_HI", 4);
    check_const("FLUSH_DISCARD", 0);
    check_const("FLUSH_DRAIN", 1);
    check_const("RANK_START_TAG", 0);
    check_const("RANK_FINISH_TAG", 1);
    check_const("RANK_ARRIVAL", 2);
    check_const("RANK_PACING", 3);
    check_const("RANK_CONSTANT", 4);
    check_const("MEM_FREE_LIST", 0);
    check_const("MEM_CELL_LINK", 1);
    check_const("MEM_FLOW_RECORD", 2);
    check_const("MEM_PACKET_NEXT", 3);
    check_const("MEM_TIER_NODE", 4);
    check_const("MEM_WHEEL_NODE", 5);
    check_const("MEM_WHEEL_SLOT", 6);
    check_const("ERR_FLOW_RANGE", 1);
    check_const("ERR_FLOW_INVALID", 2);
    check_const("ERR_CLASS_DISABLED", 3);
    check_const("ERR_CLASS_MISMATCH", 4);
    check_const("ERR_FLUSHING", 5);
    check_const("ERR_LENGTH", 6);
    check_const("ERR_OVERLENGTH", 7);
    check_const("ERR_EARLY_LAST", 8);
    check_const("ERR_KEEP", 9);
    tb_info($sformatf("header: %0d registers and %0d fields compared, %0d mismatches", map.size(), checked.size(),
                      tb_errors - errors));
  endfunction

  // ---------------------------------------------------------------------------
  // Access helpers
  // ---------------------------------------------------------------------------
  function agt_reg_spec get(string key);
    if (!by_name.exists(key)) tb_abort($sformatf("register %s not in the map", key));
    return by_name[key];
  endfunction

  function logic [31:0] hdr_field(string macro, logic [31:0] value);
    int shift;
    int mask;
    void'(agt_hdr_field(macro, shift, mask));
    return (value << shift) & 32'(mask);
  endfunction

  task read_reg(agt_reg_spec r, output logic [31:0] data);
    env.regs.read(r.addr, data);
  endtask

  task expect_reg(agt_reg_spec r, logic [31:0] want, string when, logic [31:0] mask = '1);
    logic [31:0] data;
    env.regs.read(r.addr, data);
    tb_check((data & mask) == (want & mask), $sformatf("%s %s: 0x%08h, expected 0x%08h", r.image(), when,
                                                        data & mask, want & mask));
  endtask

  // 48-bit counter, low word first, and its high word's unused bits
  task expect_counter(agt_reg_spec r, longint want, string when);
    logic [31:0] low;
    logic [31:0] high;
    int          hi_offset;
    void'(agt_hdr_const("CNT_HI", hi_offset));
    env.regs.read(r.addr, low);
    env.regs.read(r.addr + hi_offset, high);
    tb_check({high, low} == {16'h0, 48'(want)},
             $sformatf("%s %s: high 0x%08h low 0x%08h, expected %0d", r.image(), when, high, low, want));
  endtask

  // ---------------------------------------------------------------------------
  // Reset values and read-only registers
  // ---------------------------------------------------------------------------
  task check_reset_values();
    foreach (map[i]) begin
      agt_reg_spec r = map[i];
      logic [31:0] data;
      if (r.counter) expect_counter(r, 0, "at reset");
      else if (r.access == ACC_WO) env.regs.read(r.addr, data);
      else if (!r.dynamic) expect_reg(r, r.reset_word(), "at reset");
    end
  endtask

  task check_read_only();
    int hi_offset;
    void'(agt_hdr_const("CNT_HI", hi_offset));
    foreach (map[i]) begin
      agt_reg_spec r = map[i];
      if (r.access != ACC_RO) continue;
      env.regs.write(r.addr, '1, 1);
      if (r.counter) begin
        env.regs.write(r.addr + hi_offset, '1, 1);
        expect_counter(r, 0, "after refused writes");
      end else if (!r.dynamic)
        expect_reg(r, r.reset_word(), "after a refused write");
    end
  endtask

  // TIME advances by the cycles between two reads
  task check_time();
    agt_reg_spec r = get("TIME");
    logic [31:0] time0;
    logic [31:0] time1;
    longint      cycle0;
    longint      cycle1;
    read_reg(r, time0);
    cycle0 = env.sys.cycle;
    env.wait_cycles(777);
    read_reg(r, time1);
    cycle1 = env.sys.cycle;
    tb_check(time1 - time0 <= cycle1 - cycle0 + 2 && time1 - time0 + 2 >= cycle1 - cycle0,
             $sformatf("TIME advanced %0d in %0d cycles between two reads", time1 - time0, cycle1 - cycle0));
  endtask

  // ---------------------------------------------------------------------------
  // Read-write registers
  // ---------------------------------------------------------------------------
  // A write the specification refuses: a CLASS_CFG program above 4, a clash
  // of priorities or a new PRIO or RANK on a busy class, a pool or MTU write
  // that leaves a lossless class without a pool for an MTU packet, a
  // CONST_VALUE with bit 31 set, an INV_WEIGHT with any of bits 15:13 set,
  // a FLOW_CFG tier at or above TIERS, an ECC_INJECT arming with fields out
  // of range
  function bit refused(agt_reg_spec r, logic [31:0] data);
    if (lossless_unfit(r, data)) return 1;
    if (r.name == "CLASS_CFG") return class_refused(r.index, data[0], data[3:1], data[7:5]);
    if (r.name == "CONST_VALUE") return env.cfg.const_value_refused(data);
    if (r.name == "INV_WEIGHT") return env.cfg.inv_weight_refused(data);
    if (r.name == "FLOW_CFG") return data[8:4] >= env.cfg.tiers;
    if (r.name == "ECC_INJECT") return inject_refused(data, 0);
    return 0;
  endfunction

  function bit class_refused(int cls, bit enable, int prio, int rank);
    if (rank > 4) return 1;
    if (cls_busy[cls] && (cls_prio[cls] != prio || cls_rank[cls] != rank)) return 1;
    if (!enable && !cls_busy[cls]) return 0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      if (c == cls || !(cls_enable[c] || cls_busy[c]) || cls_prio[c] != prio) continue;
      if (cls_rank[c] != rank || rank <= 1) return 1;
    end
    return 0;
  endfunction

  // Register value after the write, or as it is when the write goes elsewhere
  function int value_after(agt_reg_spec r, logic [31:0] data, string key);
    agt_reg_spec other = get(key);
    if (other == r) return int'(stored(r, r.value, data));
    return int'(other.value);
  endfunction

  // An enabled lossless class with MIN_CELLS, HDRM_CELLS and SHARED_CELLS
  // all below ceil(MTU/256) after the write
  function bit lossless_unfit(agt_reg_spec r, logic [31:0] data);
    int n;
    int shared;
    if (r.name != "CLASS_CFG" && r.name != "MIN_CELLS" && r.name != "HDRM_CELLS" &&
        r.name != "SHARED_CELLS" && r.name != "MTU")
      return 0;
    n      = cells_of(value_after(r, data, "MTU") & 'h3FFF);
    shared = value_after(r, data, "SHARED_CELLS") & 'h3FFF;
    for (int c = 0; c < NUM_CLASS; c++) begin
      logic [31:0] word = 32'(value_after(r, data, $sformatf("CLASS_CFG[%0d]", c)));
      if (!word[0] || !word[4]) continue;
      if ((value_after(r, data, $sformatf("MIN_CELLS[%0d]", c)) & 'h3FFF) < n &&
          (value_after(r, data, $sformatf("HDRM_CELLS[%0d]", c)) & 'h3FFF) < n && shared < n)
        return 1;
    end
    return 0;
  endfunction

  task read_busy();
    for (int c = 0; c < NUM_CLASS; c++) begin
      logic [31:0] data;
      read_reg(get($sformatf("CLASS_CFG[%0d]", c)), data);
      cls_busy[c] = data[16];
    end
  endtask

  function bit inject_refused(logic [31:0] data, bit armed);
    int width;
    if (!data[31]) return 0;
    if (armed || data[2:0] > 6) return 1;
    width = env.cfg.code_bits(data[2:0]);
    if (data[14:8] >= width) return 1;
    return data[7] && (data[22:16] >= width || data[22:16] == data[14:8]);
  endfunction

  // The value the register takes after an accepted write
  function logic [31:0] stored(agt_reg_spec r, logic [31:0] old, logic [31:0] data);
    logic [31:0] value = r.after_write(old, data);
    if (r.name == "FLOW_COUNT" && value > env.cfg.flows) value = env.cfg.flows;
    if (r.name == "SHARED_CELLS" && value > env.cfg.cells) value = env.cfg.cells;
    return value;
  endfunction

  task write_rw(agt_reg_spec r, logic [31:0] data, string when);
    bit refuse;
    if (r.name == "CLASS_CFG") read_busy();
    refuse = refused(r, data);
    env.regs.write(r.addr, data, refuse);
    if (!refuse) begin
      r.value = stored(r, r.value, data);
      if (r.name == "CLASS_CFG") begin
        cls_enable[r.index] = data[0];
        cls_prio[r.index]   = data[3:1];
        cls_rank[r.index]   = data[7:5];
      end
    end
    expect_reg(r, r.value, when);
  endtask

  // All ones, the two checkerboards and back to the reset value. CLASS_CFG
  // takes RANK 4 in the all-ones word, because 7 is refused; the
  // checkerboard 0xAAAAAAAA names program 5 and is refused.
  // MTU takes 0x3F00 in the all-ones word, and SHARED_CELLS keeps below
  // CELLS. regs_mtu_max and regs_shared_max write the field maximum of each.
  // CONST_VALUE refuses all ones and 0xAAAAAAAA, so each is written again
  // with bit 31 clear to set the other bits. INV_WEIGHT refuses all three,
  // and each is written again with bits 15:13 clear.
  task check_read_write();
    logic [31:0] patterns [3] = '{32'hFFFF_FFFF, 32'h5555_5555, 32'hAAAA_AAAA};
    foreach (map[i]) begin
      agt_reg_spec r = map[i];
      if (r.access != ACC_RW || r.name == "AUDIT_CTRL" || r.name == "PACE_INTERVAL") continue;
      if (r.index <= 0) tb_info($sformatf("read-write sweep of %s", r.image()));
      foreach (patterns[k]) begin
        logic [31:0] data = patterns[k];
        if (r.name == "CLASS_CFG" && k == 0) data[7:5] = 4;
        if (r.name == "ECC_INJECT" && k == 0) data[31] = 0;
        if (r.name == "MTU" && k == 0) data = 32'hFFFF_FF00;
        if (r.name == "SHARED_CELLS" && (data & 32'h3FFF) > env.cfg.cells) data &= ~32'h3FFF | 32'(env.cfg.cells - 1);
        if (r.name == "CONST_VALUE" && data[31]) begin
          write_rw(r, data, $sformatf("after a refused write of 0x%08h", data));
          data[31] = 1'b0;
        end
        if (r.name == "INV_WEIGHT" && data[15:13] != 0) begin
          write_rw(r, data, $sformatf("after a refused write of 0x%08h", data));
          data[15:13] = 3'b000;
        end
        write_rw(r, data, $sformatf("after writing 0x%08h", data));
      end
      write_rw(r, r.reset_word(), "after writing the reset value back");
    end
  endtask

  // CLASS_CFG refusals between classes
  task check_class_refusals();
    agt_reg_spec r [4];
    for (int c = 0; c < 4; c++) r[c] = get($sformatf("CLASS_CFG[%0d]", c));
    write_rw(r[0], class_word(1, 3, 0), "enabled, PRIO 3, START_TAG");
    write_rw(r[1], class_word(1, 3, 1), "FINISH_TAG on the START_TAG priority");
    write_rw(r[1], class_word(1, 3, 0), "a second START_TAG class on one priority");
    write_rw(r[1], class_word(1, 3, 2), "ARRIVAL on a START_TAG priority");
    write_rw(r[1], class_word(0, 3, 1), "disabled, FINISH_TAG on the START_TAG priority");
    write_rw(r[2], class_word(1, 4, 2), "enabled, PRIO 4, ARRIVAL");
    write_rw(r[3], class_word(1, 4, 2), "a second ARRIVAL class on one priority");
    write_rw(r[3], class_word(1, 4, 3), "PACING beside ARRIVAL on one priority");
    write_rw(r[3], class_word(1, 4, 4), "CONSTANT beside ARRIVAL on one priority");
    write_rw(r[2], class_word(1, 4, 3), "PACING beside ARRIVAL on one priority");
    for (int c = 0; c < 4; c++) write_rw(r[c], 0, "cleared");
  endtask

  function logic [31:0] class_word(bit enable, int prio, int rank);
    return hdr_field("CLASS_CFG_ENABLE", enable) | hdr_field("CLASS_CFG_PRIO", prio) |
           hdr_field("CLASS_CFG_RANK", rank);
  endfunction

  // PACE_INTERVAL is held until the next FLOW_CFG write
  task check_pace_interval();
    foreach (map[i]) begin
      agt_reg_spec pace = map[i];
      agt_reg_spec cfg;
      logic [31:0] interval;
      logic [31:0] flow_word;
      if (pace.name != "PACE_INTERVAL") continue;
      cfg       = get($sformatf("FLOW_CFG[%0d]", pace.index));
      interval  = 32'hFF00_0000 | 32'(env.rng.range(1, 'hFF_FFFF));
      flow_word = hdr_field("FLOW_CFG_CLASS", pace.index % 8) | hdr_field("FLOW_CFG_TIER", pace.index % env.cfg.tiers);
      env.regs.write(pace.addr, interval);
      expect_reg(pace, 0, "written but not yet taken by a FLOW_CFG write");
      env.regs.write(cfg.addr, flow_word);
      expect_reg(pace, interval & pace.used_mask(), "after the FLOW_CFG write");
      expect_reg(cfg, flow_word, "with the held interval");
      env.regs.write(pace.addr, 0);
      env.regs.write(cfg.addr, 0);
      expect_reg(pace, 0, "cleared");
      expect_reg(cfg, 0, "cleared");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Strobes and unmapped addresses
  // ---------------------------------------------------------------------------
  task check_strobes();
    string       names [4] = '{"MTU", "CONST_VALUE[5]", "INV_WEIGHT[77]", "FLOW_CFG[0]"};
    logic [3:0]  strobes [4] = '{4'h0, 4'h1, 4'h7, 4'hE};
    foreach (names[i]) begin
      agt_reg_spec r = get(names[i]);
      foreach (strobes[k]) env.regs.write(r.addr, 32'h0000_0FF0, 1, strobes[k]);
      expect_reg(r, r.reset_word(), "after writes with PSTRB not all ones");
    end
  endtask

  task check_unmapped();
    int unsigned addrs [$] = '{'h00038, 'h0003C, 'h00040, 'h00068, 'h0007C, 'h00090, 'h0009C, 'h000BC,
                               'h00FFC, 'h01030, 'h0103C, 'h011F0, 'h01200, 'h02038, 'h0203C, 'h02200,
                               'h03020, 'h0303C, 'h03100, 'h03FFC, 'h04400, 'h3FFFC};
    logic [31:0] data;
    addrs.push_back('h40000 + 8 * env.cfg.flows);
    addrs.push_back('h40004 + 8 * env.cfg.flows);
    addrs.push_back('h80000 + 8 * env.cfg.flows);
    addrs.push_back('hFFFFC);
    foreach (addrs[i]) begin
      env.regs.read(addrs[i], data, 1);
      env.regs.write(addrs[i], '1, 1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Write-one-to-clear, write-only and the interrupt
  // ---------------------------------------------------------------------------
  task expect_irq(bit want, string when);
    env.wait_cycles(4);
    tb_check(env.apb_vif.irq === want, $sformatf("o_irq is %0b %s, expected %0b", env.apb_vif.irq, when, want));
  endtask

  task check_audit_and_irq();
    agt_reg_spec ctrl    = get("AUDIT_CTRL");
    agt_reg_spec status  = get("AUDIT_STATUS");
    agt_reg_spec irq     = get("IRQ_STATUS");
    agt_reg_spec enable  = get("IRQ_ENABLE");
    logic [31:0] done    = hdr_field("AUDIT_STATUS_CHECK_DONE", 1);
    logic [31:0] irq_bit = hdr_field("IRQ_AUDIT_DONE", 1);
    logic [31:0] idle    = hdr_field("AUDIT_CTRL_IDLE", 1);

    // IDLE alone starts nothing
    env.regs.write(ctrl.addr, idle);
    expect_reg(ctrl, idle, "with IDLE written");
    expect_reg(status, 0, "after IDLE alone");
    expect_reg(get("AUDIT_FREE"), 0, "before any check");
    env.regs.write(ctrl.addr, 0);
    expect_reg(ctrl, 0, "cleared");

    // A check on the idle block: CHECK reads 0 and the W1C bits are set
    env.regs.write(ctrl.addr, '1);
    expect_reg(ctrl, idle, "after a write of all ones");
    expect_reg(status, done, "after a check of the idle block");
    expect_reg(get("AUDIT_FREE"), env.cfg.cells, "after a check of the idle block");
    expect_reg(get("AUDIT_OWNED"), 0, "after a check of the idle block");
    expect_reg(get("AUDIT_CHARGED"), 0, "after a check of the idle block");
    expect_reg(get("AUDIT_CELL"), 0, "after a check of the idle block");
    expect_reg(get("AUDIT_COUNT"), 0, "after a check of the idle block");
    expect_reg(irq, irq_bit, "after a check");
    expect_irq(0, "with IRQ_ENABLE clear");

    // The interrupt follows IRQ_STATUS and IRQ_ENABLE
    env.regs.write(enable.addr, ~irq_bit);
    expect_irq(0, "with every other bit enabled");
    env.regs.write(enable.addr, irq_bit);
    expect_irq(1, "with AUDIT_DONE set and enabled");

    // Writes of zero, of the other bits and with partial strobes keep it
    env.regs.write(irq.addr, 0);
    env.regs.write(irq.addr, ~irq_bit);
    env.regs.write(irq.addr, '1, 1, 4'h7);
    expect_reg(irq, irq_bit, "after writes that do not clear AUDIT_DONE");
    env.regs.write(status.addr, ~done);
    env.regs.write(status.addr, 0);
    expect_reg(status, done, "after writes that do not clear CHECK_DONE");
    expect_irq(1, "after writes that do not clear AUDIT_DONE");

    // Write one to clear
    env.regs.write(irq.addr, irq_bit);
    expect_reg(irq, 0, "after the W1C of AUDIT_DONE");
    expect_irq(0, "after the W1C of AUDIT_DONE");
    env.regs.write(status.addr, '1);
    expect_reg(status, 0, "after a W1C of all ones");
    env.regs.write(enable.addr, 0);
    env.regs.write(ctrl.addr, 0);
    expect_reg(ctrl, 0, "cleared");

    // Captures and the audit cell hold nothing, and a W1C sets nothing
    foreach (map[i]) if (map[i].name inside {"ECC_CORR_CAPT", "ECC_FATAL_CAPT", "AUDIT_CELL"}) begin
      env.regs.write(map[i].addr, '1);
      expect_reg(map[i], 0, "after a write of all ones with VALID clear");
    end
  endtask

  // ECC_INJECT arming on memory 3, which is written only by an enqueue
  // behind a queued packet, so the armed injection stays pending here
  task check_inject();
    agt_reg_spec r     = get("ECC_INJECT");
    logic [31:0] armed;
    int          width = env.cfg.code_bits(3);
    armed = hdr_field("ECC_INJECT_MEM", 3) | hdr_field("ECC_INJECT_BIT", 5) | hdr_field("ECC_INJECT_ARM", 1);
    write_rw(r, hdr_field("ECC_INJECT_MEM", 7) | hdr_field("ECC_INJECT_ARM", 1), "arming memory 7");
    write_rw(r, hdr_field("ECC_INJECT_MEM", 3) | hdr_field("ECC_INJECT_BIT", width) |
             hdr_field("ECC_INJECT_ARM", 1), "arming a bit at the code width");
    write_rw(r, hdr_field("ECC_INJECT_MEM", 3) | hdr_field("ECC_INJECT_BIT", 2) |
             hdr_field("ECC_INJECT_DOUBLE", 1) | hdr_field("ECC_INJECT_BIT2", 2) |
             hdr_field("ECC_INJECT_ARM", 1), "arming a double flip of one bit");
    write_rw(r, armed, "armed");
    env.regs.write(r.addr, armed ^ hdr_field("ECC_INJECT_BIT", 1), 1);
    expect_reg(r, armed, "after a refused rearm");
    write_rw(r, armed & ~hdr_field("ECC_INJECT_ARM", 1), "disarmed");
    write_rw(r, 0, "cleared");
  endtask

  // A flush of a valid idle flow, its done bits, W1C and a write while busy
  task check_flush();
    agt_reg_spec ctrl   = get("FLUSH_CTRL");
    agt_reg_spec status = get("STATUS");
    agt_reg_spec irq    = get("IRQ_STATUS");
    agt_reg_spec cfg    = get("FLOW_CFG[0]");
    logic [31:0] flush_done = hdr_field("IRQ_FLUSH_DONE", 1);
    logic [31:0] data;
    longint      start;

    // class 0 and flow 0
    env.regs.write(get("MIN_CELLS[0]").addr, 64);
    env.regs.write(get("CLASS_CFG[0]").addr, class_word(1, 0, 0));
    env.regs.write(cfg.addr, hdr_field("FLOW_CFG_VALID", 1));
    env.cfg.min_cells[0]  = 64;
    env.cfg.cls_enable[0] = 1;
    env.cfg.flow_valid[0] = 1;
    cls_enable[0] = 1;
    cls_prio[0]   = 0;
    cls_rank[0]   = 0;

    // Flush of an empty flow
    env.cfg.flushing[0] = 1;
    env.sb.flush_started(0, DRAIN, 0);
    env.regs.write(ctrl.addr, hdr_field("FLUSH_CTRL_FLOW", 0) | hdr_field("FLUSH_CTRL_MODE", 1));
    start = env.sys.cycle;
    do read_reg(status, data); while ((data & 'hF) != 'h9 && env.sys.cycle - start < 20000);
    tb_check((data & 'hF) == 'h9, $sformatf("STATUS 0x%08h 20,000 cycles after a flush of an empty flow", data));
    env.cfg.flushing[0] = 0;
    env.sb.flush_done(0, env.sys.cycle);
    expect_reg(irq, flush_done, "after a flush");
    expect_reg(cfg, hdr_field("FLOW_CFG_VALID", 1), "after a flush");
    env.regs.write(irq.addr, flush_done);
    expect_reg(irq, 0, "after the W1C of FLUSH_DONE");

    // FLUSH_CTRL while a flush waits for a paused class
    env.mac.set_pause(8'h01);
    env.wait_cycles(100);
    flushed = env.send(0, 0, 0, 1000, 0);
    wait_accepted(flushed);
    env.wait_cycles(100);
    env.cfg.flushing[0] = 1;
    env.sb.flush_started(0, DISCARD, 1);
    env.regs.write(ctrl.addr, hdr_field("FLUSH_CTRL_FLOW", 0));
    expect_reg(status, hdr_field("STATUS_INIT_DONE", 1) | hdr_field("STATUS_FLUSH_BUSY", 1),
               "during a flush held by a pause", 'hF);
    expect_reg(cfg, hdr_field("FLOW_CFG_VALID", 1) | hdr_field("FLOW_CFG_FLUSHING", 1), "during the flush");
    env.regs.write(cfg.addr, hdr_field("FLOW_CFG_VALID", 1));
    expect_reg(cfg, hdr_field("FLOW_CFG_VALID", 1) | hdr_field("FLOW_CFG_FLUSHING", 1),
               "after a FLOW_CFG write during the flush");
    env.regs.write(ctrl.addr, hdr_field("FLUSH_CTRL_FLOW", 1), 1);
    env.mac.set_pause(8'h00);
    env.regs.flush_wait(0);
    expect_reg(cfg, hdr_field("FLOW_CFG_VALID", 1), "after the flush");
    env.regs.write(irq.addr, flush_done);
  endtask

  // ---------------------------------------------------------------------------
  // Counters after one packet
  // ---------------------------------------------------------------------------
  // The packet of the DISCARD flush may have been sent or freed
  task check_counters_after_traffic();
    agt_pkt p = env.send(1, 0, 0, 300, 0);
    int     sent;
    int     bytes;
    wait_sent(p);
    env.wait_cycles(200);
    sent  = (p.fate == FATE_SENT) + (flushed.fate == FATE_SENT);
    bytes = ((p.fate == FATE_SENT) ? 300 : 0) + ((flushed.fate == FATE_SENT) ? 1000 : 0);
    tb_check(p.fate == FATE_SENT, $sformatf("packet after the flush not sent: %s", p.image()));
    expect_counter(get("CLASS_PKTS_IN[0]"), 2, "after two packets");
    expect_counter(get("CLASS_BYTES_IN[0]"), 1300, "after two packets");
    expect_counter(get("CLASS_PKTS_OUT[0]"), sent, "after two packets");
    expect_counter(get("CLASS_BYTES_OUT[0]"), bytes, "after two packets");
    expect_counter(get("SRC_PKTS_IN[0]"), 1, "after one packet");
    expect_counter(get("SRC_BYTES_IN[0]"), 1000, "after one packet");
    expect_counter(get("SRC_PKTS_IN[1]"), 1, "after one packet");
    expect_counter(get("SRC_BYTES_IN[1]"), 300, "after one packet");
    expect_counter(get("FLOW_BYTES[0]"), bytes, "after two packets");
  endtask

  task step(string what);
    tb_info($sformatf("%s from cycle %0d", what, env.sys.cycle));
  endtask

  task body();
    env.power_on();
    build_map();
    check_header();
    for (int c = 0; c < NUM_CLASS; c++) begin
      cls_enable[c] = 0;
      cls_prio[c]   = 0;
      cls_rank[c]   = 0;
    end

    step("reset values");
    check_reset_values();
    step("read-only registers");
    check_read_only();
    check_time();
    step("read-write registers");
    check_read_write();
    step("CLASS_CFG refusals");
    check_class_refusals();
    step("PACE_INTERVAL");
    check_pace_interval();
    step("strobes and unmapped addresses");
    check_strobes();
    check_unmapped();
    step("audit and interrupt");
    check_audit_and_irq();
    step("ECC_INJECT");
    check_inject();
    step("flush");
    check_flush();
    step("counters");
    check_counters_after_traffic();
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// regs_mtu_max: MTU at its field maximum and a packet of that length
// -----------------------------------------------------------------------------
// MTU is a 14-bit field with no limit below it, so 16,383 bytes (64 cells)
// is a legal MTU and a legal packet length.
class agt_test_regs_mtu_max extends agt_test_regs;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    agt_reg_spec mtu;
    agt_pkt      p;
    env.power_on();
    build_map();
    check_header();
    mtu = get("MTU");
    write_rw(mtu, '1, "after writing all ones");
    env.cfg.mtu = mtu.value;
    env.wait_cycles(100);
    env.regs.agt_class(.inst(1), .cls(0), .prio(0), .rank(START_TAG), .min_cells(128));
    env.regs.agt_flow(.inst(1), .flow(7), .cls(0), .tier(0));
    p = env.send(0, 7, 0, mtu.value, 0);
    wait_sent(p);
    tb_check(p.fate == FATE_SENT, $sformatf("packet of %0d bytes at the MTU not sent: %s", mtu.value, p.image()));
    env.regs.set_mtu(9216);
    mtu.value = 9216;
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// regs_shared_max: SHARED_CELLS above CELLS, up to its field maximum
// -----------------------------------------------------------------------------
// A SHARED_CELLS value above CELLS is stored as CELLS. Each such write
// follows a value below CELLS, so that a refused write would read back the
// older value. The block is idle meanwhile, and traffic runs afterwards.
class agt_test_regs_shared_max extends agt_test_regs;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    agt_reg_spec shared;
    int          flows [$];
    env.power_on();
    build_map();
    check_header();
    shared = get("SHARED_CELLS");
    write_rw(shared, 32'(env.cfg.cells - 1), "after writing CELLS - 1");
    write_rw(shared, 32'hFFFF_FFFF, "after writing all ones");
    env.wait_cycles(100);
    write_rw(shared, 32'(env.cfg.cells / 3), "after writing CELLS / 3");
    write_rw(shared, 32'(env.cfg.cells + 1), "after writing CELLS + 1");
    env.wait_cycles(100);
    write_rw(shared, 32'h0000_0001, "after writing 1");
    write_rw(shared, 32'hAAAA_AAAA, "after writing 0xAAAAAAAA");
    env.wait_cycles(100);
    write_rw(shared, 32'(env.cfg.cells), "after writing CELLS back");
    setup_classes(2);
    setup_flows(20, 8, 2, 2, flows);
    env.random_traffic(200, flows, 'hF, LEN_MIXED, 0);
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_regs_test(string name, agt_env env, output bit found);
  found = 1'b1;
  case (name)
    "regs": begin
      agt_test_regs test = new(env);
      test.body();
    end
    "regs_mtu_max": begin
      agt_test_regs_mtu_max test = new(env);
      test.body();
    end
    "regs_shared_max": begin
      agt_test_regs_shared_max test = new(env);
      test.body();
    end
    default: found = 1'b0;
  endcase
endtask
