// =============================================================================
// agt_tests_hold.svh : lossless source hold with pools under one MTU packet
// =============================================================================

// -----------------------------------------------------------------------------
// hold_tiny_pools_<case>: every pool of a lossless class under one MTU packet
// -----------------------------------------------------------------------------
// Class 2 is lossless with a reserve, headroom and shared pool each below the
// 36 cells of a 9,216-byte packet. Class 0 is lossy. Flow 60 + s carries
// class 2 from source s, flow 70 + s class 0.
//
// short: the MTU register is lowered to 7,680 bytes (30 cells) before the
// pools are set, so that the shared pool is one MTU packet. Packets of 1 to
// 1,518 bytes of both classes run on all four sources under MAC
// backpressure and lazy XOFF. The hold follows each packet's own cells, so
// every packet must be sent and no source may stall.
//
// mtu: at an MTU of 9,216 bytes, every write of CLASS_CFG, MIN_CELLS,
// HDRM_CELLS, SHARED_CELLS and MTU that would leave class 2 enabled and
// lossless with no pool of 36 cells is refused, and the same writes are
// taken once another pool holds the packet. MTU packets of class 2 then run
// through the one pool that fits them, first with class 2 paused at the MAC,
// where a new PRIO is refused while the class is busy.
class agt_test_hold_tiny_pools extends agt_test;
  localparam int LOSSLESS      = 2;
  localparam int LOSSY         = 0;
  localparam int LOSSLESS_FLOW = 60;
  localparam int LOSSLESS_PRIO = 5;
  localparam int LOSSY_FLOW    = 70;
  localparam int RESERVE       = 20;
  localparam int HEADROOM      = 24;
  localparam int SHARED        = 30;
  localparam int SHORT_MTU     = 7680;
  localparam int LOSSY_SPARE   = 256;
  localparam int XON_OFFSET    = 2;
  localparam int STALL_CYCLES  = 20000;
  localparam int BUSY_CYCLES   = 20000;
  localparam int SHORT_PKTS    = 1200;
  localparam int MTU_ROUNDS    = 3;

  bit             mtu_case;
  agt_model_admit pools;
  bit             stall_stop;

  function new(agt_env env, bit mtu_case);
    super.new(env);
    this.mtu_case = mtu_case;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // The MTU goes down first. At 9,216 bytes the SHARED_CELLS write of the
  // lossy class would be refused, because class 2 is already enabled.
  task configure_short();
    int lossy_reserve = env.cfg.cells - RESERVE - HEADROOM - SHARED;
    env.regs.set_mtu(SHORT_MTU);
    tb_check(cells_of(env.cfg.mtu) <= SHARED,
             $sformatf("stimulus: MTU %0d bytes needs %0d cells", env.cfg.mtu, cells_of(env.cfg.mtu)));
    env.regs.agt_class(.inst(1), .cls(LOSSLESS), .prio(LOSSLESS_PRIO), .lossless(1), .rank(START_TAG),
                       .min_cells(RESERVE), .hdrm_cells(HEADROOM), .alpha_shift(0), .xon_offset(XON_OFFSET),
                       .update_shared(0));
    env.regs.agt_class(.inst(1), .cls(LOSSY), .prio(2), .rank(FINISH_TAG), .min_cells(lossy_reserve));
    tb_check(env.cfg.shared_cells == SHARED,
             $sformatf("stimulus: SHARED_CELLS %0d, expected %0d", env.cfg.shared_cells, SHARED));
    check_pool_regs("after the configuration");
    add_flows();
    tb_info($sformatf("MTU %0d bytes (%0d cells): reserve %0d, headroom %0d, shared %0d cells", env.cfg.mtu,
                      cells_of(env.cfg.mtu), RESERVE, HEADROOM, SHARED));
  endtask

  // Class 2 is written disabled, so that its pools and SHARED_CELLS can be
  // set below one MTU packet
  task configure_mtu();
    env.regs.agt_class(.inst(1), .cls(LOSSLESS), .prio(LOSSLESS_PRIO), .lossless(1), .rank(START_TAG),
                       .min_cells(RESERVE), .hdrm_cells(HEADROOM), .alpha_shift(0), .xon_offset(XON_OFFSET),
                       .enable(0), .update_shared(0));
    env.regs.agt_class(.inst(1), .cls(LOSSY), .prio(2), .rank(FINISH_TAG),
                       .min_cells(env.cfg.cells - LOSSY_SPARE), .update_shared(0));
    add_flows();
    set_shared(SHARED, 0, "with class 2 disabled");
    check_pool_regs("after the configuration");
  endtask

  task add_flows();
    for (int s = 0; s < NUM_SRC; s++) begin
      env.regs.agt_flow(.inst(1), .flow(LOSSLESS_FLOW + s), .cls(LOSSLESS), .tier(s));
      env.regs.agt_flow(.inst(1), .flow(LOSSY_FLOW + s), .cls(LOSSY), .tier(s));
    end
    pools = new(env.cfg);
    env.sb.no_drop = 1;
  endtask

  // Pool registers of class 2 and the MTU against the configuration model
  task check_pool_regs(string when);
    int unsigned base = CLASS_BASE + BLOCK_STRIDE * LOSSLESS;
    env.regs.check_reg(base + CLS_CFG, 'hFFF, class_word(env.cfg.cls_enable[LOSSLESS], env.cfg.lossless[LOSSLESS],
                                                         env.cfg.prio[LOSSLESS]), {"class 2 CLASS_CFG ", when});
    env.regs.check_reg(base + CLS_MIN_CELLS, 'h3FFF, env.cfg.min_cells[LOSSLESS], {"class 2 MIN_CELLS ", when});
    env.regs.check_reg(base + CLS_HDRM_CELLS, 'h3FFF, env.cfg.hdrm_cells[LOSSLESS], {"class 2 HDRM_CELLS ", when});
    env.regs.check_reg(REG_SHARED_CELLS, 'h3FFF, env.cfg.shared_cells, {"SHARED_CELLS ", when});
    env.regs.check_reg(REG_MTU, 'h3FFF, env.cfg.mtu, {"MTU ", when});
  endtask

  // ---------------------------------------------------------------------------
  // Port observation
  // ---------------------------------------------------------------------------
  // A source with packets to send must take a beat within STALL_CYCLES. A
  // stall ends the test, because nothing in it would release the source.
  task watch_stalls();
    longint last_beats [NUM_SRC];
    longint last_move  [NUM_SRC];
    for (int s = 0; s < NUM_SRC; s++) begin
      last_beats[s] = env.src[s].accepted_beats;
      last_move[s]  = env.sys.cycle;
    end
    while (!stall_stop) begin
      int stalled = 0;
      env.wait_cycles(100);
      for (int s = 0; s < NUM_SRC; s++) begin
        if (env.src[s].accepted_beats != last_beats[s] || env.src[s].idle()) begin
          last_beats[s] = env.src[s].accepted_beats;
          last_move[s]  = env.sys.cycle;
        end else if (env.sys.cycle - last_move[s] > STALL_CYCLES) begin
          tb_error($sformatf("source %0d took no beat for %0d cycles with %0d packets to send", s, STALL_CYCLES,
                             env.src[s].queue.size() + (env.src[s].cur != null)));
          stalled++;
        end
      end
      if (stalled > 0) begin
        check_pools_stalled();
        tb_abort($sformatf("%0d sources stalled", stalled));
      end
    end
  endtask

  task check_pools_stalled();
    logic [31:0] occ;
    logic [31:0] used;
    env.regs.read(CLASS_BASE + BLOCK_STRIDE * LOSSLESS + CLS_OCC_CELLS, occ);
    env.regs.read(REG_SHARED_USED, used);
    tb_info($sformatf("at the stall: class 2 OCC_CELLS %0d, SHARED_USED %0d, MAC frames %0d", occ, used,
                      env.mac.frames));
  endtask

  task check_idle_pools(string when);
    int unsigned base = CLASS_BASE + BLOCK_STRIDE * LOSSLESS;
    env.regs.check_reg(base + CLS_OCC_CELLS, 'h3FFF, 0, {"class 2 OCC_CELLS ", when});
    env.regs.check_reg(base + CLS_HDRM_USED, 'h3FFF, 0, {"class 2 HDRM_USED ", when});
    env.regs.check_reg(REG_SHARED_USED, 'h3FFF, 0, {"SHARED_USED ", when});
    for (int s = 0; s < NUM_SRC; s++)
      tb_check(env.src_vif[s].xoff[LOSSLESS] === 1'b0,
               $sformatf("XOFF of source %0d class 2 set %s with no packet admitted", s, when));
  endtask

  // ---------------------------------------------------------------------------
  // short: packets under every pool, all four sources
  // ---------------------------------------------------------------------------
  function int short_len();
    int r = env.rng.range(0, 99);
    if (r < 40) return env.rng.range(1, 256);
    if (r < 70) return env.rng.range(257, 768);
    return env.rng.range(769, 1518);
  endfunction

  task short_case();
    int lossless = 0;
    for (int s = 0; s < NUM_SRC; s++) begin
      env.src[s].lazy_xoff    = (s % 2 == 0);
      env.src[s].load_pct     = 70;
      env.src[s].beat_gap_pct = 3;
    end
    env.mac.backpressure_pct = 30;
    repeat (SHORT_PKTS) begin
      int s   = env.rng.range(0, NUM_SRC - 1);
      int len = short_len();
      if (env.rng.chance(80)) begin
        tb_check(!pools.held(LOSSLESS, len) && !pools.never_fits(LOSSLESS, len),
                 $sformatf("model: a %0d-byte packet held with the pools empty", len));
        void'(env.send(s, LOSSLESS_FLOW + s, LOSSLESS, len, 0));
        lossless++;
      end else
        void'(env.send(s, LOSSY_FLOW + s, LOSSY, len, env.rng.chance(50)));
    end
    tb_info($sformatf("%0d packets, %0d of class 2", SHORT_PKTS, lossless));
    stall_stop = 0;
    fork
      watch_stalls();
      begin
        env.wait_sources(2000000);
        stall_stop = 1;
      end
    join
    env.mac.backpressure_pct = 0;
    env.end_of_test();
    check_all_sent();
    tb_info($sformatf("class 2 XOFF rises at the ports: %0d", env.sb.xoff_rises[LOSSLESS]));
  endtask

  function void check_all_sent();
    int sent = 0;
    foreach (env.sb.all[i]) begin
      agt_pkt p = env.sb.all[i];
      if (p.exp_err != ERR_NONE) continue;
      tb_check(p.fate == FATE_SENT, $sformatf("packet not sent: %s, fate %s", p.image(), p.fate.name()));
      if (p.fate == FATE_SENT) sent++;
    end
    tb_info($sformatf("%0d packets sent, none dropped", sent));
  endfunction

  // ---------------------------------------------------------------------------
  // mtu: refused pool writes
  // ---------------------------------------------------------------------------
  function logic [31:0] class_word(bit enable, bit lossless, int prio);
    return {20'h0, 4'h0, 3'(START_TAG), lossless, 3'(prio), enable};
  endfunction

  // One write with the PSLVERR it must end with, and the register read back
  // unchanged after a refusal or with the new value
  task try_write(int unsigned addr, logic [31:0] data, logic [31:0] mask, bit refuse, string name,
                 string when);
    logic [31:0] old_value;
    logic [31:0] new_value;
    env.regs.read(addr, old_value);
    env.regs.write(addr, data, refuse);
    env.regs.read(addr, new_value);
    tb_check((new_value & mask) == ((refuse ? old_value : data) & mask),
             $sformatf("%s = 0x%0h %s %s: reads 0x%0h", name, data & mask, refuse ? "refused" : "accepted", when,
                       new_value & mask));
    if (env.cfg.cls_enable[LOSSLESS] && env.cfg.lossless[LOSSLESS])
      tb_check(!pools.never_fits(LOSSLESS, env.cfg.mtu),
               $sformatf("model: an MTU packet of %0d bytes fits no pool after %s %s", env.cfg.mtu, name, when));
  endtask

  task set_class(bit enable, bit lossless, int prio, bit refuse, string when);
    try_write(CLASS_BASE + BLOCK_STRIDE * LOSSLESS + CLS_CFG, class_word(enable, lossless, prio), 'hFFF, refuse,
              "class 2 CLASS_CFG", when);
    if (refuse) return;
    env.cfg.cls_enable[LOSSLESS] = enable;
    env.cfg.lossless[LOSSLESS]   = lossless;
    env.cfg.prio[LOSSLESS]       = prio;
  endtask

  task set_min(int cells, bit refuse, string when);
    try_write(CLASS_BASE + BLOCK_STRIDE * LOSSLESS + CLS_MIN_CELLS, cells, 'h3FFF, refuse, "class 2 MIN_CELLS",
              when);
    if (!refuse) env.cfg.min_cells[LOSSLESS] = cells;
  endtask

  task set_hdrm(int cells, bit refuse, string when);
    try_write(CLASS_BASE + BLOCK_STRIDE * LOSSLESS + CLS_HDRM_CELLS, cells, 'h3FFF, refuse, "class 2 HDRM_CELLS",
              when);
    if (!refuse) env.cfg.hdrm_cells[LOSSLESS] = cells;
  endtask

  task set_shared(int cells, bit refuse, string when);
    try_write(REG_SHARED_CELLS, cells, 'h3FFF, refuse, "SHARED_CELLS", when);
    if (!refuse) env.cfg.shared_cells = cells;
  endtask

  task set_mtu(int bytes, bit refuse, string when);
    try_write(REG_MTU, bytes, 'h3FFF, refuse, "MTU", when);
    if (!refuse) env.cfg.mtu = bytes;
  endtask

  // Each of the five registers refused while its write leaves class 2
  // enabled and lossless without a pool of ceil(MTU/256) cells, and accepted
  // once another pool fits the packet
  task check_refusals();
    int n = cells_of(env.cfg.mtu);
    tb_check(n == 36 && RESERVE < n && HEADROOM < n && SHARED < n,
             $sformatf("stimulus: MTU %0d bytes (%0d cells) against pools %0d, %0d, %0d", env.cfg.mtu, n,
                       RESERVE, HEADROOM, SHARED));

    // Enabling
    set_class(1, 1, LOSSLESS_PRIO, 1, "enabling a lossless class with no pool of 36 cells");
    set_class(1, 0, LOSSLESS_PRIO, 0, "enabling the class lossy");
    set_class(1, 1, LOSSLESS_PRIO, 1, "setting LOSSLESS with no pool of 36 cells");
    set_min(n, 0, "raising the reserve to 36 cells");
    set_class(1, 1, LOSSLESS_PRIO, 0, "setting LOSSLESS with a reserve of 36 cells");

    // Lowering the pool that fits
    set_min(n - 1, 1, "lowering the only pool of 36 cells");
    set_hdrm(n, 0, "raising the headroom to 36 cells");
    set_min(RESERVE, 0, "lowering the reserve with a headroom of 36 cells");
    set_hdrm(n - 1, 1, "lowering the only pool of 36 cells");
    set_shared(n, 0, "raising the shared pool to 36 cells");
    set_hdrm(HEADROOM, 0, "lowering the headroom with a shared pool of 36 cells");
    set_shared(n - 1, 1, "lowering the only pool of 36 cells");

    // Raising the MTU
    set_mtu(env.cfg.mtu + 1, 1, "raising the MTU to 37 cells");
    set_mtu(SHORT_MTU, 0, "lowering the MTU to 30 cells");
    set_shared(SHARED, 0, "lowering the shared pool to the 30 cells of the MTU");
    set_mtu(SHORT_MTU + 1, 1, "raising the MTU to 31 cells");
    set_mtu(MTU_RESET, 1, "raising the MTU to 36 cells");
    set_shared(n, 0, "raising the shared pool to 36 cells");
    set_mtu(MTU_RESET, 0, "raising the MTU to 36 cells with a shared pool of 36 cells");

    // Lowering behind a cleared ENABLE
    set_class(0, 1, LOSSLESS_PRIO, 0, "clearing ENABLE");
    set_shared(SHARED, 0, "lowering the shared pool of a disabled class");
    set_class(1, 1, LOSSLESS_PRIO, 1, "enabling a lossless class with no pool of 36 cells");
    set_shared(n, 0, "raising the shared pool to 36 cells");
    set_class(1, 1, LOSSLESS_PRIO, 0, "enabling a lossless class with a shared pool of 36 cells");
    check_pool_regs("after the refusals");
  endtask

  // ---------------------------------------------------------------------------
  // mtu: MTU packets through the shared pool
  // ---------------------------------------------------------------------------
  // One MTU packet of class 2 and one lossy packet behind it on every source
  task send_round(ref agt_pkt pkts [$]);
    for (int s = 0; s < NUM_SRC; s++) begin
      pkts.push_back(env.send(s, LOSSLESS_FLOW + s, LOSSLESS, env.cfg.mtu, 0));
      pkts.push_back(env.send(s, LOSSY_FLOW + s, LOSSY, 64, 0));
    end
  endtask

  task wait_done(agt_pkt pkts [$], string when);
    longint start = env.sys.cycle;
    foreach (pkts[i])
      while (pkts[i].fate == FATE_PENDING || pkts[i].t_last < 0) begin
        @(posedge env.sys.clk);
        if (env.sys.cycle - start > 200000) begin
          tb_error($sformatf("%s not through 200,000 cycles %s", pkts[i].image(), when));
          return;
        end
      end
  endtask

  task read_busy(output bit busy);
    logic [31:0] data;
    env.regs.read(CLASS_BASE + BLOCK_STRIDE * LOSSLESS + CLS_CFG, data);
    busy = data[16];
  endtask

  // Polls BUSY of class 2 until it reads want
  task wait_busy(bit want, string when);
    bit     busy;
    longint start = env.sys.cycle;
    do begin
      read_busy(busy);
      if (busy != want && env.sys.cycle - start > BUSY_CYCLES) begin
        tb_error($sformatf("class 2 BUSY not %0b %s within %0d cycles", want, when, BUSY_CYCLES));
        return;
      end
    end while (busy != want);
  endtask

  // The first round waits with class 2 paused at the MAC, so that its list
  // stays full and a new PRIO is refused. Only one MTU packet fits the
  // shared pool, so the others are held at their sources until it leaves.
  task mtu_traffic();
    agt_pkt pkts [$];
    longint paused_bytes = env.mac.class_wire_bytes[LOSSLESS];
    env.mac.set_pause(8'(1 << LOSSLESS));
    send_round(pkts);
    wait_busy(1, "with MTU packets queued and the class paused");
    set_class(1, 1, LOSSLESS_PRIO + 1, 1, "changing PRIO of a busy class");
    env.wait_cycles(2000);
    tb_check(env.mac.class_wire_bytes[LOSSLESS] == paused_bytes,
             $sformatf("class 2 sent %0d bytes on the wire while paused",
                       env.mac.class_wire_bytes[LOSSLESS] - paused_bytes));
    env.mac.set_pause(8'h00);
    wait_done(pkts, "after the pause");
    wait_busy(0, "after every packet was sent");
    set_class(1, 1, LOSSLESS_PRIO + 1, 0, "changing PRIO of an idle class");

    pkts.delete();
    env.mac.backpressure_pct = 30;
    repeat (MTU_ROUNDS) send_round(pkts);
    wait_done(pkts, "under MAC backpressure");
    env.mac.backpressure_pct = 0;
    env.end_of_test();
    check_all_sent();
    check_idle_pools("after the MTU packets were sent");
  endtask

  task mtu_case_body();
    configure_mtu();
    check_refusals();
    mtu_traffic();
  endtask

  task body();
    env.power_on();
    if (mtu_case) mtu_case_body();
    else begin
      configure_short();
      short_case();
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_hold_test(string name, agt_env env, output bit found);
  agt_test_hold_tiny_pools test;
  found = 1'b1;
  case (name)
    "hold_tiny_pools_short": test = new(env, 0);
    "hold_tiny_pools_mtu":   test = new(env, 1);
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test.body();
endtask
