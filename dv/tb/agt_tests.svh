// =============================================================================
// agt_tests.svh : top-level tests
// =============================================================================

class agt_test;
  agt_env env;

  function new(agt_env env);
    this.env = env;
  endfunction

  virtual task body();
  endtask

  // ---------------------------------------------------------------------------
  // Common steps
  // ---------------------------------------------------------------------------
  // Lossy tag classes on distinct priorities, lossless ones as listed
  task setup_classes(int num_classes, logic [7:0] lossless = '0, int min_cells = 32,
                     int alpha_shift = 1, int ecn_cells = 'h3FFF);
    for (int c = 0; c < num_classes; c++)
      env.regs.agt_class(.inst(1), .cls(c), .prio(c), .lossless(lossless[c]),
                         .rank((c % 2) ? FINISH_TAG : START_TAG), .min_cells(min_cells),
                         .hdrm_cells(lossless[c] ? 4 * 47 : 0), .alpha_shift(alpha_shift),
                         .ecn_cells(ecn_cells), .xon_offset(lossless[c] ? 8 : 0));
  endtask

  // Flows first .. first+count-1 spread over the classes and tiers
  task setup_flows(int first, int count, int num_classes, int num_tiers, ref int flows [$]);
    for (int i = 0; i < count; i++) begin
      int f = first + i;
      int c = i % num_classes;
      int t = (i / num_classes) % num_tiers;
      env.regs.agt_flow(.inst(1), .flow(f), .cls(c), .tier(t), .pace_mbps(0));
      flows.push_back(f);
    end
  endtask

  task wait_sent(agt_pkt p, int timeout = 200000);
    longint start = env.sys.cycle;
    while (p.t_last < 0 || p.fate == FATE_PENDING) begin
      @(posedge env.sys.clk);
      if (env.sys.cycle - start > timeout) begin
        tb_error($sformatf("packet not through after %0d cycles: %s", timeout, p.image()));
        return;
      end
    end
  endtask

  task wait_accepted(agt_pkt p, int timeout = 200000);
    longint start = env.sys.cycle;
    while (p.t_last < 0) begin
      @(posedge env.sys.clk);
      if (env.sys.cycle - start > timeout) begin
        tb_error($sformatf("packet not accepted after %0d cycles: %s", timeout, p.image()));
        return;
      end
    end
  endtask

  // Register values against the admission model
  task check_pools(int cls);
    int unsigned base = CLASS_BASE + BLOCK_STRIDE * cls;
    agt_model_admit adm = env.sb.adm;
    env.regs.check_reg(base + CLS_OCC_CELLS, 'h3FFF, adm.occ[cls], $sformatf("class %0d OCC_CELLS", cls));
    env.regs.check_reg(base + CLS_HDRM_USED, 'h3FFF, adm.hdrm_used[cls], $sformatf("class %0d HDRM_USED", cls));
    env.regs.check_reg(REG_SHARED_USED, 'h3FFF, adm.shared_used, "SHARED_USED");
    for (int s = 0; s < NUM_SRC; s++)
      tb_check(env.src_vif[s].xoff[cls] === adm.xoff[s][cls],
               $sformatf("XOFF source %0d class %0d is %0b, model %0b", s, cls,
                         env.src_vif[s].xoff[cls], adm.xoff[s][cls]));
  endtask
endclass

// -----------------------------------------------------------------------------
// smoke: single packets through an idle instance
// -----------------------------------------------------------------------------
class agt_test_smoke extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    int lengths [$] = '{64, 1, 63, 65, 128, 129, 255, 256, 257, 1518, 4000, 9216};
    env.power_on();
    env.regs.check_reg(REG_ID, '1, ID_VALUE, "ID");
    env.regs.check_reg(REG_FLOW_COUNT, 'h7FFF, env.cfg.flows, "FLOW_COUNT reset");
    env.regs.check_reg(REG_MTU, 'h3FFF, MTU_RESET, "MTU reset");
    env.regs.check_reg(REG_SHARED_CELLS, 'h3FFF, env.cfg.cells, "SHARED_CELLS reset");
    env.regs.check_reg(REG_FREE_CELLS, 'h3FFF, env.cfg.cells, "FREE_CELLS after initialization");
    env.regs.agt_class(.inst(1), .cls(0), .prio(0), .lossless(0), .rank(START_TAG), .min_cells(64));
    env.regs.agt_flow(.inst(1), .flow(5), .cls(0), .tier(0), .pace_mbps(0));
    foreach (lengths[i]) begin
      agt_pkt p = env.send(i % NUM_SRC, 5, 0, lengths[i], 0);
      wait_sent(p);
    end
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// latency: last ingress beat to first egress beat in an idle instance
// -----------------------------------------------------------------------------
class agt_test_latency extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    int    lengths [$] = '{64, 65, 256, 1518, 9216};
    int    worst = 0;
    string verdict;
    env.power_on();
    env.regs.agt_class(.inst(1), .cls(0), .prio(0), .lossless(0), .rank(START_TAG), .min_cells(64));
    env.regs.agt_flow(.inst(1), .flow(1), .cls(0), .tier(0), .pace_mbps(0));
    foreach (lengths[i]) begin
      agt_pkt p;
      int     latency;
      env.wait_cycles(2000);
      p = env.send(0, 1, 0, lengths[i], 0);
      wait_sent(p);
      latency = int'(p.t_out_first - p.t_last);
      if (latency > worst) worst = latency;
      tb_info($sformatf("latency %0d bytes: %0d cycles (target 48)", lengths[i], latency));
    end
    verdict = (worst <= 48) ? "met" : "missed";
    tb_info($sformatf("latency worst case %0d cycles, target 48: %s", worst, verdict));
    tb_check(worst <= 48, $sformatf("idle latency %0d cycles above the 48-cycle target", worst));
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// random: four sources, backpressure, a configuration drawn from the seed
// -----------------------------------------------------------------------------
class agt_test_random extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    int        flows [$];
    int        prios [8] = '{0, 1, 2, 3, 4, 5, 6, 7};
    agt_rank_e programs [4] = '{START_TAG, FINISH_TAG, ARRIVAL, CONSTANT};
    int        num_classes;
    int        num_lossless = 0;
    int        tiers;
    agt_rng    rng = env.rng;
    env.power_on();

    // Classes on distinct priorities, at most two lossless
    num_classes = rng.range(3, 8);
    prios.shuffle();
    for (int c = 0; c < num_classes; c++) begin
      bit lossless = num_lossless < 2 && rng.chance(30);
      num_lossless += lossless;
      env.regs.agt_class(.inst(1), .cls(c), .prio(prios[c]), .lossless(lossless),
                         .rank(programs[rng.range(0, 3)]), .min_cells(rng.range(0, 64)),
                         .hdrm_cells(lossless ? 188 : 0), .alpha_shift(rng.range(0, 4)),
                         .ecn_cells(rng.range(20, 1500)), .xon_offset(rng.range(2, 16)),
                         .const_value(rng.next() & 'h7FFF_FFFF));
    end
    tiers = rng.range(1, env.cfg.tiers);
    for (int c = 0; c < num_classes; c++)
      for (int t = 0; t < tiers; t++)
        env.regs.agt_tier(.inst(1), .cls(c), .tier(t), .inv_weight(rng.range(1, 4000)));
    setup_flows(rng.range(0, env.cfg.flows - 200), rng.range(8, 120), num_classes, tiers, flows);
    tb_info($sformatf("%0d classes (%0d lossless), %0d tiers, %0d flows", num_classes, num_lossless,
                      tiers, flows.size()));

    env.mac.backpressure_pct  = rng.range(0, 50);
    env.mac.stall_per_million = rng.range(0, 100);
    for (int s = 0; s < NUM_SRC; s++) begin
      env.src[s].load_pct     = rng.range(15, 60);
      env.src[s].beat_gap_pct = rng.range(0, 20);
      env.src[s].lazy_xoff    = rng.chance(50);
    end
    env.random_traffic(3000, flows, 'hF, LEN_MIXED, 60);
    sample_counters(flows[0]);
    env.end_of_test();
  endtask

  // PKTS_OUT read under traffic: never below the frames the MAC had taken
  // well before the read, never falling
  task sample_counters(int flow);
    int     cls = env.cfg.flow_cls[flow];
    longint prev = 0;
    while (!env.sources_idle()) begin
      longint value;
      longint seen;
      env.wait_cycles(env.rng.range(1000, 6000));
      seen = count_sent(cls, env.sys.cycle - 32);
      env.regs.read48(CLASS_COUNTER_BASE + BLOCK_STRIDE * cls + CNT_PKTS_OUT, value);
      tb_check(value >= seen && value >= prev,
               $sformatf("class %0d PKTS_OUT %0d under traffic, %0d already sent, %0d read before",
                         cls, value, seen, prev));
      prev = value;
    end
  endtask

  function longint count_sent(int cls, longint cutoff);
    longint n = 0;
    foreach (env.sb.all[i])
      if (env.sb.all[i].cls == cls && env.sb.all[i].fate == FATE_SENT && env.sb.all[i].t_out_last < cutoff) n++;
    return n;
  endfunction
endclass

// -----------------------------------------------------------------------------
// many_flows: flows over every class and several tiers, no loss
// -----------------------------------------------------------------------------
class agt_test_many_flows extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    int        flows [$];
    agt_rank_e programs [8] = '{START_TAG, FINISH_TAG, ARRIVAL, CONSTANT, START_TAG, FINISH_TAG,
                                ARRIVAL, CONSTANT};
    int        tiers = (env.cfg.tiers < 8) ? env.cfg.tiers : 8;
    int        min_cells = (env.cfg.cells < 8192) ? 16 : 64;
    agt_window window = new(env);
    env.power_on();
    env.sb.no_drop = 1;
    for (int c = 0; c < NUM_CLASS; c++)
      env.regs.agt_class(.inst(1), .cls(c), .prio(c), .lossless(c >= 6), .rank(programs[c]),
                         .min_cells(min_cells), .hdrm_cells((c >= 6) ? 188 : 0), .alpha_shift(0),
                         .const_value(c * 1000), .xon_offset(8));
    for (int c = 0; c < NUM_CLASS; c++)
      for (int t = 0; t < tiers; t++)
        env.regs.agt_tier(.inst(1), .cls(c), .tier(t), .inv_weight(1 << t));
    setup_flows(16, (env.cfg.flows > 2100) ? 2000 : env.cfg.flows - 24, NUM_CLASS, tiers, flows);
    for (int s = 0; s < NUM_SRC; s++) begin
      env.src[s].load_pct     = 10;
      env.src[s].beat_gap_pct = 5;
    end

    // No lossy packet may be dropped, so the cells in the block are kept
    // within the window that the threshold always admits
    window.total_cells = window.threshold_window(env.cfg);
    tb_info($sformatf("window %0d cells (SHARED_CELLS %0d, MIN_CELLS %0d)", window.total_cells,
                      env.cfg.shared_cells, min_cells));
    window.run(4000, flows, 'hF, LEN_MIXED, 0);
    tb_info($sformatf("window: peak %0d cells, %0d source cycles waited for it", window.peak_total,
                      window.window_waits));
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// two_source: one flow alternating between two sources back to back
// -----------------------------------------------------------------------------
class agt_test_two_source extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    env.power_on();
    env.sb.no_drop      = 1;
    env.sb.order_window = 2;
    env.regs.agt_class(.inst(1), .cls(3), .prio(2), .lossless(0), .rank(START_TAG), .min_cells(256));
    env.regs.agt_flow(.inst(1), .flow(777), .cls(3), .tier(1), .pace_mbps(0));
    env.mac.backpressure_pct = 20;
    for (int i = 0; i < 400; i++) begin
      agt_pkt p = env.send((i % 2) ? 1 : 0, 777, 3, env.rng.range(129, 2000), 0);
      wait_accepted(p);
    end
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// reset: reset under traffic, access and beat in the first cycle after it
// -----------------------------------------------------------------------------
class agt_test_reset extends agt_test;
  localparam int MID_FRAME_WAIT = 20000;

  // Requests made in reset cycles (sources, MAC, APB), and whether a reset
  // found a source and the MAC port in mid-frame
  bit     check_first;
  longint requests [3];
  longint reset_cycles;
  bit     src_mid_frame;
  bit     mac_mid_frame;

  function new(agt_env env, bit check_first = 0);
    super.new(env);
    this.check_first = check_first;
  endfunction

  // No port completes a transfer in a cycle with i_rst_n low. The first
  // cycle of each reset is checked only with check_first set.
  task watch_reset();
    bit prev_low = 0;
    forever begin
      @(posedge env.sys.clk);
      if (env.sys.rst_n === 1'b0) begin
        bit    first = !prev_low;
        string which = first ? "first" : "a later";
        string taken = "";
        reset_cycles++;
        for (int s = 0; s < NUM_SRC; s++) begin
          if (env.src_vif[s].tvalid === 1'b1) requests[0]++;
          if (env.src_vif[s].tvalid === 1'b1 && env.src_vif[s].tready !== 1'b0)
            taken = {taken, $sformatf(" source %0d", s)};
        end
        if (env.mac_vif.tready === 1'b1) requests[1]++;
        if (env.mac_vif.tready === 1'b1 && env.mac_vif.tvalid !== 1'b0) taken = {taken, " MAC"};
        if (env.apb_vif.psel === 1'b1 && env.apb_vif.penable === 1'b1) begin
          requests[2]++;
          if (env.apb_vif.pready !== 1'b0) taken = {taken, " APB"};
        end
        if (!first || check_first)
          tb_check(taken == "", $sformatf("transfer in the %s cycle of a reset at cycle %0d:%s",
                                          which, env.sys.cycle, taken));
        else if (taken != "")
          tb_info($sformatf("transfer in the first cycle of a reset at cycle %0d:%s (checked by reset_first_cycle)",
                            env.sys.cycle, taken));
      end
      prev_low = (env.sys.rst_n === 1'b0);
    end
  endtask

  // Every port requests a transfer in every cycle of the reset: TVALID on
  // the sources, TREADY on the MAC port and an APB read in its access
  // phase, which is dropped in the last cycle. The drivers idle the ports in
  // reset with non-blocking assignments at the edge, so the requests are
  // placed half a nanosecond after it.
  task drive_in_reset(int cycles);
    @(posedge env.sys.clk);
    for (int i = 0; i < cycles; i++) begin
      #0.5;
      for (int s = 0; s < NUM_SRC; s++) begin
        env.src_vif[s].tvalid = 1'b1;
        env.src_vif[s].tlast  = 1'b0;
        env.src_vif[s].tkeep  = '1;
        env.src_vif[s].tdata  = {8{env.rng.next()}};
        env.src_vif[s].tuser  = 32'(env.rng.next());
      end
      env.mac_vif.tready  = 1'b1;
      env.apb_vif.psel    = (i < cycles - 1);
      env.apb_vif.penable = (i < cycles - 1);
      env.apb_vif.pwrite  = 1'b0;
      env.apb_vif.paddr   = 20'(REG_ID);
      @(posedge env.sys.clk);
    end
  endtask

  // Waits for a source and the MAC port both in mid-frame, then resets
  task reset_with_requests(int cycles, agt_pkt force_pkt = null);
    longint start = env.sys.cycle;
    bit     src_mid;
    bit     mac_mid;
    do begin
      @(posedge env.sys.clk);
      src_mid = 0;
      for (int s = 0; s < NUM_SRC; s++)
        if (env.src[s].cur != null && env.src[s].beat > 0) src_mid = 1;
      mac_mid = env.mac.data_q.size() > 0;
    end while (!(src_mid && mac_mid) && env.sys.cycle - start < MID_FRAME_WAIT);
    src_mid_frame |= src_mid;
    mac_mid_frame |= mac_mid;
    tb_info($sformatf("reset of %0d cycles at cycle %0d, source in mid-frame %0b, MAC in mid-frame %0b",
                      cycles, env.sys.cycle, src_mid, mac_mid));
    fork
      env.reset_dut(.cycles(cycles), .force_pkt(force_pkt));
      drive_in_reset(cycles);
    join
  endtask

  task check_requests();
    tb_check(src_mid_frame && mac_mid_frame,
             $sformatf("stimulus: no reset found a source (%0b) and the MAC port (%0b) in mid-frame",
                       src_mid_frame, mac_mid_frame));
    tb_check(requests[0] > 0 && requests[1] > 0 && requests[2] > 0,
             $sformatf("stimulus: requests in %0d reset cycles: %0d source, %0d MAC, %0d APB", reset_cycles,
                       requests[0], requests[1], requests[2]));
    tb_info($sformatf("%0d reset cycles watched: %0d source, %0d MAC and %0d APB requests", reset_cycles,
                      requests[0], requests[1], requests[2]));
  endtask

  task traffic(int npkts);
    int flows [$];
    setup_classes(4, 8'b0000_1000, 32, 1, 'h3FFF);
    setup_flows(10, 16, 4, 2, flows);
    env.mac.backpressure_pct = 10;
    for (int s = 0; s < NUM_SRC; s++) env.src[s].load_pct = 8;
    env.random_traffic(npkts, flows, 'hF, LEN_MIXED, 0);
  endtask

  task body();
    agt_pkt      forced;
    logic [31:0] data;
    bit          slverr;
    longint      t0;
    fork watch_reset(); join_none
    env.power_on();

    // Resets at random points of the traffic, the second with every port
    // requesting a transfer in reset
    for (int round = 0; round < 2; round++) begin
      traffic(2000);
      env.wait_cycles(env.rng.range(500, 8000));
      if (round == 0) env.reset_dut(.cycles(env.rng.range(1, 20)));
      else reset_with_requests(env.rng.range(2, 20));
      env.wait_init();
    end
    traffic(2000);
    env.wait_cycles(3000 + env.rng.range(0, 2000));

    // Reset in mid-traffic, during a flush, with requests on every port in
    // reset and a beat and a register read in its first cycle after
    env.regs.agt_flush(.inst(1), .flow(11), .mode(DISCARD), .wait_done(0));
    env.wait_cycles(env.rng.range(0, 20));
    forced = env.sb.create(0, 10, 0, 40, 0);
    reset_with_requests(10, forced);
    t0 = env.sys.cycle;
    env.regs.read(REG_ID, data, 0, 1);
    tb_check(data == ID_VALUE, $sformatf("ID read in the first cycle after reset: 0x%08h", data));
    tb_check(env.sys.cycle - t0 <= 8, $sformatf("ID read after reset took %0d cycles", env.sys.cycle - t0));
    env.wait_init();
    env.regs.check_reg(REG_STATUS, 'hF, 'h1, "STATUS after a reset during a flush");
    env.regs.check_reg(REG_IRQ_STATUS, '1, 0, "IRQ_STATUS after reset");
    env.sb.no_drop = 1;
    traffic(1500);
    env.end_of_test();
    tb_check(forced.t_first >= 0, "beat shown at reset release never accepted");
    tb_check(forced.exp_err == ERR_FLOW_INVALID,
             $sformatf("beat shown at reset release: expected error %0d", forced.exp_err));

    // Flow table access waits for initialization
    env.reset_dut(.cycles(4));
    t0 = env.sys.cycle;
    env.regs.read(FLOW_BASE + 8 * 3, data, 0, 1);
    tb_info($sformatf("FLOW_CFG read after reset completed in %0d cycles", env.sys.cycle - t0));
    tb_check(env.sys.cycle - t0 > 1000, "FLOW_CFG read completed long before initialization could end");
    env.regs.check_reg(REG_STATUS, 1, 1, "STATUS.INIT_DONE after a flow table access");
    tb_check(data[0] == 0, "flow valid after reset");
    env.wait_init();
    traffic(500);
    env.end_of_test();

    // Flow counters wait for initialization too
    env.reset_dut(.cycles(2));
    t0 = env.sys.cycle;
    env.regs.read(FLOW_BYTES_BASE + 8 * 10, data, 0, 1);
    tb_info($sformatf("flow byte counter read after reset completed in %0d cycles", env.sys.cycle - t0));
    tb_check(env.sys.cycle - t0 > 1000, "flow counter read completed long before initialization could end");
    tb_check(data == 0, $sformatf("flow byte counter %0d after reset", data));
    env.regs.check_reg(REG_STATUS, 1, 1, "STATUS.INIT_DONE after a flow counter access");
    env.wait_init();
    check_requests();
  endtask
endclass

// -----------------------------------------------------------------------------
// reset_first_cycle: no transfer in any cycle of a reset, the first included
// -----------------------------------------------------------------------------
class agt_test_reset_first_cycle extends agt_test_reset;
  function new(agt_env env);
    super.new(env, 1);
  endfunction

  task body();
    fork watch_reset(); join_none
    env.power_on();
    for (int round = 0; round < 4; round++) begin
      traffic(400);
      env.wait_cycles(env.rng.range(200, 2000));
      reset_with_requests(env.rng.range(1, 6));
      env.wait_init();
    end
    traffic(300);
    env.end_of_test();
    check_requests();
  endtask
endclass

// -----------------------------------------------------------------------------
// errors: every descriptor and beat error among running traffic
// -----------------------------------------------------------------------------
class agt_test_errors extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    int     flows [$];
    int     flow_count;
    agt_pkt p;
    agt_pkt held [$];
    env.power_on();
    env.sb.no_drop = 1;
    setup_classes(6, 8'b0000_0000, 64, 0, 'h3FFF);
    setup_flows(0, 24, 4, 2, flows);
    env.regs.agt_flow(.inst(1), .flow(60), .cls(7), .tier(0));
    env.regs.agt_flow(.inst(1), .flow(61), .cls(5), .tier(0));
    flow_count = (env.cfg.flows > 4096) ? 12000 : env.cfg.flows - 24;
    env.regs.write(REG_FLOW_COUNT, flow_count);
    env.cfg.flow_count = flow_count;

    for (int s = 0; s < NUM_SRC; s++) begin
      env.src[s].load_pct     = 10;
      env.src[s].beat_gap_pct = 5;
    end
    env.random_traffic(1500, flows, 'hF, LEN_MIXED, 0);
    env.wait_cycles(2000);

    // Descriptor errors, several per code and source
    for (int k = 0; k < 8; k++) begin
      int s = k % NUM_SRC;
      void'(env.send(s, flow_count + k * 97, 0, 100, 0));
      void'(env.send(s, 200 + k, 0, 64, 0));
      void'(env.send(s, 60, 7, 300, 0));
      void'(env.send(s, 1, 3, 64, 0));
      void'(env.send(s, 2, 2, 0, 0));
      void'(env.send(s, 3, 3, env.cfg.mtu + 1 + k * 700, 0));
      void'(env.send(s, 16383, 1, 0, 0));
      env.random_traffic(20, flows, 'hF, LEN_MIXED, 0);
    end

    // Beat errors
    for (int k = 0; k < 8; k++) begin
      int s = (k + 1) % NUM_SRC;
      int f = flows[env.rng.range(0, flows.size() - 1)];
      int c = env.cfg.flow_cls[f];
      p = env.send(s, f, c, env.rng.range(1, 1000), 0);
      p.inject(ERR_OVERLENGTH, k % 3);
      p = env.send(s, f, c, env.rng.range(129, 2000), 0);
      p.inject(ERR_EARLY_LAST, env.rng.range(0, beats_of(p.len) - 2));
      p = env.send(s, f, c, env.rng.range(1, 2000), 0);
      p.inject(ERR_KEEP, env.rng.range(0, beats_of(p.len) - 1));
      env.random_traffic(20, flows, 'hF, LEN_MIXED, 0);
    end

    // A smaller MTU applies to first beats after the write
    env.wait_sources();
    env.wait_cycles(100);
    env.regs.set_mtu(2000);
    for (int k = 0; k < NUM_SRC; k++) begin
      void'(env.send(k, flows[k], env.cfg.flow_cls[flows[k]], 2000, 0));
      void'(env.send(k, flows[k], env.cfg.flow_cls[flows[k]], 2001 + k, 0));
      void'(env.send(k, flows[k + 4], env.cfg.flow_cls[flows[k + 4]], 1 + k, 0));
    end
    env.wait_sources();
    env.wait_cycles(100);
    env.regs.set_mtu(MTU_RESET);

    // Flushing: the class of flow 61 is paused so that the flush stays busy
    env.wait_sources();
    env.mac.set_pause(8'h20);
    env.wait_cycles(200);
    for (int k = 0; k < 4; k++) held.push_back(env.send(k, 61, 5, 500, 0));
    foreach (held[i]) wait_accepted(held[i]);
    env.wait_cycles(100);
    env.regs.agt_flush(.inst(1), .flow(61), .mode(DISCARD), .wait_done(0), .paused(1));
    env.regs.check_reg(REG_STATUS, 1 << STATUS_FLUSH_BUSY, 1 << STATUS_FLUSH_BUSY, "STATUS.FLUSH_BUSY");
    for (int k = 0; k < 4; k++) void'(env.send(k, 61, 5, 64 + k, 0));
    env.random_traffic(100, flows, 'hF, LEN_MIXED, 0);
    env.wait_sources();
    env.wait_cycles(100);
    env.mac.set_pause(8'h00);
    env.regs.flush_wait(61);
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// flow_range: flow ids against FLOW_COUNT and FLOWS
// -----------------------------------------------------------------------------
class agt_test_flow_range extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    int          flows = env.cfg.flows;
    logic [31:0] data;
    bit          slverr;
    env.power_on();
    env.sb.no_drop = 1;
    env.regs.agt_class(.inst(1), .cls(1), .prio(1), .rank(START_TAG), .min_cells(64));
    env.regs.agt_flow(.inst(1), .flow(flows - 1), .cls(1), .tier(env.cfg.tiers - 1));
    env.regs.agt_flow(.inst(1), .flow(99), .cls(1), .tier(0));
    env.regs.agt_flow(.inst(1), .flow(0), .cls(1), .tier(0));

    // Table indices out of range
    env.regs.agt_flow(.inst(1), .flow(flows), .cls(1), .tier(0));
    env.regs.read(FLOW_BASE + 8 * flows, data, 1);
    env.regs.agt_flow(.inst(1), .flow(5), .cls(1), .tier(env.cfg.tiers));
    env.regs.agt_tier(.inst(1), .cls(1), .tier(env.cfg.tiers), .inv_weight(3));
    env.regs.agt_tier(.inst(1), .cls(1), .tier(env.cfg.tiers - 1), .inv_weight(3));

    // Default FLOW_COUNT is FLOWS
    void'(env.send(0, flows - 1, 1, 100, 0));
    void'(env.send(1, flows, 1, 100, 0));
    void'(env.send(2, 16383, 1, 64, 0));
    void'(env.send(3, 0, 1, 64, 0));
    env.wait_sources();
    env.wait_cycles(100);

    // Smaller FLOW_COUNT
    env.regs.write(REG_FLOW_COUNT, 100);
    env.cfg.flow_count = 100;
    env.regs.check_reg(REG_FLOW_COUNT, 'h7FFF, 100, "FLOW_COUNT");
    void'(env.send(0, 99, 1, 200, 0));
    void'(env.send(1, 100, 1, 200, 0));
    void'(env.send(2, flows - 1, 1, 200, 0));
    void'(env.send(3, 0, 1, 65, 0));
    env.wait_sources();
    env.wait_cycles(100);

    // FLOW_COUNT above FLOWS is refused or limited
    env.apb.access(1, REG_FLOW_COUNT, 2 * flows, 4'hF, data, slverr);
    env.regs.read(REG_FLOW_COUNT, data);
    data &= 'h7FFF;
    if (slverr) tb_check(data == 100, $sformatf("refused FLOW_COUNT write changed it to %0d", data));
    else tb_check(data <= flows, $sformatf("FLOW_COUNT %0d above FLOWS %0d", data, flows));
    env.cfg.flow_count = data;
    tb_info($sformatf("FLOW_COUNT write of %0d: PSLVERR %0b, reads %0d", 2 * flows, slverr, data));
    for (int k = 0; k < 4; k++) begin
      void'(env.send(k, flows - 1, 1, 64 * (k + 1), 0));
      void'(env.send(k, flows + k, 1, 64, 0));
      void'(env.send(k, 99, 1, 1, 0));
    end
    env.wait_sources();
    env.wait_cycles(100);

    // Back to the full range
    env.regs.write(REG_FLOW_COUNT, flows);
    env.cfg.flow_count = flows;
    void'(env.send(0, flows - 1, 1, 300, 0));
    void'(env.send(1, 100, 1, 300, 0));
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// headroom: headroom exactly full, a jumbo packet beyond it, then a held source
// -----------------------------------------------------------------------------
class agt_test_headroom extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    agt_pkt p;
    agt_pkt held;
    int     sent = 0;
    env.power_on();
    env.sb.no_drop = 1;

    // Class 2 paused, so that the model sees every admission in order
    env.sb.exact_admission = 1;
    env.regs.agt_class(.inst(1), .cls(0), .prio(0), .rank(START_TAG), .min_cells(64));
    env.regs.agt_class(.inst(1), .cls(2), .prio(5), .lossless(1), .rank(START_TAG), .min_cells(16),
                       .hdrm_cells(36), .alpha_shift(6), .xon_offset(4));
    env.regs.agt_flow(.inst(1), .flow(40), .cls(2), .tier(0));
    env.regs.agt_flow(.inst(1), .flow(41), .cls(2), .tier(1));
    env.regs.agt_flow(.inst(1), .flow(42), .cls(2), .tier(2));
    env.mac.set_pause(8'h04);
    env.wait_cycles(50);
    while (env.sb.adm.hdrm_used[2] < env.cfg.hdrm_cells[2] && sent < 40) begin
      p = env.send(0, 40, 2, 9216, 0);
      wait_accepted(p);
      env.wait_cycles(100);
      sent++;
    end
    tb_check(env.sb.adm.hdrm_used[2] == env.cfg.hdrm_cells[2],
             $sformatf("stimulus: headroom %0d of %0d cells", env.sb.adm.hdrm_used[2], env.cfg.hdrm_cells[2]));
    check_pools(2);

    // The jumbo packet that arrives with the headroom full
    p = env.send(1, 41, 2, 9216, 0);
    wait_accepted(p);
    env.wait_cycles(100);
    tb_info($sformatf("jumbo with headroom full charged to %s", p.exp_pool.name()));
    check_pools(2);

    // No free shared cell is left for the next one, so its source is held
    env.sb.exact_admission = 0;
    env.regs.write(REG_SHARED_CELLS, env.sb.adm.shared_used + 4);
    held = env.send(2, 42, 2, 9216, 0);
    env.wait_cycles(3000);
    tb_check(held.t_last < 0, "jumbo packet taken in whole with no free shared cell");
    tb_check(env.sb.count_fate(FATE_SENT) == 0, "class 2 sent while paused");
    env.regs.write(REG_SHARED_CELLS, env.cfg.shared_cells);
    env.mac.set_pause(8'h00);
    wait_sent(held);
    env.drain();
    check_pools(2);
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// lossless: lossless classes under congestion with XOFF, never dropped
// -----------------------------------------------------------------------------
class agt_test_lossless extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    int flows [$];
    env.power_on();
    env.regs.agt_class(.inst(1), .cls(0), .prio(0), .rank(START_TAG), .min_cells(64), .alpha_shift(1));
    env.regs.agt_class(.inst(1), .cls(2), .prio(5), .lossless(1), .rank(START_TAG), .min_cells(16),
                       .hdrm_cells(188), .alpha_shift(3), .xon_offset(4));
    env.regs.agt_class(.inst(1), .cls(3), .prio(3), .lossless(1), .rank(FINISH_TAG), .min_cells(16),
                       .hdrm_cells(188), .alpha_shift(3), .xon_offset(8));
    for (int f = 0; f < 12; f++) begin
      env.regs.agt_flow(.inst(1), .flow(50 + f), .cls((f % 3 == 0) ? 0 : 2 + (f % 2)), .tier(f % 2));
      flows.push_back(50 + f);
    end
    env.mac.backpressure_pct = 50;
    env.src[1].lazy_xoff = 1;
    env.src[3].lazy_xoff = 1;
    env.random_traffic(2500, flows, 'hF, LEN_MIXED, 50);
    env.end_of_test();
    for (int c = 2; c <= 3; c++) begin
      tb_info($sformatf("class %0d XOFF assertions seen at the ports: %0d", c, env.sb.xoff_rises[c]));
      tb_check(env.sb.xoff_rises[c] > 0, $sformatf("stimulus: no XOFF on class %0d", c));
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// flush: DRAIN and DISCARD under traffic, and with the class paused
// -----------------------------------------------------------------------------
class agt_test_flush extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  // Packets of one flow only, then the flush while the others keep going.
  // The sources offer about two and a half times the line, so the round
  // drains before the next one to keep class 0, which is served last, well
  // below its dynamic threshold.
  task flush_under_traffic(int flow, agt_flush_e mode, int others [$]);
    agt_pkt mine [$];
    for (int i = 0; i < 30; i++)
      mine.push_back(env.send(i % NUM_SRC, flow, env.cfg.flow_cls[flow], env.rng.range(64, 3000), 0));
    env.random_traffic(400, others, 'hF, LEN_MIXED, 0);
    foreach (mine[i]) wait_accepted(mine[i]);
    env.wait_cycles(200);
    env.regs.agt_flush(.inst(1), .flow(flow), .mode(mode));
    env.regs.check_reg(REG_STATUS, 'hC, 'h8, "STATUS after the flush");
    env.drain(3000);
  endtask

  // The class is paused, so nothing of the flow is chosen before the flush
  task flush_paused(int flow, agt_flush_e mode, int others [$]);
    agt_pkt held [$];
    int     cls = env.cfg.flow_cls[flow];
    env.mac.set_pause(8'(1 << cls));
    env.wait_cycles(300);
    for (int i = 0; i < 8; i++) held.push_back(env.send(i % NUM_SRC, flow, cls, env.rng.range(1, 1500), 0));
    foreach (held[i]) wait_accepted(held[i]);
    env.wait_cycles(200);
    env.regs.agt_flush(.inst(1), .flow(flow), .mode(mode), .wait_done(0), .paused(1));
    env.wait_cycles(500);
    env.regs.check_reg(REG_STATUS, 'hC, 'h4, "STATUS while the flush waits for the pause");
    for (int i = 0; i < 4; i++) void'(env.send(i, flow, cls, 100 + i, 0));
    env.random_traffic(100, others, 'hF, LEN_MIXED, 0);
    env.wait_sources();
    env.wait_cycles(200);
    env.mac.set_pause(8'h00);
    env.regs.flush_wait(flow);
  endtask

  task body();
    int          flows [$];
    int          others [$];
    logic [31:0] data;
    env.power_on();
    env.sb.no_drop       = 1;
    env.sb.prove_no_drop = 1;
    setup_classes(3, 8'b0000_0000, 64, 0, 'h3FFF);
    setup_flows(20, 30, 3, 2, flows);
    foreach (flows[i]) if (flows[i] > 23) others.push_back(flows[i]);
    env.mac.backpressure_pct = 25;
    for (int s = 0; s < NUM_SRC; s++) env.src[s].load_pct = 30;
    env.regs.write(REG_IRQ_ENABLE, 'h4);

    flush_under_traffic(20, DRAIN, others);
    flush_under_traffic(21, DISCARD, others);
    tb_check(env.apb_vif.irq === 1'b1, "o_irq low with IRQ_STATUS.FLUSH_DONE enabled");
    env.regs.check_reg(REG_IRQ_STATUS, 'h4, 'h4, "IRQ_STATUS.FLUSH_DONE");
    env.regs.write(REG_IRQ_STATUS, 'h4);
    env.regs.check_reg(REG_IRQ_STATUS, 'h4, 'h0, "IRQ_STATUS.FLUSH_DONE after W1C");
    env.wait_cycles(2);
    tb_check(env.apb_vif.irq === 1'b0, "o_irq high after IRQ_STATUS was cleared");

    flush_paused(22, DISCARD, others);
    flush_paused(23, DRAIN, others);

    // More flushes of random flows under traffic
    for (int round = 0; round < 6; round++) begin
      int flow = 20 + env.rng.range(0, 3);
      flush_under_traffic(flow, env.rng.chance(50) ? DISCARD : DRAIN, others);
    end

    // A flushed flow takes traffic again
    for (int i = 0; i < 10; i++) void'(env.send(i % NUM_SRC, 21, env.cfg.flow_cls[21], 200 + i, 0));
    for (int i = 0; i < 10; i++) void'(env.send(i % NUM_SRC, 22, env.cfg.flow_cls[22], 300 + i, 0));
    env.random_traffic(200, flows, 'hF, LEN_MIXED, 0);
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// admission: reserve, shared threshold, drops and CE marks predicted exactly
// -----------------------------------------------------------------------------
class agt_test_admission extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    int lengths [$] = '{9216, 64, 1518, 9216, 256, 9216, 1, 9216, 4000, 9216, 9216, 700, 9216,
                        9216, 65, 9216, 9216, 129, 9216, 3000, 9216, 257};
    agt_pkt p;
    env.power_on();
    env.sb.exact_admission = 1;
    env.regs.agt_class(.inst(1), .cls(1), .prio(1), .rank(START_TAG), .min_cells(8),
                       .alpha_shift(5), .ecn_cells(20));
    env.regs.agt_class(.inst(1), .cls(4), .prio(4), .rank(FINISH_TAG), .min_cells(40),
                       .alpha_shift(2), .ecn_cells(60));
    env.regs.agt_flow(.inst(1), .flow(300), .cls(1), .tier(0));
    env.regs.agt_flow(.inst(1), .flow(301), .cls(1), .tier(3));
    env.regs.agt_flow(.inst(1), .flow(302), .cls(4), .tier(2));

    // Both classes paused while the buffer fills, one packet at a time
    env.mac.set_pause(8'h12);
    env.wait_cycles(50);
    for (int round = 0; round < 2; round++)
      foreach (lengths[i]) begin
        int flow = 300 + (i % 3);
        p = env.send((i + round) % NUM_SRC, flow, env.cfg.flow_cls[flow], lengths[i], (i % 4) != 3);
        wait_accepted(p);
        env.wait_cycles(60);
        if (i % 6 == 5) begin
          check_pools(1);
          check_pools(4);
        end
      end
    check_pools(1);
    check_pools(4);
    tb_info($sformatf("model: %0d packets dropped, class 1 occupancy %0d, class 4 occupancy %0d",
                      env.sb.count_fate(FATE_DROPPED), env.sb.adm.occ[1], env.sb.adm.occ[4]));
    tb_check(env.sb.count_fate(FATE_DROPPED) > 0, "stimulus: no drop reached");
    env.mac.set_pause(8'h00);
    env.drain();
    check_pools(1);
    check_pools(4);

    // Released charges admit again
    for (int i = 0; i < 6; i++) begin
      p = env.send(i % NUM_SRC, 300, 1, 9216, 1);
      wait_sent(p);
    end
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// apb: access rules, reset values and refused configurations
// -----------------------------------------------------------------------------
class agt_test_apb extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned read_only [$] = '{REG_ID, REG_STATUS, REG_ECC_CORR_COUNT, REG_FREE_CELLS,
                                   REG_SHARED_USED, REG_TIME, REG_ERR_COUNT + 4,
                                   REG_ERR_COUNT + 36, CLASS_BASE + CLS_OCC_CELLS,
                                   CLASS_BASE + 7 * BLOCK_STRIDE + CLS_HDRM_USED,
                                   CLASS_COUNTER_BASE, CLASS_COUNTER_BASE + 4,
                                   SOURCE_COUNTER_BASE + 3 * BLOCK_STRIDE + SRC_ERR_DROPS,
                                   FLOW_BYTES_BASE, FLOW_BYTES_BASE + 4};
    logic [31:0] over_weights [$] = '{32'h0000_2000, 32'h0000_4000, 32'h0000_8000, 32'h0000_FFFF,
                                      32'h0001_E000};
    int unsigned unmapped [$] = '{'h00038, 'h0003C, REG_ERR_COUNT, REG_ERR_COUNT + 40, 'h00100,
                                  CLASS_BASE + 'h30, CLASS_BASE + 8 * BLOCK_STRIDE,
                                  CLASS_COUNTER_BASE + 'h38, SOURCE_COUNTER_BASE + 'h20,
                                  SOURCE_COUNTER_BASE + 4 * BLOCK_STRIDE, TIER_BASE + 4 * 256,
                                  'h20000, 'hC0000};
    logic [31:0] data;
    logic [31:0] time0;
    logic [31:0] time1;
    longint      cycle0;
    longint      cycle1;
    agt_pkt      p;
    env.power_on();

    // Reset values
    env.regs.check_reg(REG_ID, '1, ID_VALUE, "ID");
    env.regs.check_reg(REG_STATUS, '1, 'h1, "STATUS");
    env.regs.check_reg(REG_IRQ_STATUS, '1, 0, "IRQ_STATUS");
    env.regs.check_reg(REG_IRQ_ENABLE, '1, 0, "IRQ_ENABLE");
    env.regs.check_reg(REG_FLOW_COUNT, '1, env.cfg.flows, "FLOW_COUNT");
    env.regs.check_reg(REG_MTU, '1, MTU_RESET, "MTU");
    env.regs.check_reg(REG_SHARED_CELLS, '1, env.cfg.cells, "SHARED_CELLS");
    env.regs.check_reg(REG_PORT_MAX_RATE, '1, 0, "PORT_MAX_RATE");
    env.regs.check_reg(REG_PORT_MAX_BURST, '1, 0, "PORT_MAX_BURST");
    env.regs.check_reg(REG_ECC_CORR_COUNT, '1, 0, "ECC_CORR_COUNT");
    for (int c = 0; c < NUM_CLASS; c++) begin
      int unsigned base = CLASS_BASE + BLOCK_STRIDE * c;
      env.regs.check_reg(base + CLS_CFG, '1, 0, $sformatf("class %0d CLASS_CFG", c));
      env.regs.check_reg(base + CLS_ECN_CELLS, '1, 'h3FFF, $sformatf("class %0d ECN_CELLS", c));
      env.regs.check_reg(TIER_BASE + 4 * (MAX_TIERS * c + env.rng.range(0, env.cfg.tiers - 1)), '1, 1,
                         $sformatf("class %0d INV_WEIGHT", c));
    end
    env.regs.check_reg(FLOW_BASE + 8 * env.rng.range(0, env.cfg.flows - 1), '1, 0, "FLOW_CFG");

    // Read-only and unmapped addresses
    foreach (read_only[i]) begin
      env.regs.read(read_only[i], data);
      env.regs.write(read_only[i], 'h5A5A_5A5A, 1);
    end
    env.regs.check_reg(REG_ID, '1, ID_VALUE, "ID after a write");
    env.regs.check_reg(REG_FREE_CELLS, '1, env.cfg.cells, "FREE_CELLS after a write");
    foreach (unmapped[i]) begin
      env.regs.read(unmapped[i], data, 1);
      env.regs.write(unmapped[i], 'h1, 1);
    end

    // Strobes, unused bits
    env.regs.write(REG_MTU, 1500, 1, 4'h3);
    env.regs.write(REG_MTU, 1500, 1, 4'h0);
    env.regs.check_reg(REG_MTU, '1, MTU_RESET, "MTU after partial-strobe writes");
    env.regs.write(REG_MTU, 'hFFFF_0000 | 4000);
    env.regs.check_reg(REG_MTU, '1, 4000, "MTU with unused bits written");
    env.regs.set_mtu(MTU_RESET);
    env.regs.const_value_write(0, 'h5EAD_BEEF);
    env.regs.check_reg(CLASS_BASE + CLS_CONST_VALUE, '1, 'h5EAD_BEEF, "CONST_VALUE");
    env.regs.const_value_write(0, 'hDEAD_BEEF);
    env.regs.check_reg(CLASS_BASE + CLS_CONST_VALUE, '1, 'h5EAD_BEEF, "CONST_VALUE after a refused write");
    env.regs.write(CLASS_BASE + CLS_MAX_RATE, 'hFFFF_FFFF);
    env.regs.check_reg(CLASS_BASE + CLS_MAX_RATE, '1, 'hF_FFFF, "MAX_RATE");
    env.regs.write(CLASS_BASE + CLS_MAX_RATE, 0);
    env.regs.write(REG_IRQ_ENABLE, 'hFFFF_FFFF);
    env.regs.check_reg(REG_IRQ_ENABLE, '1, IRQ_ALL, "IRQ_ENABLE");
    env.regs.write(REG_IRQ_ENABLE, 0);
    env.regs.write(TIER_BASE + 4 * (MAX_TIERS * 2 + 0), 'hABCD_1234);
    env.regs.check_reg(TIER_BASE + 4 * (MAX_TIERS * 2 + 0), '1, 'h1234, "INV_WEIGHT");

    // INV_WEIGHT writes with any of bits 15:13 set are refused
    foreach (over_weights[i]) begin
      env.regs.write(TIER_BASE + 4 * (MAX_TIERS * 2 + 0), over_weights[i], 1);
      env.regs.check_reg(TIER_BASE + 4 * (MAX_TIERS * 2 + 0), '1, 'h1234,
                         $sformatf("INV_WEIGHT after a refused write of 0x%08h", over_weights[i]));
    end
    env.regs.write(TIER_BASE + 4 * (MAX_TIERS * 2 + 1), 'hFFFF_1FFF);
    env.regs.check_reg(TIER_BASE + 4 * (MAX_TIERS * 2 + 1), '1, 'h1FFF, "INV_WEIGHT at 8,191, unused bits written");
    env.regs.write(TIER_BASE + 4 * (MAX_TIERS * 2 + 1), 1);

    // Refused class configurations leave the table unchanged
    env.regs.agt_class(.inst(1), .cls(0), .prio(2), .rank(START_TAG));
    env.regs.agt_class(.inst(1), .cls(1), .prio(2), .rank(START_TAG));
    env.regs.agt_class(.inst(1), .cls(1), .prio(2), .rank(ARRIVAL));
    env.regs.check_reg(CLASS_BASE + BLOCK_STRIDE + CLS_CFG, '1, 0, "CLASS_CFG of a refused class");
    env.regs.agt_class(.inst(1), .cls(2), .prio(3), .rank(ARRIVAL));
    env.regs.agt_class(.inst(1), .cls(3), .prio(3), .rank(ARRIVAL));
    env.regs.agt_class(.inst(1), .cls(4), .prio(3), .rank(CONSTANT));
    env.regs.agt_class(.inst(1), .cls(4), .prio(3), .rank(FINISH_TAG));
    env.regs.agt_class(.inst(1), .cls(5), .prio(6), .rank(agt_rank_e'(5)));
    env.regs.agt_class(.inst(1), .cls(5), .prio(6), .rank(agt_rank_e'(7)));
    env.regs.agt_class(.inst(1), .cls(1), .prio(2), .rank(START_TAG), .enable(0));
    env.regs.agt_class(.inst(1), .cls(4), .prio(4), .rank(CONSTANT), .const_value(5));
    env.regs.agt_class(.inst(1), .cls(6), .prio(4), .rank(CONSTANT), .const_value(9));
    env.regs.agt_class(.inst(1), .cls(2), .prio(3), .rank(START_TAG));
    env.regs.agt_class(.inst(1), .cls(3), .prio(3), .rank(START_TAG), .enable(0));
    env.regs.agt_class(.inst(1), .cls(2), .prio(3), .rank(START_TAG));
    for (int c = 0; c < NUM_CLASS; c++)
      env.regs.check_reg(CLASS_BASE + BLOCK_STRIDE * c + CLS_CFG, 'h7F, {env.cfg.rank[c][2:0],
                         env.cfg.lossless[c], env.cfg.prio[c][2:0], env.cfg.cls_enable[c]},
                         $sformatf("class %0d CLASS_CFG", c));

    // TIME counts cycles
    env.regs.read(REG_TIME, time0);
    cycle0 = env.sys.cycle;
    env.wait_cycles(1000);
    env.regs.read(REG_TIME, time1);
    cycle1 = env.sys.cycle;
    tb_check(time1 - time0 <= cycle1 - cycle0 + 2 && time1 - time0 + 2 >= cycle1 - cycle0,
             $sformatf("TIME advanced %0d in %0d cycles", time1 - time0, cycle1 - cycle0));

    // FLUSH_CTRL while a flush is busy, with the class paused
    env.regs.agt_flow(.inst(1), .flow(9), .cls(0), .tier(0));
    env.mac.set_pause(8'h01);
    env.wait_cycles(100);
    p = env.send(0, 9, 0, 1000, 0);
    wait_accepted(p);
    env.wait_cycles(100);
    env.regs.agt_flush(.inst(1), .flow(9), .mode(DISCARD), .wait_done(0), .paused(1));
    env.regs.write(REG_FLUSH_CTRL, 9, 1);
    env.regs.check_reg(FLOW_BASE + 8 * 9, 'h200, 'h200, "FLOW_CFG.FLUSHING during the flush");
    env.mac.set_pause(8'h00);
    env.regs.flush_wait(9);
    env.regs.check_reg(FLOW_BASE + 8 * 9, 'h3FF, 'h001, "FLOW_CFG after the flush");
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// pause: per-class pause under load, budget after the pause
// -----------------------------------------------------------------------------
class agt_test_pause extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    int flows [$];
    env.power_on();
    env.sb.no_drop = 1;
    // Classes 0 and 1 share a priority with the ARRIVAL program
    env.regs.agt_class(.inst(1), .cls(0), .prio(3), .rank(ARRIVAL), .min_cells(64), .alpha_shift(0));
    env.regs.agt_class(.inst(1), .cls(1), .prio(3), .rank(ARRIVAL), .min_cells(64), .alpha_shift(0));
    env.regs.agt_class(.inst(1), .cls(2), .prio(1), .rank(CONSTANT), .min_cells(64), .alpha_shift(0),
                       .const_value(77));
    env.regs.agt_class(.inst(1), .cls(3), .prio(6), .lossless(1), .rank(START_TAG), .min_cells(64),
                       .hdrm_cells(188), .alpha_shift(0), .xon_offset(8));
    setup_flows(0, 16, 4, 2, flows);
    for (int s = 0; s < NUM_SRC; s++) env.src[s].load_pct = 6;
    env.random_traffic(2500, flows, 'hF, LEN_MIXED, 0);
    repeat (12) begin
      env.wait_cycles(env.rng.range(500, 4000));
      env.mac.set_pause(8'(env.rng.range(0, 15)));
    end
    env.mac.set_pause(8'h00);
    env.end_of_test();
    for (int c = 0; c < 4; c++)
      tb_info($sformatf("class %0d: at most %0d beats after a pause, less the two largest packets, lead %0d", c,
                        env.mac.paused_worst[c], agt_mac_model::pause_lead_beats()));
    tb_check(env.mac.pause_violations == 0, "pause bound exceeded");
  endtask
endclass

// -----------------------------------------------------------------------------
// throughput_<profile>: egress rate with 2,000 backlogged flows
// -----------------------------------------------------------------------------
class agt_test_throughput extends agt_test;
  agt_len_profile_e profile;

  function new(agt_env env, agt_len_profile_e profile);
    super.new(env);
    this.profile = profile;
  endfunction

  task body();
    int     flows [$];
    longint bytes0;
    longint bytes1;
    longint cycle0;
    longint cycle1;
    real    ratio;
    int     mean_len;
    int     mean_beats;
    int     window = 40000;
    env.power_on();
    env.sb.order_window = 64;
    for (int c = 0; c < 4; c++)
      env.regs.agt_class(.inst(1), .cls(c), .prio(c), .rank(START_TAG), .min_cells(128),
                         .alpha_shift(1));
    setup_flows(2000, 2000, 4, (env.cfg.tiers < 4) ? env.cfg.tiers : 4, flows);

    // 200 Gb/s offered over four sources is 15.625 bytes per cycle each
    mean_len   = (profile == LEN_MIXED) ? 1234 : env.pick_len(profile);
    mean_beats = (profile == LEN_MIXED) ? 20 : beats_of(mean_len);
    for (int s = 0; s < NUM_SRC; s++)
      env.src[s].load_pct = (1563 * mean_beats + mean_len - 1) / mean_len;
    env.random_traffic(int'(longint'(window + 20000) * 63 / mean_len), flows, 'hF, profile, 0);

    // Measure between two frame ends once the buffer has filled
    env.wait_cycles(10000);
    wait_frame_end();
    bytes0 = env.sb.wire_bytes;
    cycle0 = env.sys.cycle;
    env.wait_cycles(window);
    wait_frame_end();
    bytes1 = env.sb.wire_bytes;
    cycle1 = env.sys.cycle;
    ratio  = real'(bytes1 - bytes0) * 4.0 / (real'(cycle1 - cycle0) * 125.0);
    tb_info($sformatf("egress %0.3f%% of line rate over %0d cycles (target 99.9%%)",
                      ratio * 100.0, cycle1 - cycle0));
    tb_check(ratio >= 0.999, $sformatf("egress %0.3f%% of line rate, below the 99.9%% target", ratio * 100.0));
    env.end_of_test();
  endtask

  task wait_frame_end();
    longint frames = env.mac.frames;
    while (env.mac.frames == frames) @(posedge env.sys.clk);
  endtask
endclass

// -----------------------------------------------------------------------------
// shaper: class and port maximum rates under overload
// -----------------------------------------------------------------------------
class agt_test_shaper extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  // Egress of each class in Gb/s over a window
  task measure(int window, output real gbps [NUM_CLASS], output real total);
    longint bytes0 [NUM_CLASS];
    longint cycle0;
    total = 0.0;
    for (int c = 0; c < NUM_CLASS; c++) bytes0[c] = env.mac.class_wire_bytes[c];
    cycle0 = env.sys.cycle;
    env.wait_cycles(window);
    for (int c = 0; c < NUM_CLASS; c++) begin
      gbps[c] = real'(env.mac.class_wire_bytes[c] - bytes0[c]) * 8.0 * 0.4 / real'(env.sys.cycle - cycle0);
      total  += gbps[c];
    end
  endtask

  function void check_rate(string what, real got, real want);
    tb_info($sformatf("%s: %0.2f Gb/s, limit %0.2f Gb/s", what, got, want));
    tb_check(got <= want * 1.01 + 0.5 && got >= want * 0.97 - 0.5,
             $sformatf("%s at %0.2f Gb/s, shaped to %0.2f Gb/s", what, got, want));
  endfunction

  task body();
    int  flows [$];
    real gbps [NUM_CLASS];
    real total;
    env.power_on();
    env.regs.agt_class(.inst(1), .cls(0), .prio(1), .rank(START_TAG), .min_cells(128), .alpha_shift(1),
                       .max_gbps(30.0), .max_burst(10000));
    env.regs.agt_class(.inst(1), .cls(1), .prio(2), .rank(FINISH_TAG), .min_cells(128), .alpha_shift(1),
                       .max_gbps(20.0), .max_burst(10000));
    env.regs.agt_class(.inst(1), .cls(2), .prio(0), .rank(START_TAG), .min_cells(128), .alpha_shift(1));
    setup_flows(500, 24, 3, 2, flows);
    for (int s = 0; s < NUM_SRC; s++) env.src[s].load_pct = 30;
    env.random_traffic(9000, flows, 'hF, LEN_MIXED, 0);

    // Classes 0 and 1 at their maximum, class 2 takes the rest
    env.wait_cycles(15000);
    measure(60000, gbps, total);
    check_rate("class 0", gbps[0], 30.0);
    check_rate("class 1", gbps[1], 20.0);
    check_rate("port", total, 100.0);

    // Port limit below the line rate
    env.regs.agt_port(.max_gbps(60.0), .max_burst(10000));
    env.wait_cycles(5000);
    measure(60000, gbps, total);
    check_rate("port", total, 60.0);
    env.regs.agt_port(.max_gbps(0.0), .max_burst(0));
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// reconfig: flow table writes while packets are queued
// -----------------------------------------------------------------------------
class agt_test_reconfig extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    int     flows [$];
    int     others [$];
    agt_pkt mine [$];
    env.power_on();
    env.sb.no_drop = 1;
    setup_classes(4, 8'b0000_0000, 64, 0, 'h3FFF);
    setup_flows(100, 32, 4, 4, flows);
    foreach (flows[i]) if (flows[i] >= 104) others.push_back(flows[i]);
    env.mac.backpressure_pct = 20;
    for (int s = 0; s < NUM_SRC; s++) env.src[s].load_pct = 10;

    // Tier changes under traffic keep order and lose nothing
    env.random_traffic(1500, flows, 'hF, LEN_MIXED, 0);
    repeat (20) begin
      int f = flows[env.rng.range(0, flows.size() - 1)];
      env.wait_cycles(env.rng.range(100, 1500));
      env.regs.agt_flow(.inst(1), .flow(f), .cls(env.cfg.flow_cls[f]), .tier(env.rng.range(0, 3)));
    end
    env.wait_sources();
    env.wait_cycles(200);

    // VALID cleared with packets queued: they still leave, new ones are refused
    env.mac.set_pause(8'h01);
    env.wait_cycles(200);
    for (int i = 0; i < 8; i++) mine.push_back(env.send(i % NUM_SRC, 100, 0, env.rng.range(1, 3000), 0));
    foreach (mine[i]) wait_accepted(mine[i]);
    env.wait_cycles(200);
    env.regs.agt_flow(.inst(1), .flow(100), .cls(0), .tier(1), .valid(0));
    env.wait_cycles(20);
    for (int i = 0; i < 4; i++) void'(env.send(i, 100, 0, 500, 0));
    env.wait_sources();
    env.wait_cycles(200);
    env.mac.set_pause(8'h00);
    foreach (mine[i]) wait_sent(mine[i]);

    // New class after a flush of the flow
    env.regs.agt_flow(.inst(1), .flow(101), .cls(1), .tier(0));
    for (int i = 0; i < 6; i++) void'(env.send(i % NUM_SRC, 101, 1, 700, 0));
    env.wait_sources();
    env.wait_cycles(100);
    env.regs.agt_flush(.inst(1), .flow(101), .mode(DRAIN));
    env.regs.agt_flow(.inst(1), .flow(101), .cls(3), .tier(2));
    for (int i = 0; i < 6; i++) begin
      void'(env.send(i % NUM_SRC, 101, 3, 100 + i, 0));
      void'(env.send(i % NUM_SRC, 101, 1, 100 + i, 0));
    end
    env.regs.agt_flow(.inst(1), .flow(100), .cls(0), .tier(0));
    env.random_traffic(300, others, 'hF, LEN_MIXED, 0);
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// pace: paced flows leave no earlier than their eligible time allows
// -----------------------------------------------------------------------------
class agt_test_pace extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    real    rates [2] = '{2000.0, 500.0};
    agt_pkt sent [2][$];
    int     len = 1000;
    env.power_on();
    env.sb.no_drop = 1;
    env.regs.agt_class(.inst(1), .cls(0), .prio(0), .rank(PACING), .min_cells(128));
    for (int i = 0; i < 2; i++)
      env.regs.agt_flow(.inst(1), .flow(70 + i), .cls(0), .tier(i), .pace_mbps(rates[i]));
    for (int k = 0; k < 20; k++)
      for (int i = 0; i < 2; i++) sent[i].push_back(env.send(i, 70 + i, 0, len, 0));
    foreach (sent[i]) wait_sent(sent[i][$], 400000);

    // A paced flow is released at most one 256-cycle slot early
    for (int i = 0; i < 2; i++) begin
      real    interval = real'(len * int'(mbps_to_interval(rates[i]))) / 4096.0;
      longint first    = sent[i][1].t_out_first;
      longint last     = sent[i][$].t_out_first;
      real    mean     = real'(last - first) / real'(sent[i].size() - 2);
      for (int k = 2; k < sent[i].size(); k++)
        tb_check(sent[i][k].t_out_first - sent[i][k-1].t_out_first >= longint'(interval) - 300,
                 $sformatf("flow %0d packet %0d left %0d cycles after the previous, interval %0.0f",
                           70 + i, k, sent[i][k].t_out_first - sent[i][k-1].t_out_first, interval));
      tb_info($sformatf("flow %0d at %0.0f Mb/s: mean gap %0.1f cycles, interval %0.1f", 70 + i,
                        rates[i], mean, interval));
      tb_check(mean >= interval * 0.98 && mean <= interval * 1.02,
               $sformatf("flow %0d mean gap %0.1f cycles, interval %0.1f", 70 + i, mean, interval));
    end
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// lossless_all: every class lossless, sources held often
// -----------------------------------------------------------------------------
class agt_test_lossless_all extends agt_test;
  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    int        flows [$];
    agt_rank_e programs [4] = '{START_TAG, FINISH_TAG, ARRIVAL, CONSTANT};
    env.power_on();
    env.sb.no_drop = 1;
    for (int c = 0; c < NUM_CLASS; c++)
      env.regs.agt_class(.inst(1), .cls(c), .prio(c), .lossless(1), .rank(programs[c % 4]),
                         .min_cells(env.rng.range(4, 32)), .hdrm_cells(env.cfg.cells / 48),
                         .alpha_shift(env.rng.range(1, 4)), .xon_offset(env.rng.range(2, 12)));
    setup_flows(env.rng.range(0, env.cfg.flows - 64), 40, NUM_CLASS, env.cfg.tiers, flows);
    env.mac.backpressure_pct  = 60;
    env.mac.stall_per_million = 200;
    for (int s = 0; s < NUM_SRC; s++) begin
      env.src[s].lazy_xoff    = (s % 2 == 0);
      env.src[s].beat_gap_pct = 5;
    end
    env.random_traffic(2500, flows, 'hF, LEN_MIXED, 50);
    env.end_of_test();
    for (int c = 0; c < NUM_CLASS; c++)
      tb_info($sformatf("class %0d XOFF assertions seen at the ports: %0d", c, env.sb.xoff_rises[c]));
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_test(string name, agt_env env);
  agt_test test;
  case (name)
    "smoke":      begin agt_test_smoke      t = new(env); test = t; end
    "latency":    begin agt_test_latency    t = new(env); test = t; end
    "random",
    "random_reduced": begin agt_test_random t = new(env); test = t; end
    "many_flows_reduced",
    "many_flows": begin agt_test_many_flows t = new(env); test = t; end
    "two_source": begin agt_test_two_source t = new(env); test = t; end
    "reset":      begin agt_test_reset      t = new(env); test = t; end
    "reset_first_cycle": begin agt_test_reset_first_cycle t = new(env); test = t; end
    "errors":     begin agt_test_errors     t = new(env); test = t; end
    "flow_range": begin agt_test_flow_range t = new(env); test = t; end
    "lossless":   begin agt_test_lossless   t = new(env); test = t; end
    "headroom":   begin agt_test_headroom   t = new(env); test = t; end
    "lossless_all",
    "lossless_all_reduced": begin agt_test_lossless_all t = new(env); test = t; end
    "shaper":     begin agt_test_shaper     t = new(env); test = t; end
    "reconfig":   begin agt_test_reconfig   t = new(env); test = t; end
    "pace":       begin agt_test_pace       t = new(env); test = t; end
    "flush":      begin agt_test_flush      t = new(env); test = t; end
    "admission":  begin agt_test_admission  t = new(env); test = t; end
    "apb":        begin agt_test_apb        t = new(env); test = t; end
    "pause":      begin agt_test_pause      t = new(env); test = t; end
    "throughput_64":    begin agt_test_throughput t = new(env, LEN_64);    test = t; end
    "throughput_65":    begin agt_test_throughput t = new(env, LEN_65);    test = t; end
    "throughput_129":   begin agt_test_throughput t = new(env, LEN_129);   test = t; end
    "throughput_256":   begin agt_test_throughput t = new(env, LEN_256);   test = t; end
    "throughput_1518":  begin agt_test_throughput t = new(env, LEN_1518);  test = t; end
    "throughput_9216":  begin agt_test_throughput t = new(env, LEN_9216);  test = t; end
    "throughput_mixed": begin agt_test_throughput t = new(env, LEN_MIXED); test = t; end
    default: begin
      // Scheduling and reliability tests have their own dispatch
      bit found;
      run_sched_test(name, env, found);
      if (!found) run_ras_test(name, env, found);
      if (!found) run_cover_test(name, env, found);
      if (!found) run_pool_test(name, env, found);
      if (!found) run_xon_test(name, env, found);
      if (!found) run_regs_test(name, env, found);
      if (!found) run_hold_test(name, env, found);
      if (!found) run_classchg_test(name, env, found);
      if (!found) run_sched2_test(name, env, found);
      if (!found) run_sched3_test(name, env, found);
      if (!found) run_prog_test(name, env, found);
      if (!found) run_backlog_test(name, env, found);
      if (!found) run_holdrel_test(name, env, found);
      if (!found) run_spread_test(name, env, found);
      if (!found) run_macgap_test(name, env, found);
      if (!found) tb_error($sformatf("unknown test %s", name));
      return;
    end
  endcase
  test.body();
endtask
