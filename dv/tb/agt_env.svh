// =============================================================================
// agt_env.svh : testbench environment
// =============================================================================

class agt_env;
  virtual agt_sys_if sys;
  virtual agt_src_if src_vif [NUM_SRC];
  virtual agt_mac_if mac_vif;
  virtual agt_apb_if apb_vif;

  agt_model_cfg   cfg;
  agt_scoreboard  sb;
  agt_src_driver  src [NUM_SRC];
  agt_mac_model   mac;
  agt_apb_agent   apb;
  agt_regs        regs;
  agt_rng         rng;

  int             seed;
  bit             init_done;
  longint         reset_release;
  longint         init_cycles;
  longint         last_not_done;
  longint         first_xoff_clear;
  int             used_flows [int];
  longint         last_busy;

  // Set by a test that arms an uncorrectable error, until the next reset.
  // XOFF is then all ones for every class.
  bit             fatal_expected;

  function new(virtual agt_sys_if sys, virtual agt_src_if src_vif [NUM_SRC],
               virtual agt_mac_if mac_vif, virtual agt_apb_if apb_vif,
               int flows, int cells, int tiers, int seed);
    this.sys     = sys;
    this.src_vif = src_vif;
    this.mac_vif = mac_vif;
    this.apb_vif = apb_vif;
    this.seed    = seed;
    rng          = new(seed);
    cfg          = new(flows, cells, tiers);
    sb           = new(cfg);
    for (int s = 0; s < NUM_SRC; s++)
      src[s] = new(s, src_vif[s], sys, sb, 64'(seed) * 977 + 64'(s) + 1);
    mac          = new(mac_vif, sys, sb, 64'(seed) * 977 + 100);
    apb          = new(apb_vif, sys);
    regs         = new(apb, cfg, sb);
    init_done    = 0;
    first_xoff_clear = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Processes
  // ---------------------------------------------------------------------------
  task start();
    apb.idle();
    sys.rst_n <= 1'b0;
    fork
      src[0].run();
      src[1].run();
      src[2].run();
      src[3].run();
      mac.run();
      watch_xoff();
      watch_busy();
    join_none
  endtask

  // Last cycle in which a source was within a packet or the MAC port was valid
  task watch_busy();
    last_busy = 0;
    forever begin
      @(posedge sys.clk);
      if (mac_vif.tvalid === 1'b1) last_busy = sys.cycle;
      for (int s = 0; s < NUM_SRC; s++)
        if (src_vif[s].tvalid === 1'b1 || src[s].cur != null) last_busy = sys.cycle;
    end
  endtask

  // XOFF is only raised for lossless classes once initialization is done
  task watch_xoff();
    logic [7:0] prev [NUM_SRC];
    for (int s = 0; s < NUM_SRC; s++) prev[s] = '0;
    forever begin
      @(posedge sys.clk);
      if (!sys.rst_n) first_xoff_clear = -1;
      if (!sys.rst_n || !init_done) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          prev[s] = src_vif[s].xoff;
          if (sys.rst_n && src_vif[s].xoff !== 8'hFF && first_xoff_clear < 0) first_xoff_clear = sys.cycle;
        end
        continue;
      end
      if (fatal_expected) continue;
      for (int s = 0; s < NUM_SRC; s++) begin
        logic [7:0] now = src_vif[s].xoff;
        for (int c = 0; c < NUM_CLASS; c++) begin
          if (now[c] && !prev[s][c]) sb.xoff_rises[c]++;
          if (now[c] && !cfg.lossless[c])
            tb_error($sformatf("XOFF of lossy class %0d to source %0d at cycle %0d", c, s, sys.cycle));
        end
        prev[s] = now;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset and initialization
  // ---------------------------------------------------------------------------
  // Returns at the edge that ends the reset
  task reset_dut(int cycles = 10, agt_pkt force_pkt = null);
    @(posedge sys.clk);
    sys.rst_n <= 1'b0;
    init_done = 0;
    fatal_expected = 0;
    if (force_pkt != null) begin
      src[force_pkt.src].force_pkt   = force_pkt;
      src[force_pkt.src].force_cycle = sys.cycle + cycles;
    end
    repeat (cycles) @(posedge sys.clk);
    sb.on_reset();
    used_flows.delete();
    sys.rst_n <= 1'b1;
    reset_release = sys.cycle + 1;
  endtask

  // Polls STATUS. A read that returns INIT_DONE clear shows that it was
  // clear when the read started, so XOFF was all ones and no beat was
  // accepted up to that cycle.
  task wait_init(int timeout = 60000);
    logic [31:0] status;
    longint      start = sys.cycle;
    last_not_done = -1;
    forever begin
      regs.read(REG_STATUS, status);
      if (status[STATUS_INIT_DONE]) break;
      last_not_done = apb.last_start;
      if (sys.cycle - start > timeout)
        tb_abort($sformatf("INIT_DONE not set %0d cycles after reset", timeout));
    end
    init_cycles = sys.cycle - reset_release;
    tb_check(first_xoff_clear < 0 || first_xoff_clear > last_not_done,
             $sformatf("XOFF not all ones at cycle %0d, before INIT_DONE", first_xoff_clear));
    for (int s = 0; s < NUM_SRC; s++)
      if (src[s].first_accept >= 0 && src[s].first_accept >= reset_release)
        tb_check(src[s].first_accept > last_not_done,
                 $sformatf("source %0d beat accepted at cycle %0d before INIT_DONE", s, src[s].first_accept));
    tb_check(status[STATUS_FATAL] == 0, "STATUS.FATAL set after reset");
    init_done = 1;
    tb_info($sformatf("INIT_DONE %0d cycles after reset", init_cycles));
  endtask

  task power_on();
    start();
    reset_dut();
    wait_init();
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function int pick_len(agt_len_profile_e profile);
    int mtu = cfg.mtu;
    case (profile)
      LEN_64:    return 64;
      LEN_65:    return 65;
      LEN_129:   return 129;
      LEN_256:   return 256;
      LEN_1518:  return 1518;
      LEN_9216:  return (mtu < 9216) ? mtu : 9216;
      LEN_SMALL: return rng.range(1, 200);
      LEN_ANY:   return rng.range(1, mtu);
      default: begin
        int r = rng.range(0, 99);
        if (r < 30) return 64;
        if (r < 40) return 65;
        if (r < 50) return rng.range(1, 63);
        if (r < 65) return rng.range(66, 600);
        if (r < 80) return rng.range(601, 1518);
        if (r < 87) return 1518;
        if (r < 95) return rng.range(1519, mtu);
        return mtu;
      end
    endcase
  endfunction

  function agt_pkt send(int s, int flow, int cls, int len, bit ecn = 0);
    agt_pkt p = sb.create(s, flow, cls, len, ecn);
    src[s].queue.push_back(p);
    if (flow < cfg.flows) used_flows[flow] = 1;
    return p;
  endfunction

  // Packets spread over the given sources, flows and length profile
  function void random_traffic(int npkts, int flows [$], int src_mask = 'hF,
                               agt_len_profile_e profile = LEN_MIXED, int ecn_pct = 50);
    int sources [$];
    for (int s = 0; s < NUM_SRC; s++) if (src_mask[s]) sources.push_back(s);
    repeat (npkts) begin
      int f = flows[rng.range(0, flows.size() - 1)];
      int s = sources[rng.range(0, sources.size() - 1)];
      void'(send(s, f, cfg.flow_cls[f], pick_len(profile), rng.chance(ecn_pct)));
    end
  endfunction

  function bit sources_idle();
    for (int s = 0; s < NUM_SRC; s++) if (!src[s].idle()) return 0;
    return 1;
  endfunction

  task wait_sources(int timeout = 2000000);
    longint start = sys.cycle;
    while (!sources_idle()) begin
      @(posedge sys.clk);
      if (sys.cycle - start > timeout) begin
        tb_error($sformatf("sources not idle after %0d cycles", timeout));
        return;
      end
    end
  endtask

  // Waits until every expected packet has left, or the port stays quiet
  task drain(int quiet = 20000, int timeout = 4000000);
    longint start = sys.cycle;
    wait_sources(timeout);
    while (sb.pending() > 0 && sys.cycle - sb.last_activity < quiet) begin
      repeat (64) @(posedge sys.clk);
      if (sys.cycle - start > timeout) begin
        tb_error($sformatf("drain not finished after %0d cycles, %0d packets pending", timeout, sb.pending()));
        return;
      end
    end
    repeat (500) @(posedge sys.clk);
  endtask

  task wait_cycles(int n);
    repeat (n) @(posedge sys.clk);
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  task check_empty();
    for (int c = 0; c < NUM_CLASS; c++) begin
      int unsigned base = CLASS_BASE + BLOCK_STRIDE * c;
      regs.check_reg(base + CLS_OCC_CELLS, 'h3FFF, 0, $sformatf("class %0d OCC_CELLS", c));
      regs.check_reg(base + CLS_HDRM_USED, 'h3FFF, 0, $sformatf("class %0d HDRM_USED", c));
    end
    regs.check_reg(REG_FREE_CELLS, 'h3FFF, cfg.cells, "FREE_CELLS");
    regs.check_reg(REG_SHARED_USED, 'h3FFF, 0, "SHARED_USED");
    regs.check_reg(REG_STATUS, 'h3, 'h1, "STATUS INIT_DONE and FATAL");
    for (int s = 0; s < NUM_SRC; s++)
      tb_check(src_vif[s].xoff === 8'h00, $sformatf("XOFF of source %0d is 0x%02h after the drain", s, src_vif[s].xoff));
  endtask

  task check_counters();
    agt_class_stats_t  got;
    agt_class_stats_t  want;
    agt_source_stats_t sgot;
    agt_source_stats_t swant;
    longint            ce_max;
    longint            value;
    longint            bytes [int];

    for (int c = 0; c < NUM_CLASS; c++) begin
      regs.agt_stats(.inst(1), .cls(c), .st(got));
      sb.expected_class(c, want, ce_max);
      tb_check(got.pkts_in == want.pkts_in && got.bytes_in == want.bytes_in,
               $sformatf("class %0d in: %0d packets %0d bytes, model %0d %0d", c,
                         got.pkts_in, got.bytes_in, want.pkts_in, want.bytes_in));
      tb_check(got.pkts_out == want.pkts_out && got.bytes_out == want.bytes_out,
               $sformatf("class %0d out: %0d packets %0d bytes, model %0d %0d", c,
                         got.pkts_out, got.bytes_out, want.pkts_out, want.bytes_out));
      tb_check(got.drops == want.drops,
               $sformatf("class %0d DROPS %0d, model %0d", c, got.drops, want.drops));
      tb_check(got.ce_marks >= want.ce_marks && got.ce_marks <= ce_max,
               $sformatf("class %0d CE_MARKS %0d, model %0d to %0d", c, got.ce_marks, want.ce_marks, ce_max));
      tb_check(got.xoff_events == want.xoff_events,
               $sformatf("class %0d XOFF_EVENTS %0d, expected %0d", c, got.xoff_events, want.xoff_events));
    end

    for (int s = 0; s < NUM_SRC; s++) begin
      regs.agt_source_stats(s, sgot);
      sb.expected_source(s, swant);
      tb_check(sgot.pkts_in == swant.pkts_in && sgot.bytes_in == swant.bytes_in,
               $sformatf("source %0d in: %0d packets %0d bytes, model %0d %0d", s,
                         sgot.pkts_in, sgot.bytes_in, swant.pkts_in, swant.bytes_in));
      tb_check(sgot.drops == swant.drops,
               $sformatf("source %0d DROPS %0d, model %0d", s, sgot.drops, swant.drops));
      tb_check(sgot.err_drops == swant.err_drops,
               $sformatf("source %0d ERR_DROPS %0d, model %0d", s, sgot.err_drops, swant.err_drops));
    end

    for (int e = 1; e <= 9; e++) begin
      logic [31:0] count;
      regs.read(REG_ERR_COUNT + 4 * e, count);
      tb_check(count == sb.expected_errors(e),
               $sformatf("ERR_COUNT[%0d] %0d, model %0d", e, count, sb.expected_errors(e)));
    end

    sb.expected_flow_bytes(bytes);
    foreach (bytes[f]) begin
      regs.read48(FLOW_BYTES_BASE + 8 * f, value);
      tb_check(value == bytes[f], $sformatf("flow %0d bytes sent %0d, model %0d", f, value, bytes[f]));
    end
  endtask

  // Conservation check of the cell audit on the drained block. The owned and
  // charged counts agree only after 1,024 quiet cycles at the ports.
  task check_audit();
    agt_audit_t  audit;
    logic [31:0] irq;
    while (sys.cycle - last_busy < 1100) @(posedge sys.clk);
    regs.audit_check(1, audit);
    tb_check(audit.status[AUDIT_CHECK_DONE], "AUDIT_STATUS.CHECK_DONE clear after a check");
    tb_check(audit.status[2:0] == 0,
             $sformatf("audit at the end of the test: AUDIT_STATUS 0x%03h (free %0d, owned %0d, charged %0d)",
                       audit.status, audit.free_cells, audit.owned, audit.charged));
    tb_check(audit.free_cells == cfg.cells && audit.owned == 0 && audit.charged == 0,
             $sformatf("audit at the end of the test: free %0d, owned %0d, charged %0d, expected %0d, 0, 0",
                       audit.free_cells, audit.owned, audit.charged, cfg.cells));
    tb_check(audit.count == 0 && audit.fault_cell[31] == 0,
             $sformatf("audit at the end of the test: AUDIT_COUNT 0x%08h, AUDIT_CELL 0x%08h", audit.count, audit.fault_cell));
    regs.read(REG_IRQ_STATUS, irq);
    tb_check(irq[IRQ_AUDIT_DONE] && !irq[IRQ_AUDIT],
             $sformatf("IRQ_STATUS 0x%02h after a clean conservation check", irq));
    regs.write(REG_IRQ_STATUS, 1 << IRQ_AUDIT_DONE);
  endtask

  task end_of_test();
    drain();
    sb.settle();
    check_empty();
    check_counters();
    check_audit();
    tb_info($sformatf("packets: %0d sent, %0d dropped, %0d error drops, %0d discarded, %0d aborted, %0d lost to reset",
                      sb.count_fate(FATE_SENT), sb.count_fate(FATE_DROPPED), sb.count_fate(FATE_ERROR),
                      sb.count_fate(FATE_DISCARDED), sb.count_fate(FATE_ABORTED), sb.count_fate(FATE_RESET)));
  endtask

  function void report();
    if (tb_checks == 0) tb_error("no check was made");
    $display("SUMMARY [%s] seed %0d: %0d checks, %0d errors, cycle %0d", tb_test, seed, tb_checks,
             tb_errors, sys.cycle);
    if (tb_errors == 0) $display("PASS %s seed %0d", tb_test, seed);
    else $display("FAIL %s seed %0d", tb_test, seed);
  endfunction
endclass
