// =============================================================================
// agt_tests_sched3.svh : equal keys over more than four lists
// =============================================================================

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
// Three CONSTANT classes share one priority and use four tiers each, so twelve
// lists hold three flows each. List k is tier k % 4 of the class in place
// k / 4. Lengths of 512 bytes or more keep every decision apart by at least
// 17 cycles once the lead is full, so a served flow is listed again long
// before its list has served its two other flows.
class agt_test_sched3 extends agt_test_sched2;
  localparam int CLASSES_USED   = 3;
  localparam int TIERS_USED     = 4;
  localparam int LISTS          = CLASSES_USED * TIERS_USED;
  localparam int FLOWS_PER_LIST = 3;
  localparam int DEPTH          = 4;
  localparam int BURST_LEN      = 64;
  localparam int MIN_LEN        = 512;
  localparam int MAX_LEN        = 1518;
  localparam int MIN_SERVICES   = 20;

  // Twelve flows of four 6-cell packets fit the reserve, so nothing uses the
  // shared pool and nothing is dropped
  localparam int RESERVE        = 300;

  int classes [CLASSES_USED] = '{0, 1, 2};
  int prio                   = 4;
  int flow_ids [$];
  int list_of [int];
  int order [$];

  function new(agt_env env);
    super.new(env);
    for (int i = 0; i < LISTS * FLOWS_PER_LIST; i++) flow_ids.push_back(100 + i);
    for (int k = LISTS - 1; k >= 0; k--) order.push_back(k);
  endfunction

  function int class_of(int list);
    return classes[list / TIERS_USED];
  endfunction

  function int tier_of(int list);
    return list % TIERS_USED;
  endfunction

  function int flow_of(int list, int member);
    return flow_ids[FLOWS_PER_LIST * list + member];
  endfunction

  function bit [7:0] group_mask();
    bit [7:0] mask = '0;
    foreach (classes[i]) mask[classes[i]] = 1'b1;
    return mask;
  endfunction

  function void shuffle(ref int values [$]);
    for (int i = values.size() - 1; i > 0; i--) begin
      int other = env.rng.range(0, i);
      int value = values[i];
      values[i]     = values[other];
      values[other] = value;
    end
  endfunction

  // Classes, priority, flows and activation order from the seed
  function void draw_group();
    int pool [$];
    bit used [int];
    for (int c = 0; c < NUM_CLASS; c++) pool.push_back(c);
    shuffle(pool);
    foreach (classes[i]) classes[i] = pool[i];
    prio = env.rng.range(0, 7);
    flow_ids.delete();
    while (flow_ids.size() < LISTS * FLOWS_PER_LIST) begin
      int f = env.rng.range(4, env.cfg.flows - 1);
      if (used.exists(f)) continue;
      used[f] = 1;
      flow_ids.push_back(f);
    end
    shuffle(order);
  endfunction

  function string flows_text();
    string text = "flows by list:";
    for (int k = 0; k < LISTS; k++) begin
      text = {text, $sformatf(" %0d", flow_of(k, 0))};
      for (int m = 1; m < FLOWS_PER_LIST; m++) text = {text, $sformatf("/%0d", flow_of(k, m))};
    end
    return text;
  endfunction

  function string group_text();
    string text = $sformatf("classes %0d, %0d and %0d at PRIO %0d, lists activated in the order", classes[0],
                            classes[1], classes[2], prio);
    foreach (order[i]) text = {text, $sformatf(" %0d", order[i])};
    return text;
  endfunction

  task configure(int unsigned values [CLASSES_USED]);
    foreach (classes[i])
      env.regs.agt_class(.inst(1), .cls(classes[i]), .prio(prio), .rank(CONSTANT), .min_cells(RESERVE),
                         .const_value(values[i]));
    for (int k = 0; k < LISTS; k++)
      for (int m = 0; m < FLOWS_PER_LIST; m++) begin
        env.regs.agt_flow(.inst(1), .flow(flow_of(k, m)), .cls(class_of(k)), .tier(tier_of(k)));
        list_of[flow_of(k, m)] = k;
      end
  endtask

  // One 64-byte packet for the first flow of every list, back to back in the
  // drawn order. The twelve merge one a cycle, but their appends were seen
  // reaching the tier lists one every two cycles, one a slot, so on seeds 1
  // and 2 no more than one list waited outside the PIFO at a time.
  task burst();
    agt_pkt first [$];
    foreach (order[i]) first.push_back(send_flow(flow_of(order[i], 0), BURST_LEN));
    foreach (first[i]) wait_accepted(first[i]);
  endtask

  task fill();
    foreach (flow_ids[i])
      while (waiting(flow_ids[i]) < DEPTH) void'(send_flow(flow_ids[i], env.rng.range(MIN_LEN, MAX_LEN)));
  endtask

  task wait_idle(int timeout = 100000);
    longint start = env.sys.cycle;
    foreach (flow_ids[i])
      while (waiting(flow_ids[i]) > 0) begin
        env.wait_cycles(64);
        if (env.sys.cycle - start > timeout) begin
          tb_error($sformatf("flow %0d still holds packets %0d cycles after the top-ups stopped", flow_ids[i],
                             timeout));
          return;
        end
      end
  endtask

  function void all_lists(ref int lists [$]);
    lists.delete();
    for (int k = 0; k < LISTS; k++) lists.push_back(k);
  endfunction

  // ---------------------------------------------------------------------------
  // Checks on the record
  // ---------------------------------------------------------------------------
  // Departures of the given lists with first beats in (from, till], in wire
  // order, as list numbers with their cycles
  function void departures(int lists [$], longint from, longint till, ref int list_q [$], ref longint cycle_q [$]);
    longint key_q [$];
    int     flow_list [$];
    int     sorted [$];
    bit     member [int];
    foreach (lists[i]) member[lists[i]] = 1;
    foreach (flow_ids[i]) begin
      int f = flow_ids[i];
      if (!member.exists(list_of[f]) || !flow_pkts.exists(f)) continue;
      foreach (flow_pkts[f][n]) begin
        agt_pkt p = flow_pkts[f][n];
        if (p.fate != FATE_SENT || p.t_out_first <= from || p.t_out_first > till) continue;
        key_q.push_back(p.t_out_first);
        flow_list.push_back(list_of[f]);
      end
    end
    agt_sched_pkg::agt_sched_sort_index(key_q, sorted);
    list_q.delete();
    cycle_q.delete();
    foreach (sorted[n]) begin
      list_q.push_back(flow_list[sorted[n]]);
      cycle_q.push_back(key_q[sorted[n]]);
    end
  endfunction

  // Lists of one key that are all in the PIFO, each holding a flow whenever
  // it is chosen, are served in strict turns (Interface Specification,
  // Sections 6.1 and 6.3). At most K - 1 packets of the other lists leave
  // before a list's first service in the window, between two of its
  // services and after its last, and the counts differ by one at most.
  function void check_turns(string phase, int lists [$], longint from, longint till);
    int     list_q [$];
    longint cycle_q [$];
    int     count [int];
    int     last [int];
    int     worst [int];
    longint worst_cycles [int];
    longint previous [int];
    int     bound = lists.size() - 1;
    int     least;
    int     most = 0;
    int     over = 0;

    departures(lists, from, till, list_q, cycle_q);
    foreach (lists[i]) begin
      count[lists[i]]        = 0;
      last[lists[i]]         = -1;
      worst[lists[i]]        = 0;
      worst_cycles[lists[i]] = 0;
      previous[lists[i]]     = from;
    end
    foreach (list_q[n]) begin
      int l = list_q[n];
      if (n - last[l] - 1 > worst[l]) worst[l] = n - last[l] - 1;
      if (cycle_q[n] - previous[l] > worst_cycles[l]) worst_cycles[l] = cycle_q[n] - previous[l];
      last[l]     = n;
      previous[l] = cycle_q[n];
      count[l]++;
    end

    least = list_q.size();
    foreach (lists[i]) begin
      int l = lists[i];
      if (list_q.size() - last[l] - 1 > worst[l]) worst[l] = list_q.size() - last[l] - 1;
      if (count[l] < least) least = count[l];
      if (count[l] > most) most = count[l];
      tb_info($sformatf("%s: list %0d (class %0d tier %0d) served %0d times, longest gap %0d departures (%0d allowed), %0d cycles",
                        phase, l, class_of(l), tier_of(l), count[l], worst[l], bound, worst_cycles[l]));
      if (worst[l] > bound) over++;
    end
    tb_info($sformatf("%s: %0d departures of %0d lists in cycles %0d to %0d, %0d to %0d per list, %0d lists with a gap above %0d",
                      phase, list_q.size(), lists.size(), from, till, least, most, over, bound));
    foreach (lists[i])
      tb_check(worst[lists[i]] <= bound,
               $sformatf("%s: list %0d waited %0d departures of the other lists of its key, %0d allowed", phase,
                         lists[i], worst[lists[i]], bound));
    tb_check(most - least <= 1,
             $sformatf("%s: lists of one key served %0d to %0d times, turns allow a difference of one", phase,
                       least, most));
    tb_check(least >= MIN_SERVICES,
             $sformatf("%s: a list served %0d times, the window needs %0d", phase, least, MIN_SERVICES));
  endfunction

  // Every list served at least once in (from, till]
  function void check_served(string phase, int lists [$], longint from, longint till);
    int     list_q [$];
    longint cycle_q [$];
    longint first [int];
    departures(lists, from, till, list_q, cycle_q);
    foreach (list_q[n]) if (!first.exists(list_q[n])) first[list_q[n]] = cycle_q[n];
    foreach (lists[i]) begin
      int l = lists[i];
      if (first.exists(l))
        tb_info($sformatf("%s: list %0d first served %0d cycles after cycle %0d", phase, l, first[l] - from, from));
      tb_check(first.exists(l),
               $sformatf("%s: list %0d not served in cycles %0d to %0d", phase, l, from, till));
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// sched3_const_turns: twelve lists of one CONSTANT value made non-empty at once
// -----------------------------------------------------------------------------
// The first flow of every list gets a 64-byte packet in one burst, so that
// more than four lists can wait to enter the PIFO, and then every flow is
// kept four packets deep. This is done twice: with the three classes paused, and
// then on the idle block with the classes running, where decisions are made
// while the lists wait.
//
// Paused, every list has entered by the release, so the turns hold from the
// first departure. Running, the specification gives no order among waiting
// lists of one key, but while no list runs dry a list joins the waiting ones
// only when another enters in its place, and one enters in every slot
// without a decision. At
// 512 bytes or more, decisions come at most one in eight slots once the
// 64-byte packets have left, so the waiting lists drain within a few tens of
// cycles. Every list must be served within SETTLE cycles of the burst. The
// sources take the fill of 132 packets about 4,500 cycles after the burst,
// and until then a list whose packets still wait at a source can run dry
// and lose its place, so the turns are counted from the top-up after which
// every packet sent has been accepted.
//
// Seed 1 runs classes 0 to 2 at PRIO 4 with CONST_VALUE 0x5A5A, flows 100 to
// 135 and the lists activated from list 11 down. Other seeds draw the three
// classes, PRIO, CONST_VALUE, the flows and the activation order.
class agt_test_sched3_const_turns extends agt_test_sched3;
  localparam int SETTLE     = 2000;
  localparam int MEASURE    = 24000;
  localparam int FILL_LIMIT = 20000;

  int unsigned value = 32'h0000_5A5A;

  function new(agt_env env);
    super.new(env);
  endfunction

  function bit all_accepted();
    foreach (flow_ids[i])
      foreach (flow_pkts[flow_ids[i]][k]) if (flow_pkts[flow_ids[i]][k].t_last < 0) return 1'b0;
    return 1'b1;
  endfunction

  // Top-ups every 64 cycles until every packet sent has left its source
  task top_up_until_accepted(output longint filled_at);
    longint start = env.sys.cycle;
    do begin
      foreach (flow_ids[i])
        while (waiting(flow_ids[i]) < DEPTH) void'(send_flow(flow_ids[i], env.rng.range(MIN_LEN, MAX_LEN)));
      env.wait_cycles(64);
    end while (!all_accepted() && env.sys.cycle - start < FILL_LIMIT);
    tb_check(all_accepted(), $sformatf("fill not accepted by the sources %0d cycles after the burst", FILL_LIMIT));
    filled_at = env.sys.cycle;
    tb_info($sformatf("burst while running: fill accepted %0d cycles after the burst", filled_at - start));
  endtask

  task body();
    int                               lists [$];
    agt_sched_pkg::agt_sched_packet_t packets [$];
    agt_sched_pkg::agt_sched_tier     model;
    longint                           paused_at, released, stopped, burst_at, filled_at, stop;
    string                            name = "sched3_const_turns";

    if (env.seed != 1) begin
      draw_group();
      value = 32'(env.rng.next() & 'h7FFF_FFFF);
    end
    tb_info($sformatf("%s, CONST_VALUE 0x%08h", group_text(), value));
    tb_info(flows_text());
    all_lists(lists);

    env.power_on();
    env.sb.no_drop = 1;
    configure('{value, value, value});

    // Burst with the classes paused
    paused_at = env.sys.cycle;
    env.mac.set_pause(group_mask());
    burst();
    fill();
    wait_all_accepted(flow_ids);
    env.wait_cycles(1000);
    released = env.sys.cycle;
    env.mac.set_pause(8'h00);
    keep_backlogged(flow_ids, MIN_LEN, MAX_LEN, DEPTH, MEASURE);
    stopped = env.sys.cycle;
    wait_idle();
    env.wait_cycles(500);

    // Burst with the classes running, turns counted once the fill is in
    burst_at = env.sys.cycle;
    burst();
    top_up_until_accepted(filled_at);
    keep_backlogged(flow_ids, MIN_LEN, MAX_LEN, DEPTH, MEASURE);
    stop = env.sys.cycle;
    env.drain();

    check_delivery(flow_ids);
    check_turns("entered while paused", lists, released, stopped);
    check_served("burst while running", lists, burst_at, burst_at + SETTLE);
    check_turns("burst while running", lists, filled_at, stop);

    // Tier rules, with the pause
    model                 = new();
    model.lists           = NUM_CLASS * env.cfg.tiers;
    model.count_must_wait = 1;
    foreach (classes[i]) model.set_class(classes[i], 1, prio, agt_sched_pkg::RANK_CONSTANT, longint'(value));
    foreach (flow_ids[i]) model.set_flow(flow_ids[i], class_of(list_of[flow_ids[i]]), tier_of(list_of[flow_ids[i]]));
    model.pause(paused_at, group_mask());
    model.pause(released, 8'h00);
    record(flow_ids, packets);
    replay(model, packets);
    tb_check(model.report(name), "tier rules of the scheduling model broken");
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// sched3_const_write: equal keys reached by a CONST_VALUE write under load
// -----------------------------------------------------------------------------
// Class A (the first of the three) holds a CONST_VALUE below the value of
// the other two. All twelve lists are loaded with the classes paused and kept
// four packets deep after the release, so only the four lists of A may be
// served, in turns among themselves. CONST_VALUE of A is then written with
// the value of the other two.
//
// CONST_VALUE is read when a flow is ranked (Interface Specification,
// Section 6.3), so after the write at most one old rank per flow of A, 12 in
// all, and the 20 decisions that may wait for their first beat (Section 6.2)
// can leave ahead of the other classes. The lists of B and C entered the
// PIFO at the load and the lists of A enter again after them, so from the
// first departure of B or C all twelve lists hold one key and take turns.
//
// Seed 1 runs classes 0 (A), 1 and 2 at PRIO 4, values 0x1000 and 0x2000 and
// flows 100 to 135. Other seeds draw the classes, PRIO, the value of B and C
// (1 to 2^31 - 1), the distance of A's value below it (1 to that value) and
// the flows.
class agt_test_sched3_const_write extends agt_test_sched3;
  localparam int BEFORE = 8000;
  localparam int AFTER  = 24000;

  int unsigned early_value = 32'h0000_1000;
  int unsigned late_value  = 32'h0000_2000;

  function new(agt_env env);
    super.new(env);
  endfunction

  task body();
    int     lists [$];
    int     a_lists [$];
    int     other_lists [$];
    int     list_q [$];
    longint cycle_q [$];
    longint released, write_start, write_end, stop, first_other;
    int     others_before, a_between;
    int     allowed = FLOWS_PER_LIST * TIERS_USED + LEAD_BEATS;

    if (env.seed != 1) begin
      draw_group();
      late_value  = 32'(env.rng.range(1, 32'h7FFF_FFFF));
      early_value = late_value - 32'(env.rng.range(1, int'(late_value)));
    end
    tb_info($sformatf("%s, CONST_VALUE 0x%08h for class %0d and 0x%08h for the others", group_text(), early_value,
                      classes[0], late_value));
    tb_info(flows_text());
    all_lists(lists);
    for (int k = 0; k < LISTS; k++)
      if (k < TIERS_USED) a_lists.push_back(k);
      else other_lists.push_back(k);

    env.power_on();
    env.sb.no_drop = 1;
    configure('{early_value, late_value, late_value});

    // Every list listed before the first decision
    env.mac.set_pause(group_mask());
    fill();
    wait_all_accepted(flow_ids);
    env.wait_cycles(1000);
    released = env.sys.cycle;
    env.mac.set_pause(8'h00);
    keep_backlogged(flow_ids, MIN_LEN, MAX_LEN, DEPTH, BEFORE);

    // Class A takes the value of the others
    write_start = env.sys.cycle;
    env.regs.const_value_write(classes[0], late_value);
    write_end = env.sys.cycle;
    keep_backlogged(flow_ids, MIN_LEN, MAX_LEN, DEPTH, AFTER);
    stop = env.sys.cycle;
    env.drain();
    check_delivery(flow_ids);

    // Earlier value first
    departures(other_lists, released, write_end, list_q, cycle_q);
    others_before = list_q.size();
    tb_info($sformatf("before the write: %0d departures of classes %0d and %0d in cycles %0d to %0d", others_before,
                      classes[1], classes[2], released, write_end));
    tb_check(others_before == 0,
             $sformatf("%0d packets of the later CONST_VALUE left while class %0d held the earlier one",
                       others_before, classes[0]));
    check_turns("class A alone", a_lists, released, write_start);

    // Old ranks of A after the write
    departures(other_lists, write_end, stop, list_q, cycle_q);
    first_other = (list_q.size() > 0) ? cycle_q[0] : -1;
    departures(a_lists, write_end, (first_other > 0) ? first_other : stop, list_q, cycle_q);
    a_between = list_q.size();
    tb_info($sformatf("after the write: %0d packets of class %0d before the first of the others at cycle %0d, %0d allowed",
                      a_between, classes[0], first_other, allowed));
    tb_check(first_other > 0 && a_between <= allowed,
             $sformatf("after the write: %0d packets of class %0d before the first of the others (cycle %0d), %0d allowed",
                       a_between, classes[0], first_other, allowed));

    // One key over twelve lists
    if (first_other > 0) check_turns("equal values after the write", lists, first_other - 1, stop);
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// sched3_wait_bound: a list of an earlier key behind a queue of later keys
// -----------------------------------------------------------------------------
// All eight classes run CONSTANT at one priority: B (value 7) with one list,
// C (8) with three, D (10) with a list in every tier, and five later classes
// (12 to 16) with a list in every tier. The MAC takes a beat every cycle and
// every packet is 64 bytes, so once C is released a decision is made in
// every slot. The sources bring in 64-byte packets more slowly than that, so
// C is loaded while paused and released just before the burst. Each list of
// C holds 16 flows, so every decision of C leaves its list with a flow and
// its push-back takes the slot unless a waiting list precedes it. The lists
// of the later classes and then those of D become non-empty in one burst,
// which fills the four and the queue behind them, and B becomes non-empty
// behind them once they are all in. D goes last because the first lists of
// the burst can still enter while the decisions of C start, so the lists
// just ahead of B are of D. C keeps its backlog for more than 1,500 cycles
// after the burst, 1,200 packets of it loaded at the default size and 480
// at the reduced size.
//
// B precedes C and must be chosen within B slots of its wait (Interface
// Specification, Section 6.3). No other list precedes it, so it never meets
// four lists ahead of it, and the rule check bounds its wait from the ports.
// The lists of C share a key with at most three other lists that may
// precede them (B and the other two), so their turns are bounded the same
// way. The other lists wait while C is chosen, and from the needs to enter
// the PIFO and the slots the rule check counts the decisions at which more
// than four lists must have waited, which must not be zero. C must still
// send 1,000 cycles past the bound after B arrives, so that a list held
// beyond it would be seen through the windows of the rule check.
//
// Seed 1 runs class k with value 7, 8, 10, 12, 13, 14, 15 and 16 for k = 0
// to 7 at PRIO 4, flows 100 to 147 for C in tiers 0 to 2, flow 90 for B in
// tier 0, flows from 200 up in class and tier order for D and the later
// classes, and the burst in that order from class 3, D last. Other seeds draw the classes, PRIO, a base
// added to every value (0 to 2^31 - 17, so every value stays below 2^31),
// the flows, the tiers of B and C and the order within each class of the
// burst.
class agt_test_sched3_wait_bound extends agt_test_sched2;
  localparam int C_LISTS       = 3;
  localparam int C_FLOWS       = 16;
  localparam int C_REST        = 10;
  localparam int LATER_PACKETS = 3;
  localparam int B_PACKETS     = 4;
  localparam int LENGTH        = 64;
  localparam int RESERVE       = 64;

  // C must stay backlogged for the bound (two cycles a slot) after B
  // arrives, and for this much more, which covers the activation and
  // decision windows of the rule check (256 and about 30 cycles here)
  localparam int POWER_CYCLES  = 1000;

  // C preload in rounds of every flow of C, and the reserve of C that holds
  // it, at the default and the reduced number of cells
  int          c_preload   = 25;
  int          c_reserve   = 2048;

  // B, C, D and the later classes
  int          classes [NUM_CLASS] = '{0, 1, 2, 3, 4, 5, 6, 7};
  int unsigned offsets [NUM_CLASS] = '{7, 8, 10, 12, 13, 14, 15, 16};
  int unsigned base        = 0;
  int          prio        = 4;
  int          b_tier      = 0;
  int          c_tiers [C_LISTS] = '{0, 1, 2};
  int          b_flow      = 90;
  int          c_flows [$];
  int          burst_flows [$];
  int          burst_order [$];
  int          all_flows [$];
  int          group_of [int];
  int          tier_of [int];

  // Burst flow i is in class place 2 + i / tiers and tier i % tiers
  function new(agt_env env);
    super.new(env);
    if (env.cfg.cells < 4096) begin
      c_preload = 10;
      c_reserve = 512;
    end
    for (int i = 0; i < C_LISTS * C_FLOWS; i++) c_flows.push_back(100 + i);
    for (int g = 2; g < NUM_CLASS; g++)
      for (int t = 0; t < env.cfg.tiers; t++) burst_flows.push_back(200 + env.cfg.tiers * (g - 2) + t);
    for (int g = 3; g <= NUM_CLASS; g++)
      for (int t = 0; t < env.cfg.tiers; t++) burst_order.push_back((g % NUM_CLASS - 2) * env.cfg.tiers + t);
  endfunction

  function void shuffle(ref int values [$]);
    for (int i = values.size() - 1; i > 0; i--) begin
      int other = env.rng.range(0, i);
      int value = values[i];
      values[i]     = values[other];
      values[other] = value;
    end
  endfunction

  // Classes, priority, base value, flows, tiers and burst order from the seed
  function void draw();
    int pool [$];
    int tiers [$];
    int ids [$];
    bit used [int];
    for (int c = 0; c < NUM_CLASS; c++) pool.push_back(c);
    shuffle(pool);
    foreach (classes[i]) classes[i] = pool[i];
    prio = env.rng.range(0, 7);
    base = 32'(env.rng.range(0, 32'h7FFF_FFFF - 16));
    for (int t = 0; t < env.cfg.tiers; t++) tiers.push_back(t);
    shuffle(tiers);
    foreach (c_tiers[i]) c_tiers[i] = tiers[i];
    b_tier = tiers[C_LISTS];
    while (ids.size() < 1 + c_flows.size() + burst_flows.size()) begin
      int f = env.rng.range(4, env.cfg.flows - 1);
      if (used.exists(f)) continue;
      used[f] = 1;
      ids.push_back(f);
    end
    b_flow = ids.pop_front();
    foreach (c_flows[i]) c_flows[i] = ids.pop_front();
    foreach (burst_flows[i]) burst_flows[i] = ids.pop_front();
    burst_order.delete();
    for (int g = 3; g <= NUM_CLASS; g++) begin
      int group [$];
      for (int t = 0; t < env.cfg.tiers; t++) group.push_back((g % NUM_CLASS - 2) * env.cfg.tiers + t);
      shuffle(group);
      burst_order = {burst_order, group};
    end
  endfunction

  task configure();
    foreach (classes[i])
      env.regs.agt_class(.inst(1), .cls(classes[i]), .prio(prio), .rank(CONSTANT),
                         .min_cells((i == 1) ? c_reserve : RESERVE), .const_value(base + offsets[i]));
    all_flows.delete();
    all_flows.push_back(b_flow);
    group_of[b_flow] = 0;
    tier_of[b_flow]  = b_tier;
    foreach (c_flows[i]) begin
      all_flows.push_back(c_flows[i]);
      group_of[c_flows[i]] = 1;
      tier_of[c_flows[i]]  = c_tiers[i % C_LISTS];
    end
    foreach (burst_flows[i]) begin
      all_flows.push_back(burst_flows[i]);
      group_of[burst_flows[i]] = 2 + i / env.cfg.tiers;
      tier_of[burst_flows[i]]  = i % env.cfg.tiers;
    end
    foreach (all_flows[i])
      env.regs.agt_flow(.inst(1), .flow(all_flows[i]), .cls(classes[group_of[all_flows[i]]]),
                        .tier(tier_of[all_flows[i]]));
  endtask

  task send_c(int rounds);
    repeat (rounds) foreach (c_flows[i]) void'(send_flow(c_flows[i], LENGTH));
  endtask

  task body();
    agt_sched_pkg::agt_sched_packet_t packets [$];
    agt_sched_pkg::agt_sched_tier     model;
    agt_pkt                           first [$];
    agt_pkt                           b_first;
    longint                           paused_at, released, burst_at, last_c;
    bit [7:0]                         c_mask;
    int                               needed;
    string                            name = tb_test;
    string                            text;

    if (env.seed != 1) draw();
    text = "classes by value:";
    foreach (classes[i]) text = {text, $sformatf(" %0d (0x%08h)", classes[i], base + offsets[i])};
    tb_info($sformatf("%s at PRIO %0d", text, prio));
    text = "burst order:";
    foreach (burst_order[i]) text = {text, $sformatf(" %0d", burst_flows[burst_order[i]])};
    tb_info($sformatf("flows: B %0d (tier %0d), C %0d to %0d in tiers %0d, %0d and %0d, %s", b_flow, b_tier,
                      c_flows[0], c_flows[c_flows.size() - 1], c_tiers[0], c_tiers[1], c_tiers[2], text));

    env.power_on();
    env.sb.no_drop    = 1;
    env.mac.line_rate = 0;
    configure();

    // C loaded while paused and released, then the burst, then B behind it
    c_mask             = '0;
    c_mask[classes[1]] = 1'b1;
    paused_at          = env.sys.cycle;
    env.mac.set_pause(c_mask);
    send_c(c_preload);
    foreach (c_flows[i]) foreach (flow_pkts[c_flows[i]][k]) wait_accepted(flow_pkts[c_flows[i]][k]);
    env.wait_cycles(100);
    released = env.sys.cycle;
    env.mac.set_pause(8'h00);
    foreach (burst_order[i]) first.push_back(send_flow(burst_flows[burst_order[i]], LENGTH));
    foreach (first[i]) wait_accepted(first[i]);
    burst_at = first[0].t_last;
    b_first = send_flow(b_flow, LENGTH);
    repeat (B_PACKETS - 1) void'(send_flow(b_flow, LENGTH));
    repeat (LATER_PACKETS - 1) foreach (burst_order[i]) void'(send_flow(burst_flows[burst_order[i]], LENGTH));
    send_c(C_REST);
    env.drain();
    check_delivery(all_flows);

    // B against the packets of C sent while it waited
    last_c = 0;
    foreach (c_flows[i])
      foreach (flow_pkts[c_flows[i]][k]) begin
        agt_pkt p = flow_pkts[c_flows[i]][k];
        if (p.fate != FATE_SENT) continue;
        if (p.t_out_first > last_c) last_c = p.t_out_first;
      end
    tb_info($sformatf("C released at cycle %0d, burst from cycle %0d, last packet of C at %0d", released, burst_at,
                      last_c));
    foreach (flow_pkts[b_flow][k]) begin
      agt_pkt b      = flow_pkts[b_flow][k];
      longint from   = (k == 0) ? b.t_last : flow_pkts[b_flow][k - 1].t_out_first;
      int     passed = 0;
      foreach (c_flows[i])
        foreach (flow_pkts[c_flows[i]][n])
          if (flow_pkts[c_flows[i]][n].t_out_first > from && flow_pkts[c_flows[i]][n].t_out_first < b.t_out_first)
            passed++;
      tb_info($sformatf("B packet %0d: arrival %0d, first beat %0d, %0d packets of C since %s", k, b.t_last,
                        b.t_out_first, passed, (k == 0) ? string'("its arrival") : string'("the previous one")));
    end
    needed = POWER_CYCLES + 2 * NUM_CLASS * env.cfg.tiers;
    tb_check(last_c - b_first.t_last > needed,
             $sformatf("C sent its last packet %0d cycles after B arrived, %0d needed to pass the bound",
                       last_c - b_first.t_last, needed));

    // Tier rules with the bound of this size
    model = new();
    model.lists           = NUM_CLASS * env.cfg.tiers;
    model.count_must_wait = 1;
    foreach (classes[i])
      model.set_class(classes[i], 1, prio, agt_sched_pkg::RANK_CONSTANT, longint'(base) + longint'(offsets[i]));
    foreach (all_flows[i]) model.set_flow(all_flows[i], classes[group_of[all_flows[i]]], tier_of[all_flows[i]]);
    model.pause(paused_at, c_mask);
    model.pause(released, 8'h00);
    record(all_flows, packets);
    replay(model, packets);
    tb_check(model.report(name), "tier rules of the scheduling model broken");
    tb_check(model.must_wait_decisions > 0, "no decision at which more than four lists must have waited");
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_sched3_test(string name, agt_env env, output bit found);
  agt_test test;
  found = 1'b1;
  case (name)
    "sched3_const_turns": begin agt_test_sched3_const_turns t = new(env); test = t; end
    "sched3_const_write": begin agt_test_sched3_const_write t = new(env); test = t; end
    "sched3_wait_bound",
    "sched3_wait_bound_reduced": begin agt_test_sched3_wait_bound t = new(env); test = t; end
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test.body();
endtask
