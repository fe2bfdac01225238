// =============================================================================
// agt_tests_xon.svh : XON of a lossless class under shared-pool charges
// =============================================================================

// -----------------------------------------------------------------------------
// xon_under_charges[_gap]: a lossless class drains while lossy classes charge
// -----------------------------------------------------------------------------
// Class 2 is lossless with no reserve and no headroom, so each of its packets
// is charged to the shared pool and the one that sets XOFF takes cells beyond
// the threshold. With class 2 paused at the MAC, source 0 sends it MTU
// packets one at a time until XOFF is set. Sources 1, 2 and 3 then send
// 64-byte packets of lossy classes 0, 1 and 3 in turn, one first beat in
// every cycle, each charged to the shared pool. The flow queues take one
// packet per two-cycle slot, so only the packets of even cycles are good, and
// those of odd cycles carry a TKEEP error on their only beat and are dropped
// after admission. The lossy classes stay paused, so their good packets are
// not released. Class 2 is released under its maximum rate, and its
// occupancy falls below the threshold less XON_OFFSET long before it reaches
// zero. In the gap case one slot in every gap_every carries no packet.
//
// The admission model follows the charges and releases seen at the ports in
// every cycle, and the XOFF bits of every pair are recorded with it. The
// record is judged once XOFF of source 0 has fallen (judge_pair).
class agt_test_xon_charges extends agt_test;
  localparam int  LOSSLESS      = 2;
  localparam int  LOSSLESS_SRC  = 0;
  localparam int  LOSSLESS_FLOW = 80;
  localparam int  LOSSLESS_PAIR = LOSSLESS_SRC * NUM_CLASS + LOSSLESS;
  localparam int  LOSSY_FLOW    = 90;
  localparam int  LOSSY_FLOWS   = 2;
  localparam int  PAIRS         = NUM_SRC * NUM_CLASS;
  localparam int  MTU           = 9216;
  localparam int  ALPHA         = 5;
  localparam real DRAIN_GBPS    = 50.0;
  localparam int  MAX_LOSSLESS  = 100;
  localparam int  MAX_LOSSY     = 8000;
  localparam int  MIN_STRETCH   = 1000;
  localparam int  ADMIT_CYCLES  = 2000;
  localparam int  TAIL_CYCLES   = 200;
  localparam int  ZERO_CYCLES   = 2000;

  localparam logic [7:0] LOSSY_MASK = 8'h0B;

  // A lossy first beat is merged one cycle after its transfer at the
  // earliest and charged two cycles after the merge (Interface
  // Specification, Section 5.3)
  localparam int  CHARGE_DELAY  = 3;

  // The model returns a class 2 charge at the packet's last MAC beat. The
  // block can return it once egress has read the last cell, while egress
  // still holds beats of the packet, and EARLY allows for 78 beats held at
  // line rate. A release is applied RELEASE_LATE cycles after the last beat
  // at most, through the release queue of 8 entries. XOFF falls up to
  // XON_LATE cycles after the cycle in which the rule holds and rises up to
  // RISE_LATE cycles after the charge that sets it, as in the pool tests.
  localparam int  EARLY         = 160;
  localparam int  RELEASE_LATE  = 8;
  localparam int  XON_LATE      = 16;
  localparam int  RISE_LATE     = 8;

  // The release of an error drop is not seen at the ports. Each is taken
  // DROP_DELAY cycles after its charge, and an error of a few cells in use
  // moves the class 2 threshold by one cell at most.
  localparam int  DROP_DELAY    = 2;

  int             gap_every;
  real            min_fraction;
  int             lossy_class [NUM_SRC];
  int             xon_offset;
  agt_model_admit pools;
  agt_pkt         lossless [$];
  agt_pkt         sent     [NUM_SRC][$];
  agt_pkt         arrived  [$];
  agt_pkt         unfreed  [$];
  agt_pkt         dropping [$];
  bit             admitted [agt_pkt];

  // Record, one entry per cycle
  longint         record_start;
  bit             thr_term    [$];
  bit             zero_term   [$];
  bit             charged_any [$];
  bit             charged_own [$];
  int             occupancy   [$];
  int             threshold   [$];
  logic [PAIRS-1:0] xoff_seen [$];
  bit             due_next    [NUM_SRC][NUM_CLASS];
  int             model_rise  [PAIRS];

  // Stimulus state
  bit             watch_stop;
  bit             feed_stop;
  int             fed;
  int             waits;
  int             drain_start;
  longint         feed_from;
  int             fall_at;
  int             zero_at;

  function new(agt_env env, int gap_every, real min_fraction);
    super.new(env);
    this.gap_every    = gap_every;
    this.min_fraction = min_fraction;
    lossy_class       = '{-1, 0, 1, 3};
  endfunction

  function int lossy_flow(int s, int k);
    return LOSSY_FLOW + LOSSY_FLOWS * (s - 1) + k;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  task configure();
    xon_offset = env.rng.range(8, 16);
    env.regs.set_mtu(MTU);
    env.regs.agt_class(.inst(1), .cls(LOSSLESS), .prio(6), .lossless(1), .rank(START_TAG), .alpha_shift(ALPHA),
                       .max_gbps(DRAIN_GBPS), .xon_offset(xon_offset), .update_shared(0));
    for (int s = 1; s < NUM_SRC; s++)
      env.regs.agt_class(.inst(1), .cls(lossy_class[s]), .prio(s - 1), .rank(FINISH_TAG), .update_shared(0));
    tb_check(env.cfg.shared_cells == env.cfg.cells,
             $sformatf("stimulus: SHARED_CELLS %0d, expected CELLS %0d", env.cfg.shared_cells, env.cfg.cells));

    env.regs.agt_flow(.inst(1), .flow(LOSSLESS_FLOW), .cls(LOSSLESS), .tier(0));
    for (int s = 1; s < NUM_SRC; s++)
      for (int k = 0; k < LOSSY_FLOWS; k++)
        env.regs.agt_flow(.inst(1), .flow(lossy_flow(s, k)), .cls(lossy_class[s]), .tier(k));

    pools = new(env.cfg);
    env.sb.no_drop = 1;
    for (int pair = 0; pair < PAIRS; pair++) model_rise[pair] = -1;
    for (int s = 0; s < NUM_SRC; s++)
      for (int c = 0; c < NUM_CLASS; c++) due_next[s][c] = 0;
    fall_at = -1;
    zero_at = -1;
    waits   = 0;
    tb_info($sformatf("class 2: MTU %0d bytes, no reserve or headroom, alpha %0d, XON offset %0d, %0.0f Gb/s; %0s",
                      MTU, ALPHA, xon_offset, DRAIN_GBPS,
                      (gap_every > 0) ? $sformatf("one slot in %0d without a lossy packet", gap_every) :
                                        "a lossy packet in every slot"));
  endtask

  // ---------------------------------------------------------------------------
  // Record
  // ---------------------------------------------------------------------------
  // Sampled at the falling edge, after the port processes of the rising edge
  task watch();
    record_start = env.sys.cycle + 1;
    while (!watch_stop) begin
      @(negedge env.sys.clk);
      record();
    end
  endtask

  function void charge(agt_pkt p, int index, ref bit any, ref bit own);
    agt_pool_e pool;
    bit        was_off = pools.xoff[p.src][p.cls];
    pool = pools.admit(p);
    admitted[p] = 1;
    if (pool inside {POOL_SHARED, POOL_BEYOND}) begin
      any = 1;
      if (p.cls == LOSSLESS) own = 1;
    end else
      tb_error($sformatf("stimulus: the model gives %s to %s, not the shared pool", pool.name(), p.image()));
    if (!was_off && pools.xoff[p.src][p.cls]) model_rise[p.src * NUM_CLASS + p.cls] = index;
    if (p.cls == LOSSLESS) unfreed.push_back(p);
    if (p.fault != ERR_NONE) dropping.push_back(p);
  endfunction

  function void record();
    longint           now   = env.sys.cycle;
    int               index = thr_term.size();
    bit               any   = 0;
    bit               own   = 0;
    agt_pkt           kept [$];
    logic [PAIRS-1:0] seen;

    // XON in the model, by the state and charges of the cycle before
    for (int s = 0; s < NUM_SRC; s++)
      for (int c = 0; c < NUM_CLASS; c++)
        if (pools.xoff[s][c] && due_next[s][c]) pools.xoff[s][c] = 0;

    // first beats taken, charged CHARGE_DELAY cycles on
    for (int s = 0; s < NUM_SRC; s++)
      while (sent[s].size() > 0 && sent[s][0].t_first >= 0) arrived.push_back(sent[s].pop_front());
    foreach (arrived[i])
      if (arrived[i].t_first + CHARGE_DELAY <= now) charge(arrived[i], index, any, own);
      else kept.push_back(arrived[i]);
    arrived = kept;

    // class 2 charges returned at the last MAC beat, error drops soon after
    kept.delete();
    foreach (unfreed[i])
      if (unfreed[i].fate == FATE_SENT) pools.free(unfreed[i]);
      else kept.push_back(unfreed[i]);
    unfreed = kept;
    kept.delete();
    foreach (dropping[i])
      if (dropping[i].t_first + CHARGE_DELAY + DROP_DELAY <= now) pools.free(dropping[i]);
      else kept.push_back(dropping[i]);
    dropping = kept;

    // The two terms of the rule apart: the zero term voided leaves the
    // threshold term, and the threshold term voided leaves the zero term
    thr_term.push_back(pools.xon_due(LOSSLESS_SRC, LOSSLESS, 0, 1));
    zero_term.push_back(pools.xon_due(LOSSLESS_SRC, LOSSLESS, 1, 0));
    charged_any.push_back(any);
    charged_own.push_back(own);
    occupancy.push_back(pools.shared_occ[LOSSLESS]);
    threshold.push_back(pools.threshold(LOSSLESS));
    for (int s = 0; s < NUM_SRC; s++)
      for (int c = 0; c < NUM_CLASS; c++) begin
        seen[s * NUM_CLASS + c] = env.src_vif[s].xoff[c];
        due_next[s][c] = pools.xon_due(s, c, any, own && c == LOSSLESS);
      end
    xoff_seen.push_back(seen);
    for (int s = 1; s < NUM_SRC; s++)
      if (env.src_vif[s].tvalid === 1'b1 && env.src_vif[s].tready !== 1'b1) waits++;

    if (zero_at < 0 && model_rise[LOSSLESS_PAIR] >= 0 && zero_term[index]) zero_at = index;
    if (fall_at < 0 && index > 0 && xoff_seen[index - 1][LOSSLESS_PAIR] && !seen[LOSSLESS_PAIR]) fall_at = index;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // One MTU packet at a time, each charged in the model before the next is
  // queued, so the packet that sets XOFF is the last one sent
  task fill();
    while (!pools.xoff[LOSSLESS_SRC][LOSSLESS]) begin
      agt_pkt p;
      longint start = env.sys.cycle;
      if (lossless.size() >= MAX_LOSSLESS) begin
        tb_error($sformatf("stimulus: no XOFF after %0d packets of class 2", MAX_LOSSLESS));
        return;
      end
      p = env.send(LOSSLESS_SRC, LOSSLESS_FLOW, LOSSLESS, MTU, 0);
      lossless.push_back(p);
      sent[LOSSLESS_SRC].push_back(p);
      while (!admitted.exists(p)) begin
        @(posedge env.sys.clk);
        if (env.sys.cycle - start > ADMIT_CYCLES) begin
          tb_error($sformatf("class 2 packet not taken in %0d cycles: %s", ADMIT_CYCLES, p.image()));
          return;
        end
      end
    end
    wait_accepted(lossless[lossless.size() - 1]);
    env.wait_cycles(100);
    tb_info($sformatf("XOFF set by packet %0d of class 2: shared cells of class 2 %0d, threshold %0d",
                      lossless.size(), pools.shared_occ[LOSSLESS], pools.threshold(LOSSLESS)));
  endtask

  // Nothing has been released, so the registers match the model exactly
  task check_registers();
    int unsigned base = CLASS_BASE + BLOCK_STRIDE * LOSSLESS;
    env.regs.check_reg(base + CLS_OCC_CELLS, 'h3FFF, pools.occ[LOSSLESS], "class 2 OCC_CELLS with XOFF set");
    env.regs.check_reg(base + CLS_HDRM_USED, 'h3FFF, 0, "class 2 HDRM_USED with XOFF set");
    env.regs.check_reg(REG_SHARED_USED, 'h3FFF, pools.shared_used, "SHARED_USED with XOFF set");
    tb_check(pools.hdrm_src[LOSSLESS_SRC][LOSSLESS] == 0 && pools.shared_occ[LOSSLESS] > pools.threshold(LOSSLESS),
             $sformatf("stimulus: XOFF set with %0d headroom cells and shared cells %0d against threshold %0d",
                       pools.hdrm_src[LOSSLESS_SRC][LOSSLESS], pools.shared_occ[LOSSLESS],
                       pools.threshold(LOSSLESS)));
  endtask

  // One slot a cycle, sources 1 to 3 in turn. Each packet is queued at the
  // falling edge, so its source shows it from the next cycle on.
  task feed();
    int slot  = env.rng.range(0, 255);
    int count = 0;
    fed       = 0;
    feed_from = env.sys.cycle + 1;
    while (!feed_stop && fed < MAX_LOSSY) begin
      @(negedge env.sys.clk);
      if (gap_every == 0 || slot % gap_every != gap_every - 1) begin
        int     s = 1 + count % 3;
        agt_pkt p = env.send(s, lossy_flow(s, (count / 3) % LOSSY_FLOWS), lossy_class[s], BEAT_BYTES, 0);
        if (slot % 2 != 0) p.inject(ERR_KEEP, 0);
        sent[s].push_back(p);
        fed++;
      end
      count++;
      slot++;
    end
  endtask

  task drain();
    fork
      feed();
    join_none
    env.wait_cycles(env.rng.range(0, 127));
    drain_start = thr_term.size();
    env.mac.set_pause(LOSSY_MASK);
    tb_info($sformatf("class 2 released at cycle %0d, %0d cycles after the first lossy packet was queued",
                      cycle_of(drain_start), cycle_of(drain_start) - feed_from));
    forever begin
      int index;
      @(posedge env.sys.clk);
      index = thr_term.size();
      if (fall_at >= 0 && zero_at >= 0 && index - fall_at >= TAIL_CYCLES && index - zero_at >= TAIL_CYCLES) break;
      if (zero_at >= 0 && index - zero_at >= ZERO_CYCLES) break;
      if (fed >= MAX_LOSSY) begin
        tb_error($sformatf("stimulus: %0d lossy packets sent and class 2 not back to zero shared cells", fed));
        break;
      end
    end
    feed_stop = 1;
    env.wait_cycles(4);
    watch_stop = 1;
    env.wait_cycles(2);
  endtask

  // ---------------------------------------------------------------------------
  // Judgement of the record
  // ---------------------------------------------------------------------------
  // The block applies a release between RELEASE_LATE cycles before and EARLY
  // cycles after the model, so its state in cycle i is the model's state of
  // some cycle from i - RELEASE_LATE to i + EARLY. The charges are timed from
  // the source ports and taken as exact.
  function bit term_in(ref bit terms [$], input int i, input bit every);
    int lo = (i - RELEASE_LATE < 0) ? 0 : i - RELEASE_LATE;
    int hi = (i + EARLY >= terms.size()) ? terms.size() - 1 : i + EARLY;
    for (int j = lo; j <= hi; j++)
      if (terms[j] != every) return !every;
    return every;
  endfunction

  // The rule of cycle k takes the state and charges of cycle k - 1
  function bit rule_may_hold(int k);
    int i = k - 1;
    if (i < 0 || i >= thr_term.size()) return 0;
    return (!charged_own[i] && term_in(zero_term, i, 0)) || (!charged_any[i] && term_in(thr_term, i, 0));
  endfunction

  function bit rule_holds(int k);
    int i = k - 1;
    if (i < 0 || i >= thr_term.size()) return 0;
    return (!charged_own[i] && term_in(zero_term, i, 1)) || (!charged_any[i] && term_in(thr_term, i, 1));
  endfunction

  function longint cycle_of(int index);
    return record_start + index;
  endfunction

  function string state_image(int index);
    return $sformatf("class 2 shared cells %0d, threshold %0d, XON offset %0d, shared charge %0b",
                     occupancy[index], threshold[index], xon_offset, charged_any[index]);
  endfunction

  // A pair that the model never sets must be clear in every cycle. The pair
  // that it sets must rise within RISE_LATE cycles of the charge and fall
  // once, no more than XON_LATE cycles after a cycle in which the rule may
  // hold, and no later than XON_LATE cycles after the first cycle in which it
  // holds for certain.
  function void judge_pair(int pair);
    int n = xoff_seen.size();
    int s = pair / NUM_CLASS;
    int c = pair % NUM_CLASS;
    int rise = model_rise[pair];
    int rises [$];
    int falls [$];
    int allowed = -1;
    int due = -1;
    int r;
    int f;

    for (int i = 1; i < n; i++) begin
      if (xoff_seen[i][pair] && !xoff_seen[i - 1][pair]) rises.push_back(i);
      if (!xoff_seen[i][pair] && xoff_seen[i - 1][pair]) falls.push_back(i);
    end
    tb_check(xoff_seen[0][pair] === 1'b0,
             $sformatf("XOFF of source %0d class %0d set at cycle %0d, before any packet", s, c, cycle_of(0)));

    if (rise < 0) begin
      tb_check(rises.size() == 0,
               $sformatf("XOFF of source %0d class %0d set at cycle %0d, which the model never sets", s, c,
                         (rises.size() > 0) ? cycle_of(rises[0]) : 0));
      return;
    end

    tb_check(rises.size() == 1 && falls.size() <= 1,
             $sformatf("XOFF of source %0d class %0d: %0d rises and %0d falls, the model gives one of each", s, c,
                       rises.size(), falls.size()));
    if (rises.size() == 0) return;
    r = rises[0];
    tb_check(r >= rise - 2 && r <= rise + RISE_LATE,
             $sformatf("XOFF of source %0d class %0d set at cycle %0d, the model sets it at cycle %0d", s, c,
                       cycle_of(r), cycle_of(rise)));

    for (int k = r + 1; k < n && due < 0; k++) if (rule_holds(k)) due = k;
    if (falls.size() == 0) begin
      tb_error($sformatf("XOFF of source %0d class %0d never fell, %0s",
                         s, c, (due < 0) ? "and the record ends before the rule holds for certain" :
                                           $sformatf("while cycle %0d allowed XON", cycle_of(due))));
      return;
    end
    f = falls[0];

    for (int k = f - XON_LATE; k <= f + 2; k++) if (allowed < 0 && rule_may_hold(k)) allowed = k;
    tb_check(allowed >= 0,
             $sformatf("XOFF of source %0d class %0d fell at cycle %0d (%s) where no cycle in the bound allows XON",
                       s, c, cycle_of(f), state_image(f)));
    tb_check(due < 0 || f <= due + XON_LATE,
             $sformatf("XOFF of source %0d class %0d still set at cycle %0d, %0d cycles after cycle %0d allowed XON",
                       s, c, cycle_of(due + XON_LATE + 1), XON_LATE + 1, cycle_of(due)));
  endfunction

  function void judge();
    int    rise = model_rise[LOSSLESS_PAIR];
    int    thr_at = -1;
    int    due = -1;
    int    charged = 0;
    int    gaps = 0;
    int    last;
    real   fraction;

    for (int pair = 0; pair < PAIRS; pair++) judge_pair(pair);
    if (rise < 0) begin
      tb_error("stimulus: the model never set XOFF of source 0 class 2");
      return;
    end

    for (int i = rise + 1; i < thr_term.size() && thr_at < 0; i++) if (thr_term[i]) thr_at = i;
    for (int k = rise + 1; k < thr_term.size() && due < 0; k++) if (rule_holds(k)) due = k;
    if (thr_at < 0 || zero_at < 0) begin
      tb_error($sformatf("stimulus: the record ends before class 2 %0s",
                         (thr_at < 0) ? "passes the threshold test" : "holds no shared cell"));
      return;
    end

    // Charges from the threshold test to zero shared cells
    last = (zero_at > thr_at) ? zero_at : thr_at + 1;
    for (int i = thr_at; i < last; i++) begin
      if (charged_any[i]) charged++;
      else gaps++;
    end
    fraction = real'(charged) / real'(last - thr_at);
    tb_info($sformatf("shared charge in %0d of %0d cycles (%0.2f%%) from cycle %0d, where the threshold test passes, to cycle %0d, where class 2 holds no shared cell; %0d lossy packets",
                      charged, last - thr_at, 100.0 * fraction, cycle_of(thr_at), cycle_of(zero_at), fed));
    tb_info($sformatf("lossy beats waited for TREADY in %0d source cycles", waits));
    tb_check(fraction >= min_fraction,
             $sformatf("stimulus: shared charges in %0.2f%% of the cycles, below %0.2f%%", 100.0 * fraction,
                       100.0 * min_fraction));
    tb_check(zero_at - thr_at >= MIN_STRETCH,
             $sformatf("stimulus: class 2 reaches zero shared cells %0d cycles after the threshold test passes, fewer than %0d",
                       zero_at - thr_at, MIN_STRETCH));
    if (due >= 0)
      tb_info($sformatf("the rule first holds in cycle %0d, %0d cycles after the threshold test passes, %0s", cycle_of(due),
                        due - thr_at, (zero_term[due - 1]) ? "by the zero term" : "by the threshold term in a cycle after no charge"));
    if (fall_at >= 0)
      tb_info($sformatf("XOFF of source 0 class 2 fell at cycle %0d: %0d cycles after the threshold test passed, %0d after the rule first held, %0d after class 2 held no shared cell",
                        cycle_of(fall_at), fall_at - thr_at, fall_at - due, fall_at - zero_at));
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  task body();
    env.power_on();
    configure();
    env.mac.set_pause(LOSSY_MASK | (8'h1 << LOSSLESS));
    env.wait_cycles(50);
    watch_stop = 0;
    feed_stop  = 0;
    fork
      watch();
    join_none
    env.wait_cycles(2);

    fill();
    check_registers();
    drain();
    judge();

    env.mac.set_pause(8'h00);
    env.end_of_test();
    tb_check(env.sb.xoff_rises[LOSSLESS] == pools.xoff_events[LOSSLESS] && pools.xoff_events[LOSSLESS] == 1,
             $sformatf("class 2 XOFF rises at the ports %0d, model %0d, expected 1", env.sb.xoff_rises[LOSSLESS],
                       pools.xoff_events[LOSSLESS]));
    foreach (lossless[i])
      tb_check(lossless[i].fate == FATE_SENT && !lossless[i].ce,
               $sformatf("class 2 packet not sent intact: %s, fate %s", lossless[i].image(), lossless[i].fate.name()));
    tb_info($sformatf("%0d packets of class 2 sent, %0d lossy packets", lossless.size(), fed));
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
// xon_under_charges needs a shared charge in every cycle from the threshold
// test to zero shared cells. xon_under_charges_gap leaves one slot in 128
// empty, which is 99.22% of the cycles, and must see XON at the first cycle
// after such a gap in which the threshold test passes.
task automatic run_xon_test(string name, agt_env env, output bit found);
  agt_test test;
  found = 1'b1;
  case (name)
    "xon_under_charges":     begin agt_test_xon_charges t = new(env, 0, 1.0);    test = t; end
    "xon_under_charges_gap": begin agt_test_xon_charges t = new(env, 128, 0.99); test = t; end
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test.body();
endtask
