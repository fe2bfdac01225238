// =============================================================================
// agt_tests_pools.svh : small lossless pools and pools over CELLS
// =============================================================================

// -----------------------------------------------------------------------------
// pools_<case>: a lossless class whose pools hold fewer than four MTU packets
// -----------------------------------------------------------------------------
// Class 2 is lossless with the reserve, headroom and shared pool of the case.
// Class 0 is lossy and its reserve takes every other cell, so SHARED_CELLS
// comes out at the case's shared pool and class 0 never touches it. Flow
// 60 + s carries class 2 from source s, flow 70 + s class 0.
//
// The first phase pauses class 2 at the MAC, so nothing of it is released,
// and sends MTU packets one step at a time against the admission model until
// the source hold stops one. The hold follows each packet's own cells. A
// held packet is not admitted, so it changes no pool and no XOFF bit. Every
// step is checked against the model, the hold is kept for HOLD_CYCLES, and
// the pause is then lifted so that the releases resume the held source and
// clear XOFF. The second phase starts
// from reset and runs random traffic of both classes.
class agt_test_small_pools extends agt_test;
  localparam int LOSSLESS      = 2;
  localparam int LOSSY         = 0;
  localparam int LOSSLESS_FLOW = 60;
  localparam int LOSSY_FLOW    = 70;
  localparam int MAX_STEPS     = 24;
  localparam int ACCEPT_CYCLES = 2000;
  localparam int HOLD_CYCLES   = 3000;
  localparam int SETTLE_CYCLES = 100;
  localparam int STALL_CYCLES  = 40000;
  localparam int STAGED_BEATS  = 8;

  // A release may come ahead of the packet's last MAC beat by the beats the
  // egress holds, and the hold follows a release within a few cycles.
  localparam int EARLY         = 32;
  localparam int LATE          = 150;

  // XON may fall EARLY cycles ahead of the rule holding in the model and no
  // more than XON_LATE after. The rule reads the occupancy of the previous
  // cycle, but the cycle of a release is not seen at the ports, so the bound
  // counts from the last MAC beat on which the model frees the charge. That
  // charge is queued for release by its last beat, and the queue of 8 entries
  // drains one a cycle with no flush or error drop, so it is applied 8 cycles
  // later at most. Two cycles for the occupancy and the rule, and a few for
  // the XOFF register and the sampling, make 16. The next 1,518-byte packet
  // takes 49 cycles at line rate, so its release comes after the bound even
  // EARLY cycles ahead of its last beat.
  localparam int XON_LATE      = 16;

  int             mtu;
  int             reserve;
  int             headroom;
  int             shared;
  int             alpha;
  int             xon_offset;
  bit             expect_hold;
  bit             expect_margin;
  bit             expect_zero;
  int             margin_xons;
  int             zero_xons;
  longint         due_from [NUM_SRC];
  longint         last_due [NUM_SRC];
  bit             by_zero  [NUM_SRC];
  bit             margin   [NUM_SRC];
  agt_model_admit pools;
  agt_pkt         admitted [$];
  agt_pkt         waiting [$];
  bit             freed [agt_pkt];
  bit             diverged;
  bit             hold_reached;

  function new(agt_env env, int mtu, int reserve, int headroom, int shared, int alpha, int xon_offset,
               bit expect_hold = 1, bit expect_margin = 0, bit expect_zero = 0);
    super.new(env);
    this.mtu           = mtu;
    this.reserve       = reserve;
    this.headroom      = headroom;
    this.shared        = shared;
    this.alpha         = alpha;
    this.xon_offset    = xon_offset;
    this.expect_hold   = expect_hold;
    this.expect_margin = expect_margin;
    this.expect_zero   = expect_zero;
  endfunction

  function int mtu_cells();
    return cells_of(mtu);
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  task configure();
    int lossy_reserve = env.cfg.cells - reserve - headroom - shared;
    env.regs.set_mtu(mtu);
    env.regs.agt_class(.inst(1), .cls(LOSSLESS), .prio(5), .lossless(1), .rank(START_TAG), .min_cells(reserve),
                       .hdrm_cells(headroom), .alpha_shift(alpha), .xon_offset(xon_offset), .update_shared(0));
    env.regs.agt_class(.inst(1), .cls(LOSSY), .prio(2), .rank(FINISH_TAG), .min_cells(lossy_reserve));
    tb_check(env.cfg.shared_cells == shared,
             $sformatf("stimulus: SHARED_CELLS %0d, expected %0d", env.cfg.shared_cells, shared));
    for (int s = 0; s < NUM_SRC; s++) begin
      env.regs.agt_flow(.inst(1), .flow(LOSSLESS_FLOW + s), .cls(LOSSLESS), .tier(s));
      env.regs.agt_flow(.inst(1), .flow(LOSSY_FLOW + s), .cls(LOSSY), .tier(s));
    end
    pools = new(env.cfg);
    admitted.delete();
    waiting.delete();
    freed.delete();
    diverged     = 0;
    hold_reached = 0;
    margin_xons  = 0;
    zero_xons    = 0;
    tb_info($sformatf("MTU %0d bytes (%0d cells, four packets %0d): reserve %0d, headroom %0d, shared %0d, alpha %0d, XON offset %0d",
                      mtu, mtu_cells(), 4 * mtu_cells(), reserve, headroom, shared, alpha, xon_offset));
  endtask

  // ---------------------------------------------------------------------------
  // Model helpers
  // ---------------------------------------------------------------------------
  function agt_model_admit copy_model();
    agt_model_admit probe = new(env.cfg);
    probe.shared_used = pools.shared_used;
    for (int c = 0; c < NUM_CLASS; c++) begin
      probe.reserve_occ[c] = pools.reserve_occ[c];
      probe.shared_occ[c]  = pools.shared_occ[c];
      probe.occ[c]         = pools.occ[c];
      probe.hdrm_used[c]   = pools.hdrm_used[c];
      probe.xoff_events[c] = pools.xoff_events[c];
      for (int s = 0; s < NUM_SRC; s++) begin
        probe.hdrm_src[s][c] = pools.hdrm_src[s][c];
        probe.xoff[s][c]     = pools.xoff[s][c];
      end
    end
    return probe;
  endfunction

  // Pool the specification gives packet p now, the model left unchanged.
  // No packet is pending at the source hold, because each step is decided
  // before the next first beat is merged. A packet that is not held always
  // finds a pool, so the model's own hold outcome cannot occur here.
  function agt_pool_e predict(agt_pkt p);
    agt_model_admit probe;
    agt_pool_e      pool;
    if (pools.never_fits(p.cls, p.len))
      tb_error($sformatf("stimulus: %s exceeds every pool limit of its class", p.image()));
    if (pools.held(p.cls, p.len)) return POOL_HOLD;
    probe = copy_model();
    pool  = probe.admit(p);
    p.exp_pool = POOL_NONE;
    if (pool == POOL_HOLD) begin
      tb_error($sformatf("model: %s is not held but fits no pool: %s", p.image(), state_image()));
      pool = POOL_NONE;
    end
    return pool;
  endfunction

  // XON that only the zero term gives, or that the threshold gives with no
  // cell to spare
  function bit xon_by_zero();
    return pools.shared_occ[LOSSLESS] == 0 && env.cfg.xon_offset[LOSSLESS] > pools.threshold(LOSSLESS);
  endfunction

  function bit xon_at_margin();
    return pools.shared_occ[LOSSLESS] != 0 &&
           pools.shared_occ[LOSSLESS] + env.cfg.xon_offset[LOSSLESS] == pools.threshold(LOSSLESS);
  endfunction

  function string term_image(int s);
    if (by_zero[s]) return " by the zero term";
    if (margin[s]) return " at the margin";
    return "";
  endfunction

  // Cycles in which the XON rule holds for a source with XOFF in the model.
  // A run ends only when the rule fails after the admissions of the cycle.
  function void note_xon(bit admissions_done);
    for (int s = 0; s < NUM_SRC; s++)
      if (pools.xoff[s][LOSSLESS] && pools.xon_due(s, LOSSLESS)) begin
        if (due_from[s] < 0) begin
          due_from[s] = env.sys.cycle;
          by_zero[s]  = xon_by_zero();
          margin[s]   = xon_at_margin();
        end
        last_due[s] = env.sys.cycle;
      end else if (admissions_done) due_from[s] = -1;
  endfunction

  function string state_image();
    return $sformatf("reserve %0d of %0d, headroom %0d of %0d, shared in use %0d of %0d (class %0d, threshold %0d)",
                     pools.reserve_occ[LOSSLESS], reserve, pools.hdrm_used[LOSSLESS], headroom,
                     pools.shared_used, shared, pools.shared_occ[LOSSLESS], pools.threshold(LOSSLESS));
  endfunction

  task read_cells(int unsigned addr, output int cells);
    logic [31:0] data;
    env.regs.read(addr, data);
    cells = int'(data & 'h3FFF);
  endtask

  // Registers and XOFF against the model
  task check_registers(string when);
    int unsigned base = CLASS_BASE + BLOCK_STRIDE * LOSSLESS;
    for (int s = 0; s < NUM_SRC; s++)
      if (pools.xoff[s][LOSSLESS] && pools.xon_due(s, LOSSLESS)) pools.xoff[s][LOSSLESS] = 0;
    env.regs.check_reg(base + CLS_OCC_CELLS, 'h3FFF, pools.occ[LOSSLESS], {"class 2 OCC_CELLS ", when});
    env.regs.check_reg(base + CLS_HDRM_USED, 'h3FFF, pools.hdrm_used[LOSSLESS], {"class 2 HDRM_USED ", when});
    env.regs.check_reg(REG_SHARED_USED, 'h3FFF, pools.shared_used, {"SHARED_USED ", when});
    for (int s = 0; s < NUM_SRC; s++) begin
      bit seen = env.src_vif[s].xoff[LOSSLESS];
      tb_check(seen === pools.xoff[s][LOSSLESS],
               $sformatf("XOFF of source %0d class 2 is %0b, model %0b, %s", s, seen, pools.xoff[s][LOSSLESS], when));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Port observation
  // ---------------------------------------------------------------------------
  // The ninth beat of a packet is taken only once its first beat has left
  // the staging, so it marks the admission of a packet longer than that.
  function bit taken(agt_pkt p);
    if (p.t_last >= 0) return 1;
    if (p.t_first < 0) return 0;
    return env.src[p.src].accepted_beats >= p.src_beat_first + STAGED_BEATS;
  endfunction

  // TVALID high and TREADY low on the source in every cycle
  task check_stalled(int s, int cycles, string when);
    int low = 0;
    repeat (cycles) begin
      @(posedge env.sys.clk);
      if (env.src_vif[s].tvalid === 1'b1 && env.src_vif[s].tready === 1'b0) low++;
    end
    tb_check(low == cycles, $sformatf("source %0d not held %s: TREADY low in %0d of %0d cycles", s, when, low, cycles));
  endtask

  // Lossy packets from another source are sent while class 2 is held
  task check_port_runs(int held_source, string when);
    agt_pkt lossy [$];
    int     s = (held_source + 1) % NUM_SRC;
    for (int i = 0; i < 6; i++) lossy.push_back(env.send(s, LOSSY_FLOW + s, LOSSY, 1518, 0));
    foreach (lossy[i]) wait_sent(lossy[i], 20000);
    foreach (lossy[i])
      tb_check(lossy[i].fate == FATE_SENT, $sformatf("lossy packet not sent %s: %s", when, lossy[i].image()));
  endtask

  // ---------------------------------------------------------------------------
  // Phase 1: one step at a time with class 2 paused
  // ---------------------------------------------------------------------------
  // One packet of MTU size, or, where it would set XOFF or be held, a
  // shorter packet and then the MTU packet back to back. The second starts
  // fewer than 32 beats after the first beat of the first, so the source may
  // start it after XOFF is asserted. A shorter packet passes the hold where
  // a pool has room for its own cells.
  task step(int index, int s);
    agt_pkt    probe_pkt;
    agt_pkt    pkts [$];
    agt_pool_e want;
    int        first_len = (beats_of(mtu) <= 24) ? mtu : 1024;
    string     what;

    probe_pkt = new(0, s, LOSSLESS_FLOW + s, LOSSLESS, mtu, 0);
    want = predict(probe_pkt);
    env.src[s].lazy_xoff = !(want inside {POOL_RESERVE, POOL_SHARED});
    if (!env.src[s].lazy_xoff) pkts.push_back(env.send(s, LOSSLESS_FLOW + s, LOSSLESS, mtu, 0));
    else begin
      pkts.push_back(env.send(s, LOSSLESS_FLOW + s, LOSSLESS, first_len, 0));
      pkts.push_back(env.send(s, LOSSLESS_FLOW + s, LOSSLESS, mtu, 0));
    end

    foreach (pkts[i]) begin
      agt_pkt p = pkts[i];
      longint start = env.sys.cycle;
      want = predict(p);
      what = $sformatf("step %0d, source %0d, packet %0d of %0d (%0d bytes, %0d cells)", index, s, i + 1,
                       pkts.size(), p.len, cells_of(p.len));

      if (want == POOL_HOLD) begin
        tb_info($sformatf("%s: the model holds it, %s", what, state_image()));
        hold_reached = 1;
        for (int k = i; k < pkts.size(); k++) waiting.push_back(pkts[k]);
        env.wait_cycles(HOLD_CYCLES);
        tb_check(!taken(p), $sformatf("%s taken with no pool room: %s", what, state_image()));
        check_stalled(s, 200, what);
        check_registers($sformatf("with the source held at %s", what));
        check_port_runs(s, {"while ", what, " is held"});
        tb_check(!taken(p), $sformatf("%s taken with no pool room after the lossy packets", what));
        return;
      end

      while (!taken(p) && env.sys.cycle - start < ACCEPT_CYCLES) @(posedge env.sys.clk);
      if (!taken(p)) begin
        if (p.t_first < 0 && env.src[s].cur != p)
          tb_error($sformatf("stimulus: %s never started at the source", what));
        else
          tb_error($sformatf("%s held for %0d cycles, where the specification charges it to %s: %s", what,
                             ACCEPT_CYCLES, want.name(), state_image()));
        diverged = 1;
        waiting  = pkts;
        for (int k = 0; k < i; k++) void'(waiting.pop_front());
        return;
      end
      void'(pools.admit(p));
      admitted.push_back(p);
      tb_info($sformatf("%s: %s, %s", what, p.exp_pool.name(), state_image()));
    end
    while (pkts[pkts.size() - 1].t_last < 0) @(posedge env.sys.clk);
    env.src[s].lazy_xoff = 0;
    env.wait_cycles(SETTLE_CYCLES);
    check_registers($sformatf("after step %0d", index));
  endtask

  task exact_phase();
    int s = NUM_SRC - 1;
    env.mac.set_pause(8'h1 << LOSSLESS);
    env.wait_cycles(50);
    for (int index = 1; index <= MAX_STEPS; index++) begin
      int fresh = -1;
      for (int k = 1; k <= NUM_SRC; k++)
        if (fresh < 0 && !pools.xoff[(s + k) % NUM_SRC][LOSSLESS]) fresh = (s + k) % NUM_SRC;
      if (fresh < 0) begin
        tb_info($sformatf("every source has XOFF after step %0d: %s", index - 1, state_image()));
        break;
      end
      s = fresh;
      step(index, s);
      if (diverged || hold_reached) break;
    end
    if (expect_hold)
      tb_check(diverged || hold_reached, $sformatf("stimulus: no hold reached in %0d steps", MAX_STEPS));
    else
      tb_check(!hold_reached, "stimulus: the model held a packet in a case meant to have room");
  endtask

  // ---------------------------------------------------------------------------
  // Phase 1, release: class 2 sent, the held source resumes and XOFF clears
  // ---------------------------------------------------------------------------
  // Charges are returned to the model at each packet's last MAC beat. The
  // packet at the head of the waiting list, once its source shows it, must
  // be taken no earlier than EARLY cycles before the model finds it room and
  // no later than LATE cycles after. A packet queued behind the held one
  // is shown only after XON. An XOFF bit may fall from EARLY cycles before
  // the XON rule holds in the model to XON_LATE cycles after it last held,
  // and must fall within XON_LATE cycles of the first cycle of an unbroken
  // run in which it holds.
  //
  // The rule is also taken between the releases of a cycle and the
  // admission of a held packet that they let in. The block merges that
  // packet two cycles or more after the release and charges it two cycles
  // after the merge, so the rule holds in the block in between.
  task release_phase();
    longint room     = -1;
    longint taken_at = -1;
    longint fall     [NUM_SRC];
    bit     prev     [NUM_SRC];
    longint start    = env.sys.cycle;
    longint done_at  = -1;

    for (int s = 0; s < NUM_SRC; s++) begin
      due_from[s] = -1;
      last_due[s] = -1;
      fall[s]     = -1;
      prev[s]     = env.src_vif[s].xoff[LOSSLESS];
    end
    env.mac.set_pause(8'h00);

    // Watched until LATE cycles after the last charge is returned, for the
    // XON that the last release brings
    while (done_at < 0 || env.sys.cycle < done_at + EARLY + LATE) begin
      @(posedge env.sys.clk);
      if (done_at < 0 && waiting.size() == 0 && all_sent()) done_at = env.sys.cycle;
      if (env.sys.cycle - start > 400000) begin
        tb_error($sformatf("class 2 not drained 400,000 cycles after the pause was lifted: %s", state_image()));
        return;
      end

      // charges returned
      foreach (admitted[i])
        if (admitted[i].fate == FATE_SENT && !freed.exists(admitted[i])) begin
          pools.free(admitted[i]);
          freed[admitted[i]] = 1;
        end
      note_xon(0);

      // the waiting packets, in order
      if (waiting.size() > 0) begin
        agt_pkt p     = waiting[0];
        bit     shown = p.t_first >= 0 || env.src[p.src].cur == p;
        if (shown && room < 0 && predict(p) != POOL_HOLD) begin
          room = env.sys.cycle;
          tb_info($sformatf("model finds room for the held %s at cycle %0d: %s", p.image(), room, state_image()));
        end
        if (taken_at < 0 && taken(p)) taken_at = env.sys.cycle;
        if (taken_at >= 0 && room >= 0) begin
          tb_info($sformatf("held %s taken at cycle %0d, %0d cycles after the model found room", p.image(),
                            taken_at, taken_at - room));
          void'(pools.admit(p));
          admitted.push_back(p);
          void'(waiting.pop_front());
          room     = -1;
          taken_at = -1;
        end else if (taken_at >= 0 && env.sys.cycle - taken_at > EARLY) begin
          tb_error($sformatf("held %s taken at cycle %0d before the specification gives it room: %s", p.image(),
                             taken_at, state_image()));
          diverged = 1;
          return;
        end else if (room >= 0 && env.sys.cycle - room > LATE) begin
          tb_error($sformatf("held %s not taken %0d cycles after the specification gives it room: %s", p.image(),
                             LATE, state_image()));
          diverged = 1;
          return;
        end
      end

      // XON windows
      note_xon(1);
      for (int s = 0; s < NUM_SRC; s++) begin
        bit now = env.src_vif[s].xoff[LOSSLESS];
        if (prev[s] && !now) fall[s] = env.sys.cycle;
        prev[s] = now;
        if (fall[s] >= 0) begin
          if (pools.xoff[s][LOSSLESS] && last_due[s] >= 0 && last_due[s] >= fall[s] - XON_LATE) begin
            tb_info($sformatf("XOFF of source %0d fell at cycle %0d, the XON rule held in the model at cycle %0d%s: %s",
                              s, fall[s], last_due[s], term_image(s), state_image()));
            if (by_zero[s]) zero_xons++;
            if (margin[s]) margin_xons++;
            pools.xoff[s][LOSSLESS] = 0;
            last_due[s] = -1;
            due_from[s] = -1;
            fall[s]     = -1;
          end else if (!pools.xoff[s][LOSSLESS]) begin
            tb_error($sformatf("XOFF of source %0d fell at cycle %0d while the model had it clear", s, fall[s]));
            fall[s] = -1;
          end else if (env.sys.cycle - fall[s] > EARLY) begin
            tb_error($sformatf("XOFF of source %0d fell at cycle %0d ahead of XON: headroom charge %0d, %s", s,
                               fall[s], pools.hdrm_src[s][LOSSLESS], state_image()));
            pools.xoff[s][LOSSLESS] = 0;
            fall[s] = -1;
          end
        end
        if (pools.xoff[s][LOSSLESS] && due_from[s] >= 0 && now && env.sys.cycle > due_from[s] + XON_LATE) begin
          tb_error($sformatf("XOFF of source %0d still set %0d cycles after XON is due from cycle %0d%s: %s", s,
                             XON_LATE, due_from[s], term_image(s), state_image()));
          pools.xoff[s][LOSSLESS] = 0;
          due_from[s] = -1;
        end
      end
    end
  endtask

  function bit all_sent();
    foreach (admitted[i]) if (admitted[i].fate != FATE_SENT) return 0;
    return 1;
  endfunction

  // A packet held against the specification has no room in the model to
  // follow, so the reserve is raised to four MTU packets beyond its
  // occupancy to let the test drain.
  task unblock(string why);
    int value = env.cfg.min_cells[LOSSLESS] + 4 * mtu_cells();
    tb_info($sformatf("MIN_CELLS of class 2 raised to %0d to let the test go on after %s", value, why));
    env.regs.write(CLASS_BASE + BLOCK_STRIDE * LOSSLESS + CLS_MIN_CELLS, value);
    env.cfg.min_cells[LOSSLESS] = value;
  endtask

  task pool_phase();
    exact_phase();
    if (!diverged) begin
      release_phase();
      tb_info($sformatf("XON in the release: %0d at the margin, %0d by the zero term", margin_xons, zero_xons));
      if (expect_margin) tb_check(margin_xons > 0, "stimulus: no XON at a margin of exactly XON_OFFSET");
      if (expect_zero) tb_check(zero_xons > 0, "stimulus: no XON by the zero term");
    end
    if (diverged) begin
      unblock("a hold the specification does not make");
      env.mac.set_pause(8'h00);
    end else
      tb_check(env.sb.xoff_rises[LOSSLESS] == pools.xoff_events[LOSSLESS],
               $sformatf("class 2 XOFF rises at the ports %0d, model %0d", env.sb.xoff_rises[LOSSLESS],
                         pools.xoff_events[LOSSLESS]));
    env.end_of_test();
    foreach (admitted[i])
      tb_check(admitted[i].fate == FATE_SENT, $sformatf("lossless packet not sent: %s", admitted[i].image()));
  endtask

  // ---------------------------------------------------------------------------
  // Phase 2: random traffic of both classes from reset
  // ---------------------------------------------------------------------------
  // Lossless and lossy packets on every source, lazy XOFF on two of them and
  // MAC backpressure. No lossless packet may be lost, and class 2 must keep
  // moving: a stretch of STALL_CYCLES with lossless packets waiting and none
  // sent is an error, after which the reserve is raised as above.
  task random_phase();
    int     flows [$];
    longint last_sent;
    int     unblocks = 0;
    env.reset_dut();
    env.wait_init();
    configure();
    env.sb.no_drop = 1;
    for (int s = 0; s < NUM_SRC; s++) begin
      flows.push_back(LOSSLESS_FLOW + s);
      flows.push_back(LOSSY_FLOW + s);
      env.src[s].lazy_xoff    = (s % 2 == 0);
      env.src[s].load_pct     = 70;
      env.src[s].beat_gap_pct = 3;
    end
    env.mac.backpressure_pct = 30;
    repeat (800) begin
      int f   = flows[env.rng.range(0, flows.size() - 1)];
      int len = env.pick_len(LEN_MIXED);
      void'(env.send(env.rng.range(0, NUM_SRC - 1), f, env.cfg.flow_cls[f], (len > mtu) ? mtu : len, 0));
    end

    last_sent = env.sys.cycle;
    while ((!env.sources_idle() || env.sb.pending() > 0) && unblocks < 3) begin
      longint sent = lossless_sent();
      env.wait_cycles(500);
      if (lossless_sent() != sent || lossless_waiting() == 0) last_sent = env.sys.cycle;
      if (env.sys.cycle - last_sent > STALL_CYCLES) begin
        tb_error($sformatf("class 2 sent nothing for %0d cycles with %0d lossless packets waiting", STALL_CYCLES,
                           lossless_waiting()));
        unblock("a stall of class 2");
        unblocks++;
        last_sent = env.sys.cycle;
      end
    end
    env.mac.backpressure_pct = 0;
    env.end_of_test();
    foreach (env.sb.all[i])
      if (env.sb.all[i].cls == LOSSLESS)
        tb_check(env.sb.all[i].fate == FATE_SENT, $sformatf("lossless packet not sent: %s", env.sb.all[i].image()));
    tb_info($sformatf("random phase: %0d XOFF rises on class 2", env.sb.xoff_rises[LOSSLESS]));
  endtask

  function longint lossless_sent();
    longint n = 0;
    foreach (env.sb.all[i]) if (env.sb.all[i].cls == LOSSLESS && env.sb.all[i].fate == FATE_SENT) n++;
    return n;
  endfunction

  function int lossless_waiting();
    int n = 0;
    foreach (env.sb.all[i]) if (env.sb.all[i].cls == LOSSLESS && env.sb.all[i].fate == FATE_PENDING) n++;
    for (int s = 0; s < NUM_SRC; s++)
      foreach (env.src[s].queue[i]) if (env.src[s].queue[i].cls == LOSSLESS) n++;
    return n;
  endfunction

  task body();
    env.power_on();
    configure();
    env.sb.no_drop = 1;
    pool_phase();
    random_phase();
  endtask
endclass

// -----------------------------------------------------------------------------
// pools_over_promise: pools that together promise more than CELLS
// -----------------------------------------------------------------------------
// Classes 0 and 1 are lossy with a reserve of three times CELLS each, which
// no class occupancy can reach, so admission drops nothing and every missing
// packet is a loss. Classes 2 and 3 are lossless with the headroom that four
// sources need at the MTU, so their packets are never held for room. Each
// flow is fed by one source, because a stall can keep a last beat in the
// staging far longer than the scoreboard's order window.
//
// Every class is paused at the MAC while the sources run at full load, so
// the buffer fills and every source must wait with no cell free. After the
// pause the rest of the traffic runs under MAC backpressure, with the lossy
// classes paused once in the middle, and the block must drain to empty.
class agt_test_over_promise extends agt_test;
  localparam int   TRAFFIC_CLASSES = 4;
  localparam int   FIRST_LOSSLESS  = 2;
  localparam int   PAIR_FLOWS      = 2;
  localparam int   STAGED_BEATS    = 8;
  localparam int   QUIET_CYCLES    = 1000;
  localparam int   HELD_CYCLES     = 2000;
  localparam int   HOLD_CYCLES     = 4000;
  localparam int   CELL_FIELD_MAX  = 'h3FFF;

  // A cell of a 256-byte packet takes 276 bytes of the line, 8.8 cycles
  localparam int   CELL_CYCLES     = 9;

  localparam logic [7:0] TRAFFIC_MASK = 8'h0F;
  localparam logic [7:0] LOSSY_MASK   = 8'h03;

  int     first_flow;
  int     shared;
  int     promised;
  int     queued;
  longint stall_beats;
  bit     watching;
  bit     watch_stop;

  function new(agt_env env);
    super.new(env);
    queued = 0;
  endfunction

  function int flow_of(int s, int c, int k);
    return first_flow + (k * TRAFFIC_CLASSES + c) * NUM_SRC + s;
  endfunction

  // Twice the time to send a full buffer at line rate
  function int buffer_cycles();
    return 2 * CELL_CYCLES * env.cfg.cells + 2000;
  endfunction

  // Twice the time to merge a full buffer at one beat per cycle
  function int fill_cycles();
    return 2 * 4 * env.cfg.cells + 20000;
  endfunction

  function longint total_beats();
    longint n = 0;
    for (int s = 0; s < NUM_SRC; s++) n += env.src[s].accepted_beats;
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // A cell count over APB, checked against the value written and added to
  // promised
  task add_promised(int unsigned addr, int written, string name);
    logic [31:0] data;
    env.regs.read(addr, data);
    tb_check(int'(data[13:0]) == written, $sformatf("%s = %0d, %0d written", name, data[13:0], written));
    promised += int'(data[13:0]);
  endtask

  task configure();
    agt_rank_e programs [4] = '{START_TAG, FINISH_TAG, ARRIVAL, CONSTANT};
    int        prio [TRAFFIC_CLASSES];
    int        lossy_reserve = (3 * env.cfg.cells > CELL_FIELD_MAX) ? CELL_FIELD_MAX : 3 * env.cfg.cells;
    int        headroom      = 4 * (41 + cells_of(env.cfg.mtu));

    // Lossless classes above the lossy ones
    prio[0] = env.rng.range(0, 3);
    prio[1] = (prio[0] + env.rng.range(1, 3)) % 4;
    prio[2] = env.rng.range(4, 7);
    prio[3] = 4 + (prio[2] + env.rng.range(1, 3)) % 4;

    for (int c = 0; c < FIRST_LOSSLESS; c++)
      env.regs.agt_class(.inst(1), .cls(c), .prio(prio[c]), .rank(programs[env.rng.range(0, 3)]),
                         .min_cells(lossy_reserve), .alpha_shift(env.rng.range(0, 3)),
                         .const_value(env.rng.next() & 'h7FFF_FFFF), .update_shared(0));
    for (int c = FIRST_LOSSLESS; c < TRAFFIC_CLASSES; c++)
      env.regs.agt_class(.inst(1), .cls(c), .prio(prio[c]), .lossless(1), .rank(programs[env.rng.range(0, 3)]),
                         .min_cells(env.rng.range(8, 128)), .hdrm_cells(headroom),
                         .alpha_shift(env.rng.range(0, 2)), .xon_offset(env.rng.range(4, 16)),
                         .const_value(env.rng.next() & 'h7FFF_FFFF), .update_shared(0));

    // SHARED_CELLS as firmware that left the pools out of the sum
    shared = env.rng.range(env.cfg.cells / 2, env.cfg.cells);
    env.regs.write(REG_SHARED_CELLS, shared);
    env.cfg.shared_cells = shared;

    // Pools as read back, so that the sum tests the register file
    promised = 0;
    add_promised(REG_SHARED_CELLS, shared, "SHARED_CELLS");
    for (int c = 0; c < TRAFFIC_CLASSES; c++) begin
      int unsigned base = CLASS_BASE + BLOCK_STRIDE * c;
      add_promised(base + CLS_MIN_CELLS, env.cfg.min_cells[c], $sformatf("class %0d MIN_CELLS", c));
      add_promised(base + CLS_HDRM_CELLS, env.cfg.hdrm_cells[c], $sformatf("class %0d HDRM_CELLS", c));
    end
    tb_check(promised > env.cfg.cells,
             $sformatf("the pools read back promise %0d cells, not more than CELLS %0d", promised, env.cfg.cells));

    // Flows
    first_flow = env.rng.range(0, env.cfg.flows - NUM_SRC * TRAFFIC_CLASSES * PAIR_FLOWS);
    for (int s = 0; s < NUM_SRC; s++)
      for (int c = 0; c < TRAFFIC_CLASSES; c++)
        for (int k = 0; k < PAIR_FLOWS; k++)
          env.regs.agt_flow(.inst(1), .flow(flow_of(s, c, k)), .cls(c), .tier((s + k) % env.cfg.tiers));

    // Sources at full load
    for (int s = 0; s < NUM_SRC; s++) begin
      env.src[s].load_pct     = 100;
      env.src[s].beat_gap_pct = env.rng.range(0, 5);
      env.src[s].lazy_xoff    = env.rng.chance(50);
    end
    env.sb.no_drop = 1;

    tb_info($sformatf("pools promise %0d of %0d cells: lossy reserves %0d, SHARED_CELLS %0d", promised,
                      env.cfg.cells, lossy_reserve, shared));
    for (int c = 0; c < TRAFFIC_CLASSES; c++)
      tb_info($sformatf("class %0d: PRIO %0d, program %0d, lossless %0b, reserve %0d, headroom %0d, alpha %0d", c,
                        env.cfg.prio[c], env.cfg.rank[c], env.cfg.lossless[c], env.cfg.min_cells[c],
                        env.cfg.hdrm_cells[c], env.cfg.alpha[c]));
  endtask

  // Every source sends every class, about half of it lossy
  function void queue_traffic(int per_source);
    for (int s = 0; s < NUM_SRC; s++)
      repeat (per_source) begin
        int c = env.rng.range(0, TRAFFIC_CLASSES - 1);
        int k = env.rng.range(0, PAIR_FLOWS - 1);
        void'(env.send(s, flow_of(s, c, k), c, env.pick_len(LEN_MIXED), env.rng.chance(50)));
        queued++;
      end
  endfunction

  // ---------------------------------------------------------------------------
  // Full buffer with every class paused
  // ---------------------------------------------------------------------------
  // No beat on any source for QUIET_CYCLES marks the wait
  task fill(output bit full);
    longint start;
    longint beats;
    longint quiet_from;
    env.mac.set_pause(TRAFFIC_MASK);
    env.wait_cycles(50);
    queue_traffic(env.cfg.cells / 2);
    start      = env.sys.cycle;
    beats      = total_beats();
    quiet_from = env.sys.cycle;
    full       = 1;
    while (env.sys.cycle - quiet_from < QUIET_CYCLES) begin
      @(posedge env.sys.clk);
      if (total_beats() != beats) begin
        beats      = total_beats();
        quiet_from = env.sys.cycle;
      end
      if (env.sys.cycle - start > fill_cycles()) begin
        tb_error($sformatf("sources still taking beats %0d cycles into the pause, %0d beats taken", fill_cycles(),
                           beats));
        full = 0;
        return;
      end
    end
    stall_beats = beats;
    tb_info($sformatf("no source beat since cycle %0d, %0d beats taken", quiet_from, beats));
  endtask

  // TVALID high and TREADY low in every cycle on every source with a packet.
  // A source without one fails the stimulus check only, because its TVALID
  // is low by the driver's choice.
  task check_held();
    int held [NUM_SRC];
    bit busy [NUM_SRC];
    for (int s = 0; s < NUM_SRC; s++) begin
      held[s] = 0;
      busy[s] = env.src[s].cur != null;
      tb_check(busy[s], $sformatf("stimulus: source %0d has no packet to show at the wait", s));
    end
    repeat (HELD_CYCLES) begin
      @(posedge env.sys.clk);
      for (int s = 0; s < NUM_SRC; s++)
        if (env.src_vif[s].tvalid === 1'b1 && env.src_vif[s].tready === 1'b0) held[s]++;
    end
    for (int s = 0; s < NUM_SRC; s++)
      if (busy[s])
        tb_check(held[s] == HELD_CYCLES,
                 $sformatf("source %0d not waiting with the buffer full: held in %0d of %0d cycles", s, held[s],
                           HELD_CYCLES));
  endtask

  // Cells of the packets of class c that have started and not left. A first
  // beat has left the 8 staging places, and so is charged, once 8 more beats
  // of its source have been taken.
  function void charged_bounds(int c, output int least, output int most);
    least = 0;
    most  = 0;
    foreach (env.sb.all[i]) begin
      agt_pkt p = env.sb.all[i];
      if (p.cls != c || p.exp_err != ERR_NONE || p.fate != FATE_PENDING) continue;
      most += cells_of(p.len);
      if (env.src[p.src].accepted_beats >= p.src_beat_first + STAGED_BEATS) least += cells_of(p.len);
    end
  endfunction

  // Registers with every cell owned and nothing leaving
  task check_full();
    agt_audit_t  audit;
    logic [31:0] data;
    int          occ_sum      = 0;
    int          lossless_occ = 0;

    env.regs.read(REG_FREE_CELLS, data);
    tb_check(data[13:0] == 0, $sformatf("FREE_CELLS %0d with every source waiting, expected 0", data[13:0]));

    // Charges against the scoreboard
    for (int c = 0; c < TRAFFIC_CLASSES; c++) begin
      int unsigned base = CLASS_BASE + BLOCK_STRIDE * c;
      int          least;
      int          most;
      int          occ;
      charged_bounds(c, least, most);
      env.regs.read(base + CLS_OCC_CELLS, data);
      occ = int'(data[13:0]);
      tb_check(occ >= least && occ <= most,
               $sformatf("class %0d OCC_CELLS %0d with the buffer full, scoreboard %0d to %0d", c, occ, least, most));
      occ_sum += occ;
      if (c < FIRST_LOSSLESS) continue;
      lossless_occ += occ;
      env.regs.read(base + CLS_HDRM_USED, data);
      tb_check(int'(data[13:0]) <= env.cfg.hdrm_cells[c],
               $sformatf("class %0d HDRM_USED %0d above HDRM_CELLS %0d", c, data[13:0], env.cfg.hdrm_cells[c]));
    end
    env.regs.read(REG_SHARED_USED, data);
    tb_check(int'(data[13:0]) <= shared, $sformatf("SHARED_USED %0d above SHARED_CELLS %0d", data[13:0], shared));
    tb_check(lossless_occ > 0, "stimulus: no lossless cell charged with the buffer full");

    // Conservation under traffic, and every owned cell charged
    env.regs.audit_check(0, audit);
    tb_check(audit.status[AUDIT_CHECK_DONE] && audit.status[2:0] == 0,
             $sformatf("audit with the buffer full: AUDIT_STATUS 0x%03h", audit.status));
    tb_check(audit.free_cells == 0 && audit.owned == env.cfg.cells,
             $sformatf("audit with the buffer full: free %0d, owned %0d, expected 0 and %0d", audit.free_cells,
                       audit.owned, env.cfg.cells));
    tb_check(audit.charged == occ_sum && audit.charged >= audit.owned,
             $sformatf("audit with the buffer full: charged %0d, OCC_CELLS add up to %0d, owned %0d", audit.charged,
                       occ_sum, audit.owned));
    env.regs.write(REG_AUDIT_STATUS, 1 << AUDIT_CHECK_DONE);
    env.regs.write(REG_IRQ_STATUS, 1 << IRQ_AUDIT_DONE);
    tb_info($sformatf("buffer full: %0d cells charged, %0d of them lossless, %0d beyond CELLS", occ_sum,
                      lossless_occ, occ_sum - env.cfg.cells));
  endtask

  // The wait lasts as long as the pause, with nothing sent
  task hold_full();
    env.wait_cycles(HOLD_CYCLES);
    env.regs.check_reg(REG_FREE_CELLS, 'h3FFF, 0, "FREE_CELLS at the end of the pause");
    tb_check(total_beats() == stall_beats,
             $sformatf("%0d source beats taken while no cell was free", total_beats() - stall_beats));
    tb_check(env.mac.frames == 0, $sformatf("%0d frames sent while every class was paused", env.mac.frames));
  endtask

  // Every source with a packet takes a beat once stored packets leave
  task release_pause();
    longint beats [NUM_SRC];
    longint moved [NUM_SRC];
    bit     busy  [NUM_SRC];
    longint start;
    int     waiting;
    for (int s = 0; s < NUM_SRC; s++) begin
      beats[s] = env.src[s].accepted_beats;
      moved[s] = -1;
      busy[s]  = env.src[s].cur != null;
    end
    env.mac.set_pause(8'h00);
    start = env.sys.cycle;
    do begin
      @(posedge env.sys.clk);
      waiting = 0;
      for (int s = 0; s < NUM_SRC; s++)
        if (busy[s] && moved[s] < 0) begin
          if (env.src[s].accepted_beats != beats[s]) moved[s] = env.sys.cycle - start;
          else waiting++;
        end
    end while (waiting > 0 && env.sys.cycle - start <= buffer_cycles());
    for (int s = 0; s < NUM_SRC; s++) begin
      if (!busy[s]) continue;
      tb_check(moved[s] >= 0,
               $sformatf("source %0d took no beat within %0d cycles of the end of the pause", s, buffer_cycles()));
      if (moved[s] >= 0) tb_info($sformatf("source %0d took a beat %0d cycles after the pause", s, moved[s]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Traffic with the MAC running
  // ---------------------------------------------------------------------------
  // A source with packets must take a beat within twice the time to send a
  // full buffer, except while the lossy classes are paused
  task watch_progress();
    longint last_beats [NUM_SRC];
    longint last_move  [NUM_SRC];
    for (int s = 0; s < NUM_SRC; s++) begin
      last_beats[s] = env.src[s].accepted_beats;
      last_move[s]  = env.sys.cycle;
    end
    while (!watch_stop) begin
      int stalled = 0;
      env.wait_cycles(100);
      for (int s = 0; s < NUM_SRC; s++) begin
        if (!watching || env.src[s].accepted_beats != last_beats[s] || env.src[s].idle()) begin
          last_beats[s] = env.src[s].accepted_beats;
          last_move[s]  = env.sys.cycle;
        end else if (env.sys.cycle - last_move[s] > 2 * buffer_cycles()) begin
          tb_error($sformatf("source %0d took no beat for %0d cycles with %0d packets to send", s,
                             2 * buffer_cycles(), env.src[s].queue.size() + (env.src[s].cur != null)));
          stalled++;
        end
      end
      if (stalled > 0) begin
        report_stall();
        tb_abort($sformatf("%0d sources stalled", stalled));
      end
    end
  endtask

  task report_stall();
    logic [31:0] free_cells;
    logic [31:0] used;
    env.regs.read(REG_FREE_CELLS, free_cells);
    env.regs.read(REG_SHARED_USED, used);
    tb_info($sformatf("at the stall: FREE_CELLS %0d, SHARED_USED %0d, MAC frames %0d, %0d packets pending",
                      free_cells[13:0], used[13:0], env.mac.frames, env.sb.pending()));
  endtask

  // The paused lossy packets take every cell they can, so the lossless
  // classes wait behind them too
  task pause_lossy(int cycles);
    longint beats      = total_beats();
    longint quiet_from = env.sys.cycle;
    longint longest    = 0;
    longint start;
    watching = 0;
    env.mac.set_pause(LOSSY_MASK);
    start = env.sys.cycle;
    while (env.sys.cycle - start < cycles) begin
      @(posedge env.sys.clk);
      if (total_beats() != beats) begin
        beats      = total_beats();
        quiet_from = env.sys.cycle;
      end else if (env.sys.cycle - quiet_from > longest)
        longest = env.sys.cycle - quiet_from;
    end
    env.mac.set_pause(8'h00);
    watching = 1;
    tb_info($sformatf("lossy classes paused for %0d cycles: longest stretch with no source beat %0d cycles", cycles,
                      longest));
  endtask

  task run_traffic();
    int pause_at = env.rng.range(4 * env.cfg.cells, 12 * env.cfg.cells);
    env.mac.backpressure_pct = env.rng.range(0, 30);
    tb_info($sformatf("MAC backpressure %0d%%, lossy classes paused %0d cycles on", env.mac.backpressure_pct,
                      pause_at));
    env.wait_cycles(pause_at);
    tb_check(!env.sources_idle(), "stimulus: traffic over before the pause of the lossy classes");
    pause_lossy(24 * env.cfg.cells);
    env.wait_sources();
  endtask

  // ---------------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------------
  task drain_bounded();
    logic [31:0] free_cells;
    longint      start = env.sys.cycle;
    env.mac.backpressure_pct = 0;
    while (env.sb.pending() > 0 && env.sys.cycle - start <= buffer_cycles()) @(posedge env.sys.clk);
    tb_check(env.sb.pending() == 0,
             $sformatf("%0d packets not sent %0d cycles after the sources stopped", env.sb.pending(),
                       buffer_cycles()));
    do begin
      env.regs.read(REG_FREE_CELLS, free_cells);
    end while (free_cells[13:0] != env.cfg.cells && env.sys.cycle - start <= buffer_cycles());
    tb_check(free_cells[13:0] == env.cfg.cells,
             $sformatf("FREE_CELLS %0d %0d cycles after the sources stopped, expected %0d", free_cells[13:0],
                       buffer_cycles(), env.cfg.cells));
    tb_info($sformatf("drained in %0d cycles after the last source beat", env.sys.cycle - start));
  endtask

  function void check_all_sent();
    int lossless = 0;
    tb_check(env.sb.all.size() == queued,
             $sformatf("%0d packets started at the sources of %0d queued", env.sb.all.size(), queued));
    foreach (env.sb.all[i]) begin
      agt_pkt p = env.sb.all[i];
      tb_check(p.fate == FATE_SENT, $sformatf("packet not sent: %s, lossless %0b, fate %s", p.image(), p.lossless,
                                              p.fate.name()));
      if (p.lossless) lossless++;
    end
    tb_info($sformatf("%0d packets, %0d of them lossless, %0d XOFF rises on class 2 and %0d on class 3",
                      env.sb.all.size(), lossless, env.sb.xoff_rises[2], env.sb.xoff_rises[3]));
  endfunction

  task body();
    bit full;
    env.power_on();
    configure();

    fill(full);
    if (full) begin
      check_held();
      check_full();
      hold_full();
    end
    release_pause();

    watch_stop = 0;
    watching   = 1;
    fork
      watch_progress();
      begin
        run_traffic();
        watch_stop = 1;
      end
    join

    drain_bounded();
    env.end_of_test();
    check_all_sent();
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
// Four MTU packets are 144 cells at 9,216 bytes and 24 cells at 1,518 bytes.
// In pools_one_mtu_jumbo only the reserve holds one MTU packet, so the
// second MTU packet is held with 35 headroom cells free, after the 1,024-byte
// packet ahead of it has taken 4 of the 35 shared cells. In
// pools_headroom_jumbo the headroom holds more than four MTU packets past
// the point where every source has XOFF, so no hold is expected.
//
// The last two cases reach both terms of the XON rule. In
// pools_xon_margin_jumbo the shared pool holds two MTU packets of class 2,
// and source 1 has XOFF with no headroom charge. Once one of them is sent,
// 36 shared cells plus the XON_OFFSET of 28 equal the threshold of 64. In
// pools_xon_zero_1518 XON_OFFSET is above the 20 cells of the empty shared
// pool, so only the zero term releases XOFF.
task automatic run_pool_test(string name, agt_env env, output bit found);
  agt_test test;
  found = 1'b1;
  case (name)
    "pools_small_jumbo":      begin agt_test_small_pools t = new(env, 9216, 100, 100, 100, 0, 8);           test = t; end
    "pools_small_1518":       begin agt_test_small_pools t = new(env, 1518, 16, 16, 20, 0, 2);              test = t; end
    "pools_boundary_jumbo":   begin agt_test_small_pools t = new(env, 9216, 144, 100, 100, 0, 8);           test = t; end
    "pools_boundary_1518":    begin agt_test_small_pools t = new(env, 1518, 16, 24, 20, 1, 2);              test = t; end
    "pools_one_mtu_jumbo":    begin agt_test_small_pools t = new(env, 9216, 36, 35, 35, 0, 2);              test = t; end
    "pools_headroom_jumbo":   begin agt_test_small_pools t = new(env, 9216, 100, 400, 100, 0, 8, 0);        test = t; end
    "pools_xon_margin_jumbo": begin agt_test_small_pools t = new(env, 9216, 100, 100, 100, 0, 28, 1, 1, 0); test = t; end
    "pools_xon_zero_1518":    begin agt_test_small_pools t = new(env, 1518, 16, 16, 20, 0, 24, 1, 0, 1);    test = t; end
    "pools_over_promise":     begin agt_test_over_promise t = new(env);                                     test = t; end
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test.body();
endtask
