// =============================================================================
// agt_apb_agent.svh : APB4 master and register tasks
// =============================================================================

class agt_apb_agent;
  virtual agt_apb_if vif;
  virtual agt_sys_if sys;
  int                timeout;
  bit                busy;
  longint            last_wait;
  longint            last_start;

  function new(virtual agt_apb_if vif, virtual agt_sys_if sys);
    this.vif = vif;
    this.sys = sys;
    timeout  = 100000;
    busy     = 0;
  endfunction

  function void idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endfunction

  // One transfer. The setup phase starts at the next clock edge.
  // With now set, the setup phase starts in the cycle after the current edge
  task access(bit write, int unsigned addr, logic [31:0] wdata, logic [3:0] strb,
              output logic [31:0] rdata, output bit slverr, input bit now = 0);
    int waits = 0;
    while (busy) @(posedge sys.clk);
    busy = 1;
    if (!now) @(posedge sys.clk);
    last_start  = sys.cycle + 1;
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= 20'(addr);
    vif.pwdata  <= wdata;
    vif.pstrb   <= write ? strb : 4'h0;
    vif.pprot   <= 3'(sys.cycle);
    @(posedge sys.clk);
    vif.penable <= 1'b1;
    do begin
      @(posedge sys.clk);
      waits++;
      if (waits > timeout) begin
        tb_error($sformatf("APB: no PREADY in %0d cycles, address 0x%05h", timeout, addr));
        break;
      end
    end while (vif.pready !== 1'b1);
    last_wait = waits - 1;
    tb_check(waits > 1, $sformatf("APB: access to 0x%05h completed with no wait state", addr));
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    idle();
    busy = 0;
  endtask
endclass

// -----------------------------------------------------------------------------
// Register tasks
// -----------------------------------------------------------------------------
class agt_regs;
  agt_apb_agent  apb;
  agt_model_cfg  cfg;
  agt_scoreboard sb;

  function new(agt_apb_agent apb, agt_model_cfg cfg, agt_scoreboard sb);
    this.apb = apb;
    this.cfg = cfg;
    this.sb  = sb;
  endfunction

  // ---------------------------------------------------------------------------
  // Raw access with the expected PSLVERR
  // ---------------------------------------------------------------------------
  task write(int unsigned addr, logic [31:0] data, bit exp_err = 0, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit          slverr;
    apb.access(1, addr, data, strb, rdata, slverr);
    tb_check(slverr == exp_err, $sformatf("APB write 0x%05h = 0x%08h: PSLVERR %0b, expected %0b",
                                          addr, data, slverr, exp_err));
  endtask

  task read(int unsigned addr, output logic [31:0] data, input bit exp_err = 0, input bit now = 0);
    bit slverr;
    apb.access(0, addr, 0, 0, data, slverr, now);
    tb_check(slverr == exp_err, $sformatf("APB read 0x%05h: PSLVERR %0b, expected %0b",
                                          addr, slverr, exp_err));
  endtask

  task read48(int unsigned addr, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    read(addr, low);
    read(addr + 4, high);
    value = {16'h0, high[15:0], low};
    tb_check(high[31:16] == 0, $sformatf("APB counter 0x%05h: high word unused bits 0x%04h", addr, high[31:16]));
  endtask

  task check_reg(int unsigned addr, logic [31:0] mask, logic [31:0] want, string name);
    logic [31:0] data;
    read(addr, data);
    tb_check((data & mask) == (want & mask),
             $sformatf("%s = 0x%08h, expected 0x%08h", name, data & mask, want & mask));
  endtask

  // ---------------------------------------------------------------------------
  // Tasks of the firmware interface
  // ---------------------------------------------------------------------------
  task agt_class(int inst = 1, int cls = 0, int prio = 0, bit lossless = 0,
                 agt_rank_e rank = START_TAG, int min_cells = 0, int hdrm_cells = 0,
                 int alpha_shift = 0, int ecn_cells = 'h3FFF, real max_gbps = 0.0,
                 real min_gbps = 0.0, int xon_offset = 0, int unsigned const_value = 0,
                 bit enable = 1, int max_burst = 16384, int min_burst = 16384,
                 bit update_shared = 1);
    int unsigned base = CLASS_BASE + BLOCK_STRIDE * cls;
    bit          refused;
    tb_check(inst == 1, $sformatf("agt_class: instance %0d, the testbench has one", inst));
    write(base + CLS_MIN_CELLS,   min_cells);
    write(base + CLS_HDRM_CELLS,  hdrm_cells);
    write(base + CLS_ECN_CELLS,   ecn_cells);
    write(base + CLS_XON_OFFSET,  xon_offset);
    const_value_write(cls, const_value);
    write(base + CLS_MIN_RATE,    gbps_to_rate(min_gbps));
    write(base + CLS_MIN_BURST,   min_burst);
    write(base + CLS_MAX_RATE,    gbps_to_rate(max_gbps));
    write(base + CLS_MAX_BURST,   max_burst);
    cfg.min_cells[cls]  = min_cells;
    cfg.hdrm_cells[cls] = hdrm_cells;
    cfg.ecn_cells[cls]  = ecn_cells;
    cfg.xon_offset[cls] = xon_offset;

    refused = cfg.class_cfg_refused(cls, enable, prio, rank);
    write(base + CLS_CFG, {20'h0, 4'(alpha_shift), 3'(rank), lossless, 3'(prio), enable}, refused);
    if (!refused) begin
      cfg.cls_enable[cls] = enable;
      cfg.prio[cls]       = prio;
      cfg.lossless[cls]   = lossless;
      cfg.rank[cls]       = rank;
      cfg.alpha[cls]      = alpha_shift;
    end
    if (update_shared) begin
      cfg.shared_cells = cfg.shared_formula();
      write(REG_SHARED_CELLS, cfg.shared_cells);
    end
  endtask

  // A value with bit 31 set is refused and leaves the register unchanged
  task const_value_write(int cls, logic [31:0] value);
    bit refused = cfg.const_value_refused(value);
    write(CLASS_BASE + BLOCK_STRIDE * cls + CLS_CONST_VALUE, value, refused);
    if (!refused) cfg.const_value[cls] = value;
  endtask

  // A weight with any of bits 15:13 set is refused and the tier keeps its own
  task agt_tier(int inst = 1, int cls = 0, int tier = 0, int inv_weight = 1);
    logic [31:0] word = {16'h0, inv_weight[15:0]};
    bit          bad  = tier >= cfg.tiers || cfg.inv_weight_refused(word);
    tb_check(inst == 1, $sformatf("agt_tier: instance %0d, the testbench has one", inst));
    tb_check(inv_weight >= 0 && inv_weight <= 'hFFFF,
             $sformatf("agt_tier: inverse weight %0d does not fit the 16-bit field", inv_weight));
    write(TIER_BASE + 4 * (MAX_TIERS * cls + tier), word, bad);
    if (!bad) cfg.inv_weight[cls][tier] = word;
  endtask

  task check_tier(int cls, int tier, string when);
    check_reg(TIER_BASE + 4 * (MAX_TIERS * cls + tier), '1, cfg.inv_weight[cls][tier],
              $sformatf("INV_WEIGHT of class %0d tier %0d %s", cls, tier, when));
  endtask

  task agt_flow(int inst = 1, int flow = 0, int cls = 0, int tier = 0, real pace_mbps = 0.0,
                bit valid = 1);
    bit bad = flow >= cfg.flows || tier >= cfg.tiers;
    tb_check(inst == 1, $sformatf("agt_flow: instance %0d, the testbench has one", inst));
    write(FLOW_BASE + 8 * flow + 4, mbps_to_interval(pace_mbps), flow >= cfg.flows);
    write(FLOW_BASE + 8 * flow, {22'h0, 1'b0, 5'(tier), 3'(cls), valid}, bad);
    if (!bad) begin
      cfg.flow_valid[flow] = valid;
      cfg.flow_cls[flow]   = cls;
      cfg.flow_tier[flow]  = tier;
    end
  endtask

  // Starts the flush and waits for its done bit
  task agt_flush(int inst = 1, int flow = 0, agt_flush_e mode = DISCARD, bit wait_done = 1,
                 bit paused = 0, input int timeout = 200000);
    tb_check(inst == 1, $sformatf("agt_flush: instance %0d, the testbench has one", inst));
    cfg.flushing[flow] = 1;
    sb.flush_started(flow, mode, paused);
    write(REG_FLUSH_CTRL, {15'h0, 1'(mode), 2'h0, 14'(flow)});
    if (wait_done) flush_wait(flow, timeout);
  endtask

  task flush_wait(int flow, int timeout = 200000);
    logic [31:0] status;
    longint      start = apb.sys.cycle;
    do begin
      read(REG_STATUS, status);
      if (apb.sys.cycle - start > timeout) begin
        tb_error($sformatf("flush of flow %0d not done in %0d cycles", flow, timeout));
        break;
      end
    end while (status[STATUS_FLUSH_BUSY] || !status[STATUS_FLUSH_DONE]);
    cfg.flushing[flow] = 0;
    sb.flush_done(flow, apb.sys.cycle);
  endtask

  task agt_stats(int inst = 1, int cls = 0, output agt_class_stats_t st);
    int unsigned base = CLASS_COUNTER_BASE + BLOCK_STRIDE * cls;
    tb_check(inst == 1, $sformatf("agt_stats: instance %0d, the testbench has one", inst));
    read48(base + CNT_PKTS_IN,     st.pkts_in);
    read48(base + CNT_BYTES_IN,    st.bytes_in);
    read48(base + CNT_PKTS_OUT,    st.pkts_out);
    read48(base + CNT_BYTES_OUT,   st.bytes_out);
    read48(base + CNT_DROPS,       st.drops);
    read48(base + CNT_CE_MARKS,    st.ce_marks);
    read48(base + CNT_XOFF_EVENTS, st.xoff_events);
  endtask

  task agt_source_stats(int src, output agt_source_stats_t st);
    int unsigned base = SOURCE_COUNTER_BASE + BLOCK_STRIDE * src;
    read48(base + SRC_PKTS_IN,   st.pkts_in);
    read48(base + SRC_BYTES_IN,  st.bytes_in);
    read48(base + SRC_DROPS,     st.drops);
    read48(base + SRC_ERR_DROPS, st.err_drops);
  endtask

  task agt_port(real max_gbps = 0.0, int max_burst = 0);
    write(REG_PORT_MAX_RATE, gbps_to_rate(max_gbps));
    write(REG_PORT_MAX_BURST, max_burst);
  endtask

  task set_mtu(int mtu);
    write(REG_MTU, mtu);
    cfg.mtu = mtu;
  endtask

  // ---------------------------------------------------------------------------
  // Memory errors and the cell audit
  // ---------------------------------------------------------------------------
  // One flip at bit1, or two at bit1 and bit2, on the next write of memory mem
  task ecc_inject(int mem, int bit1, int bit2 = -1, bit exp_err = 0);
    write(REG_ECC_INJECT, ecc_inject_word(mem, bit2 >= 0, bit1, (bit2 < 0) ? 0 : bit2, 1), exp_err);
  endtask

  task ecc_disarm(int mem = 0);
    write(REG_ECC_INJECT, ecc_inject_word(mem, 0, 0, 0, 0));
  endtask

  task ecc_capture_read(bit fatal, output agt_ecc_capture_t capture);
    logic [31:0] data;
    read(fatal ? REG_ECC_FATAL_CAPT : REG_ECC_CORR_CAPT, data);
    tb_check((data & 32'h78C0_C000) == 0, $sformatf("ECC capture 0x%08h: unused bits set", data));
    capture = ecc_capture(data);
  endtask

  task ecc_capture_clear(bit fatal);
    write(fatal ? REG_ECC_FATAL_CAPT : REG_ECC_CORR_CAPT, 32'h8000_0000);
  endtask

  // Starts a conservation check, which completes before the write ends, and
  // reads its results
  task audit_check(bit idle, output agt_audit_t audit);
    logic [31:0] data;
    write(REG_AUDIT_CTRL, {30'h0, idle, 1'b1});
    read(REG_AUDIT_STATUS, audit.status);
    read(REG_AUDIT_FREE, data);
    audit.free_cells = data[13:0];
    read(REG_AUDIT_OWNED, data);
    audit.owned = data[13:0];
    read(REG_AUDIT_CHARGED, data);
    audit.charged = data[16:0];
    read(REG_AUDIT_CELL, audit.fault_cell);
    read(REG_AUDIT_COUNT, audit.count);
  endtask
endclass
