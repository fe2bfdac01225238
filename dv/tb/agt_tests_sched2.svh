// =============================================================================
// agt_tests_sched2.svh : scheduling configuration changes under load
// =============================================================================

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
// Every flow sends from source flow % 4, so its packets are merged in the
// order they were sent and the scoreboard checks its order exactly.
class agt_test_sched2 extends agt_test;
  localparam int LEAD_BEATS = agt_sched_pkg::BUDGET_BEATS;
  localparam int OVERHEAD   = agt_sched_pkg::FRAME_OVERHEAD;

  agt_pkt flow_pkts [int][$];
  int     first_waiting [int];

  function new(agt_env env);
    super.new(env);
  endfunction

  function agt_pkt send_flow(int flow, int len);
    agt_pkt p;
    p = env.send(flow % NUM_SRC, flow, env.cfg.flow_cls[flow], len, 0);
    if (!first_waiting.exists(flow)) first_waiting[flow] = 0;
    flow_pkts[flow].push_back(p);
    return p;
  endfunction

  // Packets of the flow not yet sent, at the source or in the block
  function int waiting(int flow);
    if (!first_waiting.exists(flow)) return 0;
    while (first_waiting[flow] < flow_pkts[flow].size() &&
           flow_pkts[flow][first_waiting[flow]].fate != FATE_PENDING)
      first_waiting[flow]++;
    return flow_pkts[flow].size() - first_waiting[flow];
  endfunction

  // Every flow topped up to depth packets every 64 cycles, lengths lo to hi
  task keep_backlogged(int flows [$], int lo, int hi, int depth, int cycles);
    for (int waited = 0; waited < cycles; waited += 64) begin
      foreach (flows[i])
        while (waiting(flows[i]) < depth) void'(send_flow(flows[i], env.rng.range(lo, hi)));
      env.wait_cycles(64);
    end
  endtask

  task wait_all_accepted(int flows [$]);
    foreach (flows[i])
      foreach (flow_pkts[flows[i]][k]) wait_accepted(flow_pkts[flows[i]][k]);
  endtask

  // ---------------------------------------------------------------------------
  // Checks on the record
  // ---------------------------------------------------------------------------
  // Every packet sent once, in the order of its flow. A second copy of a
  // packet is already an error of the scoreboard.
  function void check_delivery(int flows [$]);
    foreach (flows[i]) begin
      int     f        = flows[i];
      int     sent     = 0;
      int     reversed = 0;
      longint previous = -1;
      foreach (flow_pkts[f][k]) begin
        agt_pkt p = flow_pkts[f][k];
        if (p.fate != FATE_SENT) continue;
        sent++;
        if (p.t_out_first <= previous) reversed++;
        previous = p.t_out_first;
      end
      tb_check(sent == flow_pkts[f].size() && reversed == 0,
               $sformatf("flow %0d: %0d of %0d packets sent, %0d out of flow order", f, sent,
                         flow_pkts[f].size(), reversed));
    end
  endfunction

  // Packets of the flows in the form of the scheduling models
  function void record(int flows [$], ref agt_sched_pkg::agt_sched_packet_t packets [$]);
    agt_sched_pkg::agt_sched_packet_t entry;
    packets.delete();
    foreach (flows[i])
      foreach (flow_pkts[flows[i]][k]) begin
        agt_pkt p = flow_pkts[flows[i]][k];
        bit     sent = p.fate == FATE_SENT;
        entry.id         = p.uid;
        entry.flow       = p.flow;
        entry.cls        = p.cls;
        entry.length     = p.len;
        entry.arrival    = p.t_last;
        entry.first_beat = sent ? p.t_out_first : -1;
        entry.last_beat  = sent ? p.t_out_last : -1;
        packets.push_back(entry);
      end
  endfunction

  // Arrivals and first beats in cycle order into the rule check, a first
  // beat ahead of an arrival of the same cycle
  function void replay(agt_sched_pkg::agt_sched_tier model, agt_sched_pkg::agt_sched_packet_t packets [$]);
    longint key_q [$];
    int     event_q [$];
    int     sorted [$];
    int     index;
    foreach (packets[i]) begin
      if (packets[i].first_beat < 0) continue;
      key_q.push_back(packets[i].arrival * 2 + 1);
      event_q.push_back(i);
      key_q.push_back(packets[i].first_beat * 2);
      event_q.push_back(-1 - i);
    end
    agt_sched_pkg::agt_sched_sort_index(key_q, sorted);
    foreach (sorted[n]) begin
      index = event_q[sorted[n]];
      if (index >= 0) model.arrive(packets[index]);
      else model.depart(packets[-1 - index].id, packets[-1 - index].first_beat);
    end
  endfunction

  // Wire bytes (length + 20) of a class whose last beat falls in (from, till]
  function longint class_wire_bytes(int flows [$], int cls, longint from, longint till);
    longint bytes = 0;
    foreach (flows[i])
      foreach (flow_pkts[flows[i]][k]) begin
        agt_pkt p = flow_pkts[flows[i]][k];
        if (p.cls == cls && p.fate == FATE_SENT && p.t_out_last > from && p.t_out_last <= till)
          bytes += p.len + OVERHEAD;
      end
    return bytes;
  endfunction
