// =============================================================================
// agt_tests_holdrel.svh : source hold, XOFF release and a one-cycle reset
// =============================================================================

// -----------------------------------------------------------------------------
// hold_disabled_lossless: a packet of a disabled lossless class on source 0
// -----------------------------------------------------------------------------
// Class 0 is enabled lossless with a reserve of one MTU packet, then disabled
// with LOSSLESS still set, so that its reserve and SHARED_CELLS can be lowered
// below one MTU packet. Source 0 then sends a 9,216-byte packet of class 0 and
// four 100-byte packets of lossy class 1. The class 0 packet must be dropped
// with error 3 without taking a cell, and source 0 must go on. The pools are
// read while the class 0 packet arrives, and XOFF of class 0 must stay low.
class agt_test_hold_disabled extends agt_test;
  localparam int DISABLED_FLOW = 9;
  localparam int LOSSY_FLOW    = 40;
  localparam int SPARE_FLOW    = 41;
  localparam int RESERVE       = 36;
  localparam int SHARED        = 20;
  localparam int LOSSY_PKTS    = 4;
  localparam int LOSSY_LEN     = 100;

  // Source 0 offers 144 + 4 x 2 beats, taken at one beat per cycle since no
  // other source sends. The last class 1 packet then starts within the
  // 48-cycle latency target of an idle instance, and four 100-byte frames
  // take 16 cycles at line rate, about 220 cycles in all.
  localparam int SEND_BOUND    = 400;
  localparam int STALL_WATCH   = 20000;

  function new(agt_env env);
    super.new(env);
  endfunction

  function logic [31:0] class_word(bit enable, int prio, bit lossless);
    return {20'h0, 4'h0, 3'(START_TAG), lossless, 3'(prio), enable};
  endfunction

  task configure();
    int unsigned class0 = CLASS_BASE;
    int unsigned class1 = CLASS_BASE + BLOCK_STRIDE;

    // Class 0 lossless with one MTU packet of reserve, class 1 lossy
    env.regs.write(class0 + CLS_MIN_CELLS, RESERVE);
    env.regs.write(class0 + CLS_CFG, class_word(1, 0, 1));
    env.regs.write(class1 + CLS_CFG, class_word(1, 1, 0));
    env.cfg.min_cells[0]  = RESERVE;
    env.cfg.cls_enable[0] = 1;
    env.cfg.lossless[0]   = 1;
    env.cfg.prio[0]       = 0;
    env.cfg.rank[0]       = START_TAG;
    env.cfg.cls_enable[1] = 1;
    env.cfg.prio[1]       = 1;
    env.cfg.rank[1]       = START_TAG;
    env.regs.agt_flow(.inst(1), .flow(DISABLED_FLOW), .cls(0), .tier(0));
    env.regs.agt_flow(.inst(1), .flow(LOSSY_FLOW), .cls(1), .tier(0));
    env.regs.agt_flow(.inst(1), .flow(SPARE_FLOW), .cls(1), .tier(1));
    env.regs.set_mtu(MTU_RESET);

    // Disabled with LOSSLESS set, then both pools below one MTU packet
    env.regs.write(class0 + CLS_CFG, class_word(0, 0, 1));
    env.cfg.cls_enable[0] = 0;
    env.regs.write(class0 + CLS_MIN_CELLS, 0);
    env.cfg.min_cells[0] = 0;
    env.regs.write(REG_SHARED_CELLS, SHARED);
    env.cfg.shared_cells = SHARED;

    env.regs.check_reg(class0 + CLS_CFG, 'hFFF, class_word(0, 0, 1), "class 0 CLASS_CFG");
    env.regs.check_reg(class0 + CLS_MIN_CELLS, 'h3FFF, 0, "class 0 MIN_CELLS");
    env.regs.check_reg(class1 + CLS_CFG, 'hFFF, class_word(1, 1, 0), "class 1 CLASS_CFG");
    env.regs.check_reg(REG_SHARED_CELLS, 'h3FFF, SHARED, "SHARED_CELLS");
    env.regs.check_reg(REG_MTU, 'h3FFF, MTU_RESET, "MTU");
  endtask

  function int lossy_sent(agt_pkt lossy [$]);
    int n = 0;
    foreach (lossy[i]) if (lossy[i].fate == FATE_SENT) n++;
    return n;
  endfunction

  // Pools and free cells read while the class 0 packet arrives. Nothing
  // else is on the ports, so every read that ends before its last beat must
  // find the block idle.
  task watch_arrival(agt_pkt jumbo, output int reads);
    logic [31:0] free_cells;
    logic [31:0] occ;
    logic [31:0] hdrm;
    logic [31:0] used;
    longint      bound = env.sys.cycle + SEND_BOUND;
    reads = 0;
    while (jumbo.t_last < 0 && env.sys.cycle < bound) begin
      env.regs.read(REG_FREE_CELLS, free_cells);
      env.regs.read(CLASS_BASE + CLS_OCC_CELLS, occ);
      env.regs.read(CLASS_BASE + CLS_HDRM_USED, hdrm);
      env.regs.read(REG_SHARED_USED, used);
      if (jumbo.t_last >= 0) break;
      reads++;
      tb_check(free_cells[13:0] == env.cfg.cells && occ[13:0] == 0 && hdrm[13:0] == 0 && used[13:0] == 0,
               $sformatf("class 0 packet with ENABLE clear took cells at cycle %0d: FREE_CELLS %0d, class 0 OCC_CELLS %0d and HDRM_USED %0d, SHARED_USED %0d",
                         env.sys.cycle, free_cells[13:0], occ[13:0], hdrm[13:0], used[13:0]));
    end
  endtask

  function string source_state(agt_pkt jumbo, longint beats_before);
    return $sformatf("source 0 took %0d beats, TVALID %b TREADY %b, class 0 first beat %s, last beat %s",
                     env.src[0].accepted_beats - beats_before, env.src_vif[0].tvalid, env.src_vif[0].tready,
                     (jumbo.t_first < 0) ? "not taken" : $sformatf("taken at %0d", jumbo.t_first),
                     (jumbo.t_last < 0) ? "not taken" : $sformatf("taken at %0d", jumbo.t_last));
  endfunction

  task body();
    agt_pkt            jumbo;
    agt_pkt            lossy [$];
    longint            start;
    longint            beats_before;
    longint            errors = 0;
    logic [31:0]       disabled_drops;
    int                reads;
    agt_source_stats_t stats;

    env.power_on();
    env.sb.no_drop = 1;
    configure();

    beats_before = env.src[0].accepted_beats;
    start        = env.sys.cycle;
    jumbo        = env.send(0, DISABLED_FLOW, 0, MTU_RESET, 0);
    repeat (LOSSY_PKTS) lossy.push_back(env.send(0, LOSSY_FLOW, 1, LOSSY_LEN, 0));
    watch_arrival(jumbo, reads);
    tb_check(reads > 0, "stimulus: no pool read ended while the class 0 packet arrived");
    tb_info($sformatf("%0d reads of the pools while the class 0 packet arrived", reads));

    while (lossy_sent(lossy) < LOSSY_PKTS && env.sys.cycle - start <= SEND_BOUND) @(posedge env.sys.clk);
    if (lossy_sent(lossy) < LOSSY_PKTS) begin
      tb_error($sformatf("%0d of %0d class 1 packets sent within %0d cycles behind a class 0 packet with ENABLE clear: %s",
                         lossy_sent(lossy), LOSSY_PKTS, SEND_BOUND, source_state(jumbo, beats_before)));
      while (lossy_sent(lossy) < LOSSY_PKTS && env.sys.cycle - start <= STALL_WATCH) @(posedge env.sys.clk);
      if (lossy_sent(lossy) < LOSSY_PKTS)
        tb_abort($sformatf("%0d of %0d class 1 packets sent after %0d cycles: %s", lossy_sent(lossy), LOSSY_PKTS,
                           STALL_WATCH, source_state(jumbo, beats_before)));
      tb_info($sformatf("class 1 packets sent %0d cycles after the start", env.sys.cycle - start));
    end else
      tb_info($sformatf("four class 1 packets sent %0d cycles after the start, bound %0d",
                        lossy[LOSSY_PKTS-1].t_out_last - start, SEND_BOUND));

    // Class 0 packet taken whole and counted once as an error 3 drop, in
    // the global and the source counter
    env.regs.read(REG_ERR_COUNT + 4 * ERR_CLASS_DISABLED, disabled_drops);
    env.regs.agt_source_stats(0, stats);
    tb_check(jumbo.t_last >= 0 && disabled_drops == 1 && stats.err_drops == 1,
             $sformatf("class 0 packet: ERR_COUNT[3] %0d and source 0 ERR_DROPS %0d once the class 1 packets are sent, expected 1 and 1, %s",
                       disabled_drops, stats.err_drops, source_state(jumbo, beats_before)));
    env.end_of_test();

    // Nothing else dropped
    env.regs.agt_source_stats(0, stats);
    tb_check(stats.pkts_in == LOSSY_PKTS && stats.drops == 0,
             $sformatf("source 0 PKTS_IN %0d and DROPS %0d, expected %0d and 0", stats.pkts_in, stats.drops,
                       LOSSY_PKTS));
    for (int e = 1; e <= 9; e++) begin
      logic [31:0] count;
      env.regs.read(REG_ERR_COUNT + 4 * e, count);
      errors += count;
    end
    tb_check(errors == 1, $sformatf("%0d error drops in ERR_COUNT[1] to [9], expected 1", errors));
    tb_check(env.sb.xoff_rises[0] == 0,
             $sformatf("XOFF of class 0 rose %0d times for a class with ENABLE clear", env.sb.xoff_rises[0]));
  endtask
endclass

// -----------------------------------------------------------------------------
// xon_empty_pool: XOFF release with XON_OFFSET at or above the threshold
// -----------------------------------------------------------------------------
// Lossless class 0 is paused and source 0 sends one-cell packets until its
// XOFF rises, and one more in the 32 beats a source may still start. The
// pause is then lifted. With every packet sent nothing is charged, so XOFF
// must fall, and the next packets of class 0 must leave. XOFF is watched in
// every cycle from its rise. It must stay high while the class is paused, and
// when it falls at most the lead and three packets of class 0 may still be
// unsent. Each setting runs from reset:
//
//   setting  reserve  headroom  shared  alpha  threshold  XON_OFFSET
//   case     40       100       0       0      0          1
//   random   0        100       136     3      17         60
//   equal    0        100       136     3      17         17
//
// The threshold is that of the empty shared pool, SHARED_CELLS >>
// ALPHA_SHIFT.
class agt_test_xon_empty_pool extends agt_test;
  localparam int FLOW         = 12;
  localparam int HEADROOM     = 100;
  localparam int MAX_PKTS     = 200;
  localparam int XOFF_WAIT    = 64;
  localparam int SEND_WAIT    = 20000;
  localparam int STUCK_WATCH  = 5000;
  localparam int RESEND_PKTS  = 8;
  localparam int RESEND_BOUND = 2000;

  // The XON bound of the pools_* tests, counted from the last MAC beat of
  // the class
  localparam int XON_BOUND    = 150;

  // The last packet is charged to the headroom, and its charge is released
  // only after it is chosen. A packet is chosen only while less than the lead
  // of chosen beats is still to be sent, with the packet of the previous slot
  // counted as one beat (Interface Specification, Section 4). When XOFF
  // falls, the packets not yet sent whole are therefore at most the lead, the
  // packet on the port, the packet of the previous slot and the last packet.
  localparam int FALL_BEATS   = agt_sched_pkg::BUDGET_BEATS + 3 * CELL_BYTES / BEAT_BYTES;

  agt_pkt pkts [$];
  int     watch_id;
  longint xoff_fall;
  int     fall_beats;

  function new(agt_env env);
    super.new(env);
    watch_id = 0;
  endfunction

  // First fall of XOFF of source 0 class 0, and the beats of class 0 packets
  // not yet sent whole. The count is taken one cycle after the fall, when
  // the MAC model has taken every beat up to it.
  task watch_fall();
    int id = ++watch_id;
    xoff_fall  = -1;
    fall_beats = -1;
    while (env.src_vif[0].xoff[0] !== 1'b0 && id == watch_id) @(posedge env.sys.clk);
    if (id != watch_id) return;
    xoff_fall = env.sys.cycle;
    @(posedge env.sys.clk);
    if (id != watch_id) return;
    fall_beats = 0;
    foreach (pkts[i]) if (pkts[i].fate != FATE_SENT) fall_beats += beats_of(pkts[i].len);
  endtask

  // Packets of one cell admitted, one at a time with nothing released,
  // before the one that sets XOFF, and how many of them the shared pool holds
  function int admitted_before_xoff(int reserve, int shared, int alpha, output int in_shared);
    int in_reserve = 0;
    in_shared = 0;
    forever begin
      if (in_reserve + 1 <= reserve) in_reserve++;
      else if (in_shared + 1 <= ((shared - in_shared) >> alpha)) in_shared++;
      else return in_reserve + in_shared;
    end
  endfunction

  task configure(int reserve, int shared, int alpha, int xon_offset);
    env.regs.agt_class(.inst(1), .cls(0), .prio(0), .lossless(1), .rank(START_TAG), .min_cells(reserve),
                       .hdrm_cells(HEADROOM), .alpha_shift(alpha), .xon_offset(xon_offset), .update_shared(0));
    env.regs.write(REG_SHARED_CELLS, shared);
    env.cfg.shared_cells = shared;
    env.regs.check_reg(REG_SHARED_CELLS, 'h3FFF, shared, "SHARED_CELLS");
    env.regs.check_reg(CLASS_BASE + CLS_XON_OFFSET, 'h3FFF, xon_offset, "class 0 XON_OFFSET");
    env.regs.agt_flow(.inst(1), .flow(FLOW), .cls(0), .tier(0));
    env.sb.no_drop = 1;
  endtask

  function int count_sent(agt_pkt pkts [$]);
    int n = 0;
    foreach (pkts[i]) if (pkts[i].fate == FATE_SENT) n++;
    return n;
  endfunction

  function agt_pkt send_cell();
    return env.send(0, FLOW, 0, env.rng.range(1, CELL_BYTES), 0);
  endfunction

  // Waits up to XOFF_WAIT cycles for XOFF of source 0 class 0
  task wait_xoff(output bit rose);
    rose = 0;
    repeat (XOFF_WAIT) begin
      @(posedge env.sys.clk);
      if (env.src_vif[0].xoff[0] === 1'b1) begin
        rose = 1;
        return;
      end
    end
  endtask

  task check_charges(string when, int occ, int hdrm, int shared_used);
    env.regs.check_reg(CLASS_BASE + CLS_OCC_CELLS, 'h3FFF, occ, {"class 0 OCC_CELLS ", when});
    env.regs.check_reg(CLASS_BASE + CLS_HDRM_USED, 'h3FFF, hdrm, {"class 0 HDRM_USED ", when});
    env.regs.check_reg(REG_SHARED_USED, 'h3FFF, shared_used, {"SHARED_USED ", when});
  endtask

  task run_setting(string name, int reserve, int shared, int alpha, int xon_offset);
    agt_pkt extra;
    agt_pkt resend [$];
    bit     rose;
    int     in_shared;
    int     before_xoff = admitted_before_xoff(reserve, shared, alpha, in_shared);
    longint last_out    = -1;
    longint start;
    longint fall        = -1;
    longint events;

    tb_info($sformatf("%s: reserve %0d, headroom %0d, SHARED_CELLS %0d, ALPHA_SHIFT %0d, XON_OFFSET %0d, empty-pool threshold %0d; XOFF expected on packet %0d",
                      name, reserve, HEADROOM, shared, alpha, xon_offset, shared >> alpha, before_xoff + 1));
    pkts.delete();
    configure(reserve, shared, alpha, xon_offset);
    env.mac.set_pause(8'h01);
    env.wait_cycles(50);

    // One-cell packets until XOFF rises
    do begin
      agt_pkt p = send_cell();
      pkts.push_back(p);
      wait_accepted(p, SEND_WAIT);
      wait_xoff(rose);
    end while (!rose && pkts.size() < MAX_PKTS);
    tb_check(rose && pkts.size() == before_xoff + 1,
             $sformatf("%s: XOFF %s after %0d packets, expected on packet %0d", name, rose ? "rose" : "still low",
                       pkts.size(), before_xoff + 1));
    if (!rose) tb_abort($sformatf("%s: no XOFF with %0d packets charged", name, pkts.size()));
    fork watch_fall(); join_none

    // One more within the 32 beats a source may still start
    env.src[0].lazy_xoff = 1;
    extra = send_cell();
    pkts.push_back(extra);
    wait_accepted(extra, SEND_WAIT);
    env.src[0].lazy_xoff = 0;
    env.wait_cycles(XOFF_WAIT);
    check_charges({"with XOFF set, ", name}, pkts.size(), pkts.size() - before_xoff, in_shared);
    tb_check(xoff_fall < 0 && env.src_vif[0].xoff[0] === 1'b1,
             $sformatf("%s: XOFF fell at cycle %0d with the class paused", name, xoff_fall));

    // Release and drain
    env.mac.set_pause(8'h00);
    foreach (pkts[i]) begin
      wait_sent(pkts[i], SEND_WAIT);
      if (pkts[i].t_out_last > last_out) last_out = pkts[i].t_out_last;
    end
    while (fall_beats < 0 && env.sys.cycle - last_out <= XON_BOUND + STUCK_WATCH) @(posedge env.sys.clk);
    if (fall_beats >= 0) begin
      fall = xoff_fall;
      tb_check(fall_beats <= FALL_BEATS,
               $sformatf("%s: XOFF fell at cycle %0d with %0d beats of class 0 not yet sent, at most %0d", name,
                         fall, fall_beats, FALL_BEATS));
    end
    watch_id++;
    if (fall < 0 || fall - last_out > XON_BOUND) begin
      logic [31:0] occ;
      logic [31:0] hdrm;
      logic [31:0] used;
      env.regs.read(CLASS_BASE + CLS_OCC_CELLS, occ);
      env.regs.read(CLASS_BASE + CLS_HDRM_USED, hdrm);
      env.regs.read(REG_SHARED_USED, used);
      tb_error($sformatf("%s: XOFF of source 0 class 0 %s after the last class 0 beat at cycle %0d, bound %0d; OCC_CELLS %0d, HDRM_USED %0d, SHARED_USED %0d",
                         name, (fall < 0) ? $sformatf("still high %0d cycles", env.sys.cycle - last_out) :
                         $sformatf("fell %0d cycles", fall - last_out), last_out, XON_BOUND, occ[13:0],
                         hdrm[13:0], used[13:0]));
      if (fall < 0) return;
    end else
      tb_info($sformatf("%s: XOFF fell %0d cycles %s the last class 0 beat, %0d beats not yet sent", name,
                        (fall < last_out) ? last_out - fall : fall - last_out,
                        (fall < last_out) ? string'("before") : string'("after"), fall_beats));
    check_charges({"after the drain, ", name}, 0, 0, 0);

    // Class 0 again from source 0
    start = env.sys.cycle;
    repeat (RESEND_PKTS) resend.push_back(send_cell());
    while (count_sent(resend) < RESEND_PKTS && env.sys.cycle - start <= RESEND_BOUND) @(posedge env.sys.clk);
    tb_check(count_sent(resend) == RESEND_PKTS,
             $sformatf("%s: %0d of %0d class 0 packets after XON sent within %0d cycles", name, count_sent(resend),
                       RESEND_PKTS, RESEND_BOUND));
    env.end_of_test();
    env.regs.read48(CLASS_COUNTER_BASE + CNT_XOFF_EVENTS, events);
    tb_check(events == 1, $sformatf("%s: class 0 XOFF_EVENTS %0d, expected 1", name, events));
  endtask

  task body();
    env.power_on();
    run_setting("case", 40, 0, 0, 1);
    env.reset_dut();
    env.wait_init();
    run_setting("random", 0, 136, 3, 60);
    env.reset_dut();
    env.wait_init();
    run_setting("equal", 0, 136, 3, 17);
  endtask
endclass

// -----------------------------------------------------------------------------
// reset_one_cycle: i_rst_n low for exactly one rising edge
// -----------------------------------------------------------------------------
// The block powers up with random state and i_rst_n is low only at the first
// rising edge, with the RTL assertions on throughout. Traffic must then pass
// the scoreboard and the end-of-test checks. A second one-cycle reset comes
// at a random point of the traffic, with a source and the MAC port in
// mid-frame, and traffic runs again. Every port requests a transfer in both
// reset cycles, and the gated outputs must be low in them. INIT_DONE must
// follow each reset by the full sweep.
class agt_test_reset_one_cycle extends agt_test_reset;
  function new(agt_env env);
    super.new(env, 1);
  endfunction

  // TVALID on every source, TREADY on the MAC port and an APB read in its
  // access phase, placed half a nanosecond after an edge so that they
  // override the idle values the drivers set at it
  task request_all();
    for (int s = 0; s < NUM_SRC; s++) begin
      env.src_vif[s].tvalid = 1'b1;
      env.src_vif[s].tlast  = 1'b0;
      env.src_vif[s].tkeep  = '1;
      env.src_vif[s].tdata  = {8{env.rng.next()}};
      env.src_vif[s].tuser  = 32'(env.rng.next());
    end
    env.mac_vif.tready  = 1'b1;
    env.apb_vif.psel    = 1'b1;
    env.apb_vif.penable = 1'b1;
    env.apb_vif.pwrite  = 1'b0;
    env.apb_vif.paddr   = 20'(REG_ID);
  endtask

  // The outputs gated with i_rst_n in the reset cycle. The APB request is
  // withdrawn at the reset edge, so that no access phase follows the reset.
  // The source drivers and the MAC model idle their ports at the same edge.
  task at_reset_edge(string when);
    logic [NUM_SRC-1:0] ready;
    for (int s = 0; s < NUM_SRC; s++) ready[s] = env.src_vif[s].tready;
    tb_check(env.sys.rst_n === 1'b0, $sformatf("stimulus: i_rst_n not low at the reset edge of %s", when));
    tb_check(ready === '0 && env.mac_vif.tvalid === 1'b0 && env.apb_vif.pready === 1'b0 &&
             env.apb_vif.irq === 1'b0,
             $sformatf("reset cycle of %s: o_src_tready %b, o_mac_tvalid %b, o_apb_pready %b, o_irq %b", when,
                       ready, env.mac_vif.tvalid, env.apb_vif.pready, env.apb_vif.irq));
    env.apb.idle();
  endtask

  // INIT_DONE is set in the cycle in which TIME reads max(FLOWS, CELLS,
  // WHEEL_SLOTS) + 1, TIME being 0 in the first cycle with i_rst_n high
  // (Interface Specification, Section 8.2). The last STATUS read that found
  // it clear started before that cycle, and the read that found it set
  // ended in it or later.
  task check_init(string when);
    int sweep = env.cfg.flows;
    if (env.cfg.cells > sweep) sweep = env.cfg.cells;
    if (WHEEL_SLOTS_RESET > sweep) sweep = WHEEL_SLOTS_RESET;
    sweep++;
    tb_info($sformatf("INIT_DONE %s: clear in a read started %0d cycles after the reset, set in a read ended %0d cycles after it, expected in cycle %0d",
                      when, env.last_not_done - env.reset_release, env.init_cycles, sweep));
    tb_check(env.last_not_done >= env.reset_release && env.last_not_done - env.reset_release < sweep &&
             env.init_cycles >= sweep,
             $sformatf("INIT_DONE %s: found clear by a read started %0d cycles after the reset, set by a read ended after %0d cycles, expected in cycle %0d",
                       when, env.last_not_done - env.reset_release, env.init_cycles, sweep));
  endtask

  // i_rst_n is low from time zero, so the first rising edge is the only one
  // that sees it low. env.power_on() would hold it for eleven edges.
  task power_on_one_edge();
    env.start();
    #0.5;
    request_all();
    @(posedge env.sys.clk);
    at_reset_edge("power-up");
    env.sb.on_reset();
    env.used_flows.delete();
    env.sys.rst_n <= 1'b1;
    env.reset_release = env.sys.cycle + 1;
    env.wait_init();
    check_init("after power-up");
  endtask

  // A source and the MAC port in mid-frame, then i_rst_n low for one edge
  task reset_in_traffic();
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
    tb_info($sformatf("one-cycle reset at cycle %0d, source in mid-frame %0b, MAC in mid-frame %0b", env.sys.cycle,
                      src_mid, mac_mid));
    fork
      env.reset_dut(.cycles(1));
      begin
        @(posedge env.sys.clk);
        #0.5;
        request_all();
        @(posedge env.sys.clk);
        at_reset_edge("the reset in traffic");
      end
    join
  endtask

  task body();
    longint resets_before;
    fork watch_reset(); join_none
    power_on_one_edge();
    tb_check(reset_cycles == 1, $sformatf("stimulus: power-up reset of %0d edges, expected 1", reset_cycles));
    traffic(300);
    env.end_of_test();

    traffic(300);
    env.wait_cycles(env.rng.range(200, 3000));
    resets_before = reset_cycles;
    reset_in_traffic();
    env.wait_init();
    check_init("after the reset in traffic");
    tb_check(reset_cycles == resets_before + 1,
             $sformatf("stimulus: reset of %0d edges in traffic, expected 1", reset_cycles - resets_before));
    traffic(300);
    env.end_of_test();

    tb_check(src_mid_frame && mac_mid_frame,
             $sformatf("stimulus: the reset in traffic found a source (%0b) and the MAC port (%0b) in mid-frame",
                       src_mid_frame, mac_mid_frame));
    tb_check(requests[0] == 2 * NUM_SRC && requests[1] == 2 && requests[2] == 2,
             $sformatf("stimulus: requests in %0d reset cycles: %0d source, %0d MAC, %0d APB, expected %0d, 2, 2",
                       reset_cycles, requests[0], requests[1], requests[2], 2 * NUM_SRC));
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_holdrel_test(string name, agt_env env, output bit found);
  agt_test test;
  found = 1'b1;
  case (name)
    "hold_disabled_lossless": begin agt_test_hold_disabled   t = new(env); test = t; end
    "xon_empty_pool":         begin agt_test_xon_empty_pool  t = new(env); test = t; end
    "reset_one_cycle":        begin agt_test_reset_one_cycle t = new(env); test = t; end
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test.body();
endtask