endclass

// -----------------------------------------------------------------------------
// sched2_weight_change: a flow's weight rewritten while its packets wait
// -----------------------------------------------------------------------------
// Class 0 ranks by finish tag. Flows A1 to A3 and B are loaded into one list
// (inverse weight 64) while the class is paused, so all four start at tag 0
// and the list serves them in turn, three A packets between two of B. With
// B's packets queued, FLOW_CFG moves B to a tier of its own in the same class
// (inverse weight 16), which keeps its F_prev, and later the INV_WEIGHT of
// that tier is rewritten to 128. Every flow is topped up to eight packets
// every 64 cycles, so all four stay backlogged.
//
// All packets have one length, so a flow's share of the packets equals its
// share of the bytes: 1/4 each, then 4/7 for B, then 1/7 for B and 2/7 for
// each A. After the last rewrite the three A flows keep equal tags, and each
// tag of B computed after the write lies 128 x L above the one before, so
// exactly six A packets leave between two packets of B whatever the tie
// order of the two lists.
//
// Seed 1 runs flows 40 to 42 as A and 43 as B, tiers 0 and 1 and 1,024-byte
// packets. Other seeds draw the four flows on four different sources, the two
// tiers and one length of 1,024 to 1,518 bytes. Once the lead is full each
// decision takes the count past it again, so decisions come a packet time (33
// cycles or more) apart, and B, alone in its list, is listed again before the
// next one after the 17 to 19 cycles of its continuation (Agouti-TM
// Scheduling Verification, Section "Fairness").
class agt_test_sched2_weight_change extends agt_test_sched2;
  localparam int DEPTH       = 8;
  localparam int SETTLE      = 2000;
  localparam int MEASURE     = 16000;
  localparam int LIST_INV    = 64;
  localparam int MOVED_INV   = 16;
  localparam int REWRITE_INV = 128;

  // B departures after a write that can carry a tag of the old weight: three
  // decided packets not yet started (the lead and two more) and B's listed
  // head, with one to spare
  localparam int OLD_TAGS    = 5;

  int a_flows [$] = '{40, 41, 42};
  int b_flow      = 43;
  int list_tier   = 0;
  int own_tier    = 1;
  int length      = 1024;

  function new(agt_env env);
    super.new(env);
  endfunction

  // Four flows on four sources, two distinct tiers
  function void draw();
    int sources [$] = '{0, 1, 2, 3};
    for (int i = 3; i > 0; i--) begin
      int other = env.rng.range(0, i);
      int value = sources[i];
      sources[i]     = sources[other];
      sources[other] = value;
    end
    foreach (a_flows[i]) a_flows[i] = 4 * env.rng.range(10, 2000) + sources[i];
    b_flow    = 4 * env.rng.range(10, 2000) + sources[3];
    list_tier = env.rng.range(0, env.cfg.tiers - 1);
    own_tier  = env.rng.range(0, env.cfg.tiers - 2);
    if (own_tier >= list_tier) own_tier++;
    length    = env.rng.range(1024, 1518);
  endfunction

  // Packets of each flow whose last beat falls in (from, till], against its
  // weighted share. Every packet is to leave within 588 cycles (1.47 us) of
  // exact WFQ, so each end of the window may move a flow's count by its share
  // of 588 cycles of the line, and by one packet per flow for the distance
  // between exact WFQ and the fluid share. The 0.1% of the packets that the
  // target leaves free may move one count each.
  function void check_shares(string phase, int flows [$], real weights [$], longint from, longint till);
    int  counts [$];
    int  total = 0;
    real weight_sum = 0.0;
    real per_window = real'(agt_sched_pkg::FAIRNESS_CYCLES) * agt_sched_pkg::LINE_BYTES /
                      real'(length + OVERHEAD);
    foreach (flows[i]) begin
      int n = 0;
      foreach (flow_pkts[flows[i]][k]) begin
        agt_pkt p = flow_pkts[flows[i]][k];
        if (p.fate == FATE_SENT && p.t_out_last > from && p.t_out_last <= till) n++;
      end
      counts.push_back(n);
      total      += n;
      weight_sum += weights[i];
    end
    foreach (flows[i]) begin
      real share   = weights[i] / weight_sum;
      real want    = share * real'(total);
      int  allowed = 2 * (int'($ceil(share * per_window)) + flows.size()) + int'($ceil(0.001 * real'(total)));
      tb_info($sformatf("%s: flow %0d sent %0d of %0d packets in cycles %0d to %0d, share %0.4f expects %0.1f, %0d allowed",
                        phase, flows[i], counts[i], total, from, till, share, want, allowed));
      tb_check(total > 0 && real'(counts[i]) >= want - real'(allowed) && real'(counts[i]) <= want + real'(allowed),
               $sformatf("%s: flow %0d sent %0d of %0d packets, weighted share %0.1f within %0d", phase,
                         flows[i], counts[i], total, want, allowed));
    end
  endfunction

  // A packets between consecutive departures of B with first beats in
  // (from, till], from the departure after the skipped ones on
  function void check_gaps(string phase, longint from, longint till, int skip, int expected);
    longint key_q [$];
    bit     is_b [$];
    int     sorted [$];
    int     b_seen = 0;
    int     a_since = 0;
    int     judged = 0;
    int     wrong = 0;
    int     worst = expected;
    int     flows [$];
    flows = a_flows;
    flows.push_back(b_flow);
    foreach (flows[i])
      foreach (flow_pkts[flows[i]][k]) begin
        agt_pkt p = flow_pkts[flows[i]][k];
        if (p.fate != FATE_SENT || p.t_out_first <= from || p.t_out_first > till) continue;
        key_q.push_back(p.t_out_first);
        is_b.push_back(p.flow == b_flow);
      end
    agt_sched_pkg::agt_sched_sort_index(key_q, sorted);
    foreach (sorted[n]) begin
      if (!is_b[sorted[n]]) begin
        a_since++;
        continue;
      end
      b_seen++;
      if (b_seen > skip && b_seen > 1) begin
        judged++;
        if (a_since != expected) begin
          wrong++;
          if (wrong <= 5)
            tb_info($sformatf("%s: %0d A packets before B's departure at cycle %0d, %0d expected", phase,
                              a_since, key_q[sorted[n]], expected));
          if ((a_since > expected ? a_since - expected : expected - a_since) >
              (worst > expected ? worst - expected : expected - worst))
            worst = a_since;
        end
      end
      a_since = 0;
    end
    tb_info($sformatf("%s: %0d of %0d gaps between packets of B hold %0d A packets (cycles %0d to %0d, first %0d departures of B skipped)",
                      phase, judged - wrong, judged, expected, from, till, skip));
    tb_check(judged >= 20 && wrong == 0,
             $sformatf("%s: %0d of %0d gaps between packets of B differ from %0d A packets (one holds %0d)", phase,
                       wrong, judged, expected, worst));
  endfunction

  task body();
    int     flows [$];
    real    equal [$];
    real    moved [$];
    real    rewritten [$];
    longint released, move_start, move_end, rewrite_end, stop;

    if (env.seed != 1) draw();
    flows = a_flows;
    flows.push_back(b_flow);
    equal     = '{1.0, 1.0, 1.0, 1.0};
    moved     = '{1.0, 1.0, 1.0, real'(LIST_INV) / real'(MOVED_INV)};
    rewritten = '{1.0, 1.0, 1.0, real'(LIST_INV) / real'(REWRITE_INV)};
    tb_info($sformatf("A flows %0d, %0d and %0d in tier %0d, B flow %0d moved to tier %0d, %0d bytes",
                      a_flows[0], a_flows[1], a_flows[2], list_tier, b_flow, own_tier, length));

    env.power_on();
    env.sb.no_drop = 1;
    env.regs.agt_class(.inst(1), .cls(0), .prio(0), .rank(FINISH_TAG), .min_cells(512), .alpha_shift(1));
    env.regs.agt_tier(.inst(1), .cls(0), .tier(list_tier), .inv_weight(LIST_INV));
    env.regs.agt_tier(.inst(1), .cls(0), .tier(own_tier), .inv_weight(MOVED_INV));
    foreach (flows[i]) env.regs.agt_flow(.inst(1), .flow(flows[i]), .cls(0), .tier(list_tier));

    // Backlog from tag 0
    env.mac.set_pause(8'h01);
    foreach (flows[i]) repeat (DEPTH) void'(send_flow(flows[i], length));
    wait_all_accepted(flows);
    env.wait_cycles(200);
    released = env.sys.cycle;
    env.mac.set_pause(8'h00);
    keep_backlogged(flows, length, length, DEPTH, SETTLE + MEASURE);

    // B to its own tier, keeping its class
    move_start = env.sys.cycle;
    env.regs.agt_flow(.inst(1), .flow(b_flow), .cls(0), .tier(own_tier));
    move_end = env.sys.cycle;
    keep_backlogged(flows, length, length, DEPTH, SETTLE + MEASURE);

    // B's tier weight rewritten
    env.regs.agt_tier(.inst(1), .cls(0), .tier(own_tier), .inv_weight(REWRITE_INV));
    rewrite_end = env.sys.cycle;
    keep_backlogged(flows, length, length, DEPTH, SETTLE + MEASURE);
    stop = env.sys.cycle;
    env.drain();

    check_delivery(flows);
    check_shares("one list", flows, equal, released + SETTLE, released + SETTLE + MEASURE);
    check_shares("B in its own tier", flows, moved, move_end + SETTLE, move_end + SETTLE + MEASURE);
    check_shares("B's weight rewritten", flows, rewritten, rewrite_end + SETTLE, rewrite_end + SETTLE + MEASURE);
    check_gaps("one list", released, move_start, 1, 3);
    check_gaps("B's weight rewritten", rewrite_end, stop, OLD_TAGS, 3 * REWRITE_INV / LIST_INV);
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// sched2_shaper_change: class shaper rates rewritten under backlog
// -----------------------------------------------------------------------------
// Three lossy classes are kept backlogged with 64 to 1,518 bytes: class 2
// (PRIO 6) with a maximum rate, class 0 (PRIO 4) without a shaper and class 1
// (PRIO 1) with a minimum rate. Class 2 is served at its maximum, class 1 is
// chosen only while it is under its minimum, and class 0 takes the rest of
// the line. MAX_RATE of class 2 and MIN_RATE of class 1 are rewritten twice,
// each rate going up once and down once. Class 0 has 16 flows in its list,
// more than the block pops in the 17 to 19 cycles that a continuation takes
// (Agouti-TM Scheduling Verification, Section "Fairness"), so the list always
// holds a flow and class 1 never wins a choice beyond its minimum.
//
// A bucket gains rate x T in T cycles and holds between a few frames below
// zero and its burst at either end, so the bytes chosen differ from rate x T
// by at most the burst and those frames. A maximum bucket goes below zero by
// one frame at most. A minimum bucket is allowed three, because a charge
// reaches its under flag two slots after the choice (agt_pace datasheet,
// Section "Shapers"). The chosen work reaches the wire behind at most the
// frame in flight, the lead of 20 beats and two frames, which moves the
// bytes counted by their last beat at each end of a window. Both windows
// after a write are checked, the one in which the new rate settles and the
// measured one, and the line must be full in every measured window. The
// first settling window is left out, because the classes are not yet
// backlogged at its start.
//
// The MTU is set to the largest packet. A class whose maximum bucket holds
// less than the MTU plus 20 bytes is chosen at most once in two slots, and
// with the reset MTU of 9,216 a burst of 4,096 never leaves that state, which
// kept class 2 near 46 Gb/s at a maximum of 50. With an MTU of 1,518 the
// hold applies only below 1,538 bytes, and the longest gap between decision
// slots, the lead and two frames, gains about 2,200 bytes at 50 Gb/s, less
// than the 2,558 bytes above 1,538, so the bucket never reaches its burst.
//
// Seed 1 runs flows 300 to 331 and the maximum rates 30, 50 and 20 Gb/s
// against the minimum rates 20, 10 and 30 Gb/s. Other seeds draw the flows
// and each rate from 10 to 50 Gb/s (maximum) or 10 to 30 Gb/s (minimum), in
// steps of 10 and different from the rate before it.
class agt_test_sched2_shaper_change extends agt_test_sched2;
  localparam int SHAPED      = 2;
  localparam int FILLER      = 0;
  localparam int MINIMUM     = 1;
  localparam int SHAPED_FLOWS  = 8;
  localparam int FILLER_FLOWS  = 16;
  localparam int MINIMUM_FLOWS = 8;
  localparam int DEPTH       = 4;
  localparam int SETTLE      = 4000;
  localparam int MEASURE     = 40000;
  localparam int BURST       = 4096;
  localparam int MIN_LEN     = 64;
  localparam int MAX_LEN     = 1518;
  localparam int PHASES      = 3;

  int max_gbps [PHASES] = '{30, 50, 20};
  int min_gbps [PHASES] = '{20, 10, 30};
  int first_flow        = 300;
  int next_flow;
  int flows [$];

  function new(agt_env env);
    super.new(env);
  endfunction

  function void draw();
    first_flow = 4 * env.rng.range(10, 3000);
    for (int phase = 0; phase < PHASES; phase++) begin
      do max_gbps[phase] = 10 * env.rng.range(1, 5);
      while (phase > 0 && max_gbps[phase] == max_gbps[phase - 1]);
      do min_gbps[phase] = 10 * env.rng.range(1, 3);
      while (phase > 0 && min_gbps[phase] == min_gbps[phase - 1]);
    end
  endfunction

  function void check_rate(string what, int cls, int rate, int below_zero, longint from, longint till);
    longint frame   = MAX_LEN + OVERHEAD;
    longint allowed = BURST + below_zero * frame + 2 * (LEAD_BEATS * BEAT_BYTES + 3 * frame);
    real    want    = real'(rate) / 4096.0 * real'(till - from);
    longint got     = class_wire_bytes(flows, cls, from, till);
    tb_info($sformatf("%s: class %0d sent %0d bytes (%0.2f Gb/s) in cycles %0d to %0d, %0.0f expected, %0d allowed",
                      what, cls, got, real'(got) * 3.2 / real'(till - from), from, till, want, allowed));
    tb_check(real'(got) >= want - real'(allowed) && real'(got) <= want + real'(allowed),
             $sformatf("%s: class %0d sent %0d bytes in cycles %0d to %0d, shaped to %0.0f within %0d", what, cls,
                       got, from, till, want, allowed));
  endfunction

  task add_flows(int cls, int count);
    for (int i = 0; i < count; i++) begin
      env.regs.agt_flow(.inst(1), .flow(next_flow), .cls(cls), .tier(0));
      flows.push_back(next_flow);
      next_flow++;
    end
  endtask

  task body();
    agt_sched_pkg::agt_sched_packet_t   packets [$];
    agt_sched_pkg::agt_sched_throughput meter;
    longint                             start [PHASES];
    string                              what;

    if (env.seed != 1) draw();
    tb_info($sformatf("flows %0d to %0d, class %0d maximum %0d, %0d and %0d Gb/s, class %0d minimum %0d, %0d and %0d Gb/s",
                      first_flow, first_flow + SHAPED_FLOWS + FILLER_FLOWS + MINIMUM_FLOWS - 1, SHAPED,
                      max_gbps[0], max_gbps[1], max_gbps[2], MINIMUM, min_gbps[0], min_gbps[1], min_gbps[2]));

    env.power_on();
    env.sb.no_drop = 1;
    env.regs.set_mtu(MAX_LEN);
    env.regs.agt_class(.inst(1), .cls(SHAPED), .prio(6), .rank(START_TAG), .min_cells(256), .alpha_shift(1),
                       .max_gbps(real'(max_gbps[0])), .max_burst(BURST));
    env.regs.agt_class(.inst(1), .cls(FILLER), .prio(4), .rank(START_TAG), .min_cells(256), .alpha_shift(1));
    env.regs.agt_class(.inst(1), .cls(MINIMUM), .prio(1), .rank(START_TAG), .min_cells(256), .alpha_shift(1),
                       .min_gbps(real'(min_gbps[0])), .min_burst(BURST));
    next_flow = first_flow;
    add_flows(SHAPED, SHAPED_FLOWS);
    add_flows(FILLER, FILLER_FLOWS);
    add_flows(MINIMUM, MINIMUM_FLOWS);

    // Rates rewritten while every class is backlogged
    for (int phase = 0; phase < PHASES; phase++) begin
      if (phase > 0) begin
        env.regs.write(CLASS_BASE + BLOCK_STRIDE * SHAPED + CLS_MAX_RATE, gbps_to_rate(real'(max_gbps[phase])));
        env.regs.write(CLASS_BASE + BLOCK_STRIDE * MINIMUM + CLS_MIN_RATE, gbps_to_rate(real'(min_gbps[phase])));
      end
      start[phase] = env.sys.cycle;
      keep_backlogged(flows, MIN_LEN, MAX_LEN, DEPTH, SETTLE + MEASURE);
    end
    env.drain();
    check_delivery(flows);

    record(flows, packets);
    meter = new();
    foreach (packets[i]) if (packets[i].last_beat >= 0) meter.add(packets[i].length, packets[i].last_beat);
    for (int phase = 0; phase < PHASES; phase++) begin
      what = (phase == 0) ? "first rates" : $sformatf("rates of write %0d", phase);
      if (phase > 0) begin
        check_rate({what, ", settling"}, SHAPED, gbps_to_rate(real'(max_gbps[phase])), 1,
                   start[phase], start[phase] + SETTLE);
        check_rate({what, ", settling"}, MINIMUM, gbps_to_rate(real'(min_gbps[phase])), 3,
                   start[phase], start[phase] + SETTLE);
      end
      check_rate(what, SHAPED, gbps_to_rate(real'(max_gbps[phase])), 1, start[phase] + SETTLE,
                 start[phase] + SETTLE + MEASURE);
      check_rate(what, MINIMUM, gbps_to_rate(real'(min_gbps[phase])), 3, start[phase] + SETTLE,
                 start[phase] + SETTLE + MEASURE);
      tb_check(meter.report({"sched2_shaper_change ", what}, start[phase] + SETTLE, start[phase] + SETTLE + MEASURE),
               $sformatf("%s: line not filled by the three backlogged classes", what));
    end
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// sched2_pace_pause: paced flows of a class paused at the MAC and released
// -----------------------------------------------------------------------------
// Class 1 (PRIO 5, RANK PACING) holds eight flows paced at 2 Gb/s with 64 to
// 1,518 bytes, offered 10% above their pace. Class 0 (PRIO 1, START_TAG)
// holds 16 unpaced flows of simple IMIX that carry 55% of the line, so the
// port stays below saturation. After the warm-up class 1 is paused through
// i_mac_pause and released, while both classes keep arriving.
//
// After the pause class 1 may start at most the lead of 20 beats and two
// packets beyond the frame in flight. That work was decided before the
// pause and leaves back to back, in 190 cycles at 1,518 bytes, so no packet
// of class 1 may start from 512 cycles after the pause to its release. The
// packets that fell due during the pause leave once it ends, as fast as the
// line allows, and pacing holds again for the packets due from 3,000 cycles
// after the release, which is longer than the overdue packets take. No paced
// packet may leave more than 256 cycles before its due cycle at any time.
//
// Seed 1 runs paced flows 700 to 707, unpaced flows 800 to 815 and a pause of
// 8,000 cycles. Other seeds draw the first flow of each group and a pause of
// 4,000 to 10,000 cycles.
class agt_test_sched2_pace_pause extends agt_test_sched2;
  localparam int  PACED         = 1;
  localparam int  UNPACED       = 0;
  localparam int  PACED_FLOWS   = 8;
  localparam int  UNPACED_FLOWS = 16;
  localparam int  WARMUP        = 2000;
  localparam int  BEFORE        = 14000;
  localparam int  AFTER         = 22000;
  localparam int  SETTLE        = 3000;
  localparam int  REACTION      = 512;
  localparam int  RESUME        = 1200;
  localparam int  MIN_LEN       = 64;
  localparam int  MAX_LEN       = 1518;
  localparam real PACE_MBPS     = 2000.0;
  localparam real EXCESS        = 1.1;
  localparam real UNPACED_LOAD  = 0.55;

  int paused_cycles = 8000;
  int first_paced   = 700;
  int first_unpaced = 800;
  int paced [$];
  int unpaced [$];

  // Offered load carried from one part of the run to the next
  real paced_credit   = 0.0;
  real unpaced_credit = 0.0;
  int  paced_len;
  int  unpaced_len;

  function new(agt_env env);
    super.new(env);
  endfunction

  function void draw();
    first_paced   = 4 * env.rng.range(10, 1500);
    first_unpaced = 4 * env.rng.range(1510, 3000);
    paused_cycles = env.rng.range(4000, 10000);
  endfunction

  function int imix_length();
    int pick = env.rng.range(0, 11);
    return (pick < 7) ? 64 : (pick < 11) ? 576 : 1518;
  endfunction

  // Both classes offered at their rates for the given cycles
  task offer(int cycles);
    real imix          = (7.0 * 64.0 + 4.0 * 576.0 + 1518.0) / 12.0;
    real paced_bytes   = EXCESS * real'(PACED_FLOWS) * 4096.0 / real'(mbps_to_interval(PACE_MBPS));
    real unpaced_bytes = UNPACED_LOAD * agt_sched_pkg::LINE_BYTES * imix / (imix + real'(OVERHEAD));
    repeat (cycles) begin
      paced_credit   += paced_bytes;
      unpaced_credit += unpaced_bytes;
      while (paced_credit >= real'(paced_len)) begin
        void'(send_flow(paced[env.rng.range(0, paced.size() - 1)], paced_len));
        paced_credit -= real'(paced_len);
        paced_len     = env.rng.range(MIN_LEN, MAX_LEN);
      end
      while (unpaced_credit >= real'(unpaced_len)) begin
        void'(send_flow(unpaced[env.rng.range(0, unpaced.size() - 1)], unpaced_len));
        unpaced_credit -= real'(unpaced_len);
        unpaced_len     = imix_length();
      end
      env.wait_cycles(1);
    end
  endtask

  task body();
    int                               flows [$];
    int                               intervals [int];
    agt_sched_pkg::agt_sched_packet_t packets [$];
    agt_sched_pkg::agt_sched_pacing   before_meter, after_meter, all_meter;
    agt_sched_pkg::agt_sched_tier     model;
    longint                           start, pause_at, release_at, stop, resumed;
    int                               beats_after, largest, next_largest, late_starts, unpaced_during;
    string                            name = "sched2_pace_pause";

    if (env.seed != 1) draw();
    tb_info($sformatf("paced flows %0d to %0d, unpaced flows %0d to %0d, pause of %0d cycles", first_paced,
                      first_paced + PACED_FLOWS - 1, first_unpaced, first_unpaced + UNPACED_FLOWS - 1,
                      paused_cycles));

    env.power_on();
    env.sb.no_drop = 1;
    model = new();
    env.regs.agt_class(.inst(1), .cls(PACED), .prio(5), .rank(PACING), .min_cells(256), .alpha_shift(1));
    env.regs.agt_class(.inst(1), .cls(UNPACED), .prio(1), .rank(START_TAG), .min_cells(256), .alpha_shift(1));
    model.set_class(PACED, 1, 5, agt_sched_pkg::RANK_PACING);
    model.set_class(UNPACED, 1, 1, agt_sched_pkg::RANK_START_TAG);
    for (int i = 0; i < PACED_FLOWS; i++) begin
      int f = first_paced + i;
      env.regs.agt_flow(.inst(1), .flow(f), .cls(PACED), .tier(0), .pace_mbps(PACE_MBPS));
      model.set_flow(f, PACED, 0, mbps_to_interval(PACE_MBPS));
      intervals[f] = mbps_to_interval(PACE_MBPS);
      paced.push_back(f);
      flows.push_back(f);
    end
    for (int i = 0; i < UNPACED_FLOWS; i++) begin
      int f = first_unpaced + i;
      env.regs.agt_flow(.inst(1), .flow(f), .cls(UNPACED), .tier(i % 4));
      model.set_flow(f, UNPACED, i % 4);
      unpaced.push_back(f);
      flows.push_back(f);
    end

    // Load, pause, release
    paced_len   = env.rng.range(MIN_LEN, MAX_LEN);
    unpaced_len = imix_length();
    start = env.sys.cycle;
    offer(BEFORE);
    pause_at = env.sys.cycle;
    env.mac.set_pause(8'h01 << PACED);
    model.pause(pause_at, 8'h01 << PACED);
    offer(paused_cycles);
    release_at = env.sys.cycle;
    env.mac.set_pause(8'h00);
    model.pause(release_at, 8'h00);
    offer(AFTER);
    stop = env.sys.cycle;
    env.drain();
    check_delivery(flows);

    // What class 1 started while paused
    beats_after    = 0;
    largest        = 0;
    next_largest   = 0;
    late_starts    = 0;
    unpaced_during = 0;
    resumed        = -1;
    foreach (flows[i])
      foreach (flow_pkts[flows[i]][k]) begin
        agt_pkt p = flow_pkts[flows[i]][k];
        if (p.fate != FATE_SENT) continue;
        if (p.cls == UNPACED) begin
          if (p.t_out_first > pause_at && p.t_out_first <= release_at) unpaced_during++;
          continue;
        end
        if (p.t_out_first > pause_at && p.t_out_first <= release_at) begin
          beats_after += beats_of(p.len);
          if (beats_of(p.len) > largest) begin
            next_largest = largest;
            largest      = beats_of(p.len);
          end else if (beats_of(p.len) > next_largest) next_largest = beats_of(p.len);
          if (p.t_out_first > pause_at + REACTION) late_starts++;
        end
        if (p.t_out_first > release_at && (resumed < 0 || p.t_out_first < resumed)) resumed = p.t_out_first;
      end
    tb_info($sformatf("paused class: %0d beats started after the pause, less the two largest packets %0d, lead %0d; %0d packets started more than %0d cycles after it",
                      beats_after, beats_after - largest - next_largest, LEAD_BEATS, late_starts, REACTION));
    tb_check(beats_after - largest - next_largest <= LEAD_BEATS,
             $sformatf("paused class started %0d beats after the pause, more than the lead of %0d and two packets",
                       beats_after, LEAD_BEATS));
    tb_check(late_starts == 0,
             $sformatf("%0d packets of the paused class started from %0d cycles after the pause to its release",
                       late_starts, REACTION));
    tb_check(unpaced_during > 0, "class 0 stopped while class 1 was paused");
    tb_info($sformatf("paused class resumed %0d cycles after the release, %0d allowed", resumed - release_at, RESUME));
    tb_check(resumed > release_at && resumed - release_at <= RESUME,
             $sformatf("paused class resumed %0d cycles after the release, %0d allowed", resumed - release_at, RESUME));

    // Pacing before the pause, after the release, and never early
    record(flows, packets);
    before_meter = new();
    after_meter  = new();
    all_meter    = new();
    before_meter.add_record(packets, intervals, start + WARMUP, pause_at - REACTION);
    after_meter.add_record(packets, intervals, release_at + SETTLE, stop);
    all_meter.add_record(packets, intervals);
    tb_check(before_meter.report({name, " before"}), "pacing target missed before the pause");
    tb_check(after_meter.report({name, " after"}), "pacing target missed after the release");
    tb_check(all_meter.report_early({name, " all"}), "a paced packet left more than 256 cycles early");

    // Tier rules, with the pause
    replay(model, packets);
    tb_check(model.report(name), "tier rules of the scheduling model broken");
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_sched2_test(string name, agt_env env, output bit found);
  agt_test test;
  found = 1'b1;
  case (name)
    "sched2_weight_change": begin agt_test_sched2_weight_change t = new(env); test = t; end
    "sched2_shaper_change": begin agt_test_sched2_shaper_change t = new(env); test = t; end
    "sched2_pace_pause":    begin agt_test_sched2_pace_pause    t = new(env); test = t; end
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test.body();
endtask
