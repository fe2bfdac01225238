// =============================================================================
// agt_tests_spread.svh : FINISH_TAG values at the INV_WEIGHT limit
// =============================================================================

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
// Class 2 ranks by finish tag at PRIO 3 with an MTU of 16,383 bytes. A write
// of INV_WEIGHT with any of bits 15:13 set must end in PSLVERR and leave the
// tier as it was (Agouti-TM Interface Specification, Section 6.3).
//
// The rule check models the limit of 3 x 2^27 on start tags and the window
// on the PIFO entry. Without flushes neither changes a tag here, because a
// start tag then leads V by less than (2 x MTU + 1,280) x INV_WEIGHT, and V
// passes no waiting tag by 2^30.
class agt_test_tag_range extends agt_test_sched2;
  localparam int TAG_CLASS = 2;
  localparam int TAG_PRIO  = 3;
  localparam int MTU_MAX   = 16383;
  localparam int MTU_CELLS = (MTU_MAX + CELL_BYTES - 1) / CELL_BYTES;

  agt_sched_pkg::agt_sched_tier model;

  function new(agt_env env);
    super.new(env);
    model = new();
  endfunction

  task refuse_weight(int tier, int value);
    tb_check(env.cfg.inv_weight_refused(value),
             $sformatf("stimulus: INV_WEIGHT 0x%04h is not one the specification refuses", value));
    env.regs.agt_tier(.inst(1), .cls(TAG_CLASS), .tier(tier), .inv_weight(value));
    env.regs.check_tier(TAG_CLASS, tier, $sformatf("after a write of 0x%04h", value));
  endtask

  task accept_weight(int tier, int value);
    env.regs.agt_tier(.inst(1), .cls(TAG_CLASS), .tier(tier), .inv_weight(value));
    env.regs.check_tier(TAG_CLASS, tier, $sformatf("after a write of %0d", value));
    model.set_tier(TAG_CLASS, tier, value);
  endtask

  task add_flow(int flow, int cls, int tier);
    env.regs.agt_flow(.inst(1), .flow(flow), .cls(cls), .tier(tier));
    model.set_flow(flow, cls, tier);
  endtask

  task set_pause(bit paused);
    logic [7:0] mask = paused ? (8'h01 << TAG_CLASS) : 8'h00;
    env.mac.set_pause(mask);
    model.pause(env.sys.cycle, mask);
  endtask

  // Replay of the record through the rule check, which must find no fault
  task check_rules(string name, int flows [$]);
    agt_sched_pkg::agt_sched_packet_t packets [$];
    record(flows, packets);
    replay(model, packets);
    void'(model.report(name));
    tb_info($sformatf("rule check: %0d decisions, %0d judged on rank, %0d on the waiting rule, lead_max %0d cycles",
                      model.decisions, model.judged, model.judged_wait, model.lead_max));
    tb_check(model.decisions > 0 && model.errors == 0,
             $sformatf("tier rules: %0d violations in %0d decisions", model.errors, model.decisions));
  endtask
endclass

// -----------------------------------------------------------------------------
// sched_tag_spread: one-byte packets against a backlog at the largest weights
// -----------------------------------------------------------------------------
// Writes of 0xFFFF to tier 0 and of 0xC000 to tier 1 are refused. The tiers
// then take 8,191 and 6,144, and tier 2 takes 1. Flow 700 in tier 0 queues
// eight packets of 16,383 bytes while class 2 is paused, and under
// sched_tag_spread_two flow 701 in tier 1 queues eight more. The pause is
// released with the MAC at the line rate, and 100 to 300 cycles after the
// first MAC beat flows 710 to 717 in tier 2, two on each source, send four
// 1-byte packets each.
//
// The tags follow the Agouti-TM Interface Specification, Sections 6.1 and
// 6.2, as ranges, in the order of the first beats. A packet starts at
// max(F_prev, V), for a V between the one seen at its arrival and the one
// seen lead_min cycles before its first beat, and V takes the start tag at
// the first beat and is seen V_LATENCY cycles later.
//
// A one-byte packet is surely listed by the append bounds of the rule check
// (act_max cycles after its arrival, or cont_max after its flow's previous
// decision, then entry_max to enter the PIFO), and its list stays non-empty
// until it is chosen. A heavy packet is 256 beats against the lead of 20, so
// a second one can be chosen before it starts only in the next slot
// (Section 4), and never of the same flow, whose continuation is appended
// two cycles or more after its decision. When the light packet is listed,
// at most one heavy packet per heavy flow is therefore chosen and not yet
// started, and at most that many heavy packets whose tags the light packet
// precedes may start between that cycle and its own first beat.
//
// The bound is not taken from the arrival. The eight light flows of one list
// are chosen in eight slots, 16 cycles, and their continuations take 17 to
// 19, so the list runs empty and a heavy packet is rightly chosen after
// every eight light ones.
//
// Seed 1 sends the light packets 100 cycles after the first MAC beat, and
// other seeds draw 100 to 300 cycles.
class agt_test_sched_tag_spread extends agt_test_tag_range;
  localparam int HEAVY_TIER   = 0;
  localparam int SECOND_TIER  = 1;
  localparam int LIGHT_TIER   = 2;
  localparam int HEAVY_INV    = INV_WEIGHT_MAX;
  localparam int SECOND_INV   = 6144;
  localparam int LIGHT_INV    = 1;
  localparam int HEAVY_FLOW   = 700;
  localparam int SECOND_FLOW  = 701;
  localparam int FIRST_LIGHT  = 710;
  localparam int LIGHT_FLOWS  = 8;
  localparam int LIGHT_PKTS   = 4;
  localparam int LIGHT_LEN    = 1;
  localparam int HEAVY_PKTS   = 8;
  localparam int LOADED       = 200;
  localparam int FIRST_LIMIT  = 5000;
  localparam int RESERVE      = 2 * HEAVY_PKTS * MTU_CELLS + LIGHT_FLOWS * LIGHT_PKTS;

  bit    two_heavy;
  string name;
  int    delay = 100;
  int    heavy_flows [$];
  int    light_flows [$];

  // Finish tag range of every packet sent
  longint finish_lo [agt_pkt];
  longint finish_hi [agt_pkt];

  function new(agt_env env, bit two_heavy);
    super.new(env);
    this.two_heavy = two_heavy;
    name           = two_heavy ? "sched_tag_spread_two" : "sched_tag_spread";
  endfunction

  function bit is_heavy(int flow);
    foreach (heavy_flows[i]) if (heavy_flows[i] == flow) return 1;
    return 0;
  endfunction

  // V after the first beats of the record, as seen in a cycle
  function longint v_seen(longint beats [$], longint values [$], longint cycle);
    for (int i = beats.size() - 1; i >= 0; i--)
      if (beats[i] + agt_sched_pkg::V_LATENCY <= cycle) return values[i];
    return 0;
  endfunction

  // Latest append of the packet's flow with the packet at its head, by the
  // bounds of the rule check: act_max after its arrival, or cont_max after
  // the decision of the packet before it
  function longint append_by(agt_pkt p, int index);
    longint latest = p.t_last + model.act_max;
    if (index > 0 && flow_pkts[p.flow][index - 1].fate == FATE_SENT &&
        flow_pkts[p.flow][index - 1].t_out_first - model.lead_min + model.cont_max > latest)
      latest = flow_pkts[p.flow][index - 1].t_out_first - model.lead_min + model.cont_max;
    return latest;
  endfunction

  // ---------------------------------------------------------------------------
  // Tag ranges
  // ---------------------------------------------------------------------------
  // The rank sees V no earlier than the arrival and no later than two cycles
  // before the latest append, or the latest decision
  function void tag_ranges(int flows [$]);
    agt_pkt  sent [$];
    int      index_of [agt_pkt];
    longint  key_q [$];
    int      sorted [$];
    longint  beat_q [$];
    longint  vlo_q [$];
    longint  vhi_q [$];
    longint  fprev_lo [int];
    longint  fprev_hi [int];
    longint  v_lo = 0;
    longint  v_hi = 0;

    foreach (flows[i])
      foreach (flow_pkts[flows[i]][k]) begin
        agt_pkt p = flow_pkts[flows[i]][k];
        if (p.fate != FATE_SENT) continue;
        sent.push_back(p);
        index_of[p] = k;
        key_q.push_back(p.t_out_first);
      end
    agt_sched_pkg::agt_sched_sort_index(key_q, sorted);

    foreach (sorted[n]) begin
      agt_pkt p        = sent[sorted[n]];
      longint work     = longint'(p.len) * env.cfg.inv_weight[p.cls][env.cfg.flow_tier[p.flow]];
      longint rank_by  = append_by(p, index_of[p]) - 2;
      longint seen_lo  = v_seen(beat_q, vlo_q, p.t_last);
      longint seen_hi;
      longint start_lo = fprev_lo.exists(p.flow) ? fprev_lo[p.flow] : 0;
      longint start_hi = fprev_hi.exists(p.flow) ? fprev_hi[p.flow] : 0;
      if (rank_by > p.t_out_first - model.lead_min) rank_by = p.t_out_first - model.lead_min;
      seen_hi = v_seen(beat_q, vhi_q, rank_by);
      if (seen_lo > start_lo) start_lo = seen_lo;
      if (seen_hi > start_hi) start_hi = seen_hi;
      finish_lo[p]      = start_lo + work;
      finish_hi[p]      = start_hi + work;
      fprev_lo[p.flow]  = finish_lo[p];
      fprev_hi[p.flow]  = finish_hi[p];
      if (start_lo > v_lo) v_lo = start_lo;
      if (start_hi > v_hi) v_hi = start_hi;
      beat_q.push_back(p.t_out_first);
      vlo_q.push_back(v_lo);
      vhi_q.push_back(v_hi);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Light packets against the heavy heads
  // ---------------------------------------------------------------------------
  function void check_light();
    int     judged = 0;
    int     late = 0;
    int     most = 0;
    int     total = 0;
    string  worst = "";
    foreach (light_flows[i])
      foreach (flow_pkts[light_flows[i]][k]) begin
        agt_pkt p = flow_pkts[light_flows[i]][k];
        longint listed;
        int     ahead = 0;
        bit     precedes = 0;
        if (p.fate != FATE_SENT) continue;
        total++;
        listed = append_by(p, k) + model.entry_max;
        foreach (heavy_flows[h])
          foreach (flow_pkts[heavy_flows[h]][m]) begin
            agt_pkt q = flow_pkts[heavy_flows[h]][m];
            if (q.fate != FATE_SENT || q.t_out_first <= listed || finish_hi[p] >= finish_lo[q]) continue;
            precedes = 1;
            if (q.t_out_first < p.t_out_first) ahead++;
          end
        judged += precedes;
        if (ahead > most) most = ahead;
        if (ahead > heavy_flows.size()) begin
          late++;
          if (late == 1)
            worst = $sformatf("flow %0d packet %0d (finish tag %0d to %0d, listed by cycle %0d, first beat %0d, %0d heavy packets ahead)",
                              p.flow, k, finish_lo[p], finish_hi[p], listed, p.t_out_first, ahead);
        end
      end
    tb_info($sformatf("light packets: %0d sent, %0d with a heavy packet of a later tag started after their listing, at most %0d such heavy packets ahead of one, %0d allowed",
                      total, judged, most, heavy_flows.size()));
    tb_check(total == LIGHT_FLOWS * LIGHT_PKTS && judged == total,
             $sformatf("stimulus: %0d of %0d light packets precede a heavy packet started after their listing",
                       judged, LIGHT_FLOWS * LIGHT_PKTS));
    tb_check(late == 0,
             $sformatf("%0d light packets left after more heavy packets of later tags started after their listing than the %0d chosen before it, first %s",
                       late, heavy_flows.size(), worst));
  endfunction

  // Class 2 departures in first-beat order: heavy packets as A<k> (tier 0)
  // and B<k> (tier 1), light ones as runs
  function string order_text(int flows [$]);
    longint key_q [$];
    string  tag_q [$];
    int     sorted [$];
    string  text = "";
    int     run = 0;
    foreach (flows[i])
      foreach (flow_pkts[flows[i]][k]) begin
        agt_pkt p = flow_pkts[flows[i]][k];
        if (p.fate != FATE_SENT) continue;
        key_q.push_back(p.t_out_first);
        tag_q.push_back(!is_heavy(p.flow) ? "" : $sformatf("%s%0d", (p.flow == HEAVY_FLOW) ? "A" : "B", k));
      end
    agt_sched_pkg::agt_sched_sort_index(key_q, sorted);
    foreach (sorted[n]) begin
      if (tag_q[sorted[n]] == "") begin
        run++;
        continue;
      end
      if (run > 0) text = {text, $sformatf(" light x%0d", run)};
      run  = 0;
      text = {text, " ", tag_q[sorted[n]]};
    end
    if (run > 0) text = {text, $sformatf(" light x%0d", run)};
    return text;
  endfunction

  task body();
    int     all_flows [$];
    longint released, first_beat, light_in;

    if (env.seed != 1) delay = env.rng.range(100, 300);
    heavy_flows.push_back(HEAVY_FLOW);
    if (two_heavy) heavy_flows.push_back(SECOND_FLOW);
    for (int i = 0; i < LIGHT_FLOWS; i++) light_flows.push_back(FIRST_LIGHT + i);
    all_flows = heavy_flows;
    foreach (light_flows[i]) all_flows.push_back(light_flows[i]);
    tb_info($sformatf("%0d heavy flows from %0d, light flows %0d to %0d, light packets %0d cycles after the first MAC beat",
                      heavy_flows.size(), HEAVY_FLOW, FIRST_LIGHT, FIRST_LIGHT + LIGHT_FLOWS - 1, delay));

    env.power_on();
    env.sb.no_drop = 1;
    env.regs.set_mtu(MTU_MAX);
    env.regs.agt_class(.inst(1), .cls(TAG_CLASS), .prio(TAG_PRIO), .rank(FINISH_TAG), .min_cells(RESERVE));
    model.set_class(TAG_CLASS, 1, TAG_PRIO, agt_sched_pkg::RANK_FINISH_TAG);
    model.lead_max = ((LEAD_BEATS + MTU_CELLS * CELL_BYTES / BEAT_BYTES) * 84 * 4 + 124) / 125 + 135;

    // Weights above 8,191 refused, then the largest accepted
    refuse_weight(HEAVY_TIER, 'hFFFF);
    refuse_weight(SECOND_TIER, 'hC000);
    accept_weight(HEAVY_TIER, HEAVY_INV);
    accept_weight(SECOND_TIER, SECOND_INV);
    accept_weight(LIGHT_TIER, LIGHT_INV);
    add_flow(HEAVY_FLOW, TAG_CLASS, HEAVY_TIER);
    if (two_heavy) add_flow(SECOND_FLOW, TAG_CLASS, SECOND_TIER);
    foreach (light_flows[i]) add_flow(light_flows[i], TAG_CLASS, LIGHT_TIER);

    // Heavy backlog behind the pause, released at the line rate
    env.mac.line_rate        = 1;
    env.mac.backpressure_pct = 0;
    set_pause(1);
    foreach (heavy_flows[i]) repeat (HEAVY_PKTS) void'(send_flow(heavy_flows[i], MTU_MAX));
    wait_all_accepted(heavy_flows);
    env.wait_cycles(LOADED);
    released = env.sys.cycle;
    set_pause(0);

    // Light packets while the first heavy packet is on the wire
    while (env.mac.data_q.size() == 0 && env.mac.frames == 0 && env.sys.cycle - released < FIRST_LIMIT)
      env.wait_cycles(1);
    if (env.mac.data_q.size() == 0 && env.mac.frames == 0)
      tb_abort($sformatf("no MAC beat within %0d cycles of the release", FIRST_LIMIT));
    first_beat = env.mac.t_first;
    env.wait_cycles(int'(first_beat + delay - env.sys.cycle));
    for (int k = 0; k < LIGHT_PKTS; k++)
      foreach (light_flows[i]) void'(send_flow(light_flows[i], LIGHT_LEN));
    wait_all_accepted(light_flows);
    light_in = 0;
    foreach (light_flows[i])
      foreach (flow_pkts[light_flows[i]][k])
        if (flow_pkts[light_flows[i]][k].t_last > light_in) light_in = flow_pkts[light_flows[i]][k].t_last;
    tb_info($sformatf("release at cycle %0d, first MAC beat at %0d, light packets sent from %0d and in by %0d",
                      released, first_beat, first_beat + delay, light_in));
    env.drain();
    check_delivery(all_flows);

    // Order against the tags, then the rule check
    tag_ranges(all_flows);
    tb_info($sformatf("order:%s", order_text(all_flows)));
    check_light();
    check_rules(name, all_flows);
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// sched_tag_range_random: refused weights, then heavy tags under MAC stops
// -----------------------------------------------------------------------------
// INV_WEIGHT writes of 0xFFFF, 0xC000 and 0x8000 to tiers 0 to 2 of class 2
// are refused, and the tiers then take 8,191, 6,144, 4,096 and 1 (tier 3).
// Each tier holds three flows, and class 0 (START_TAG, PRIO 0) four. Both
// classes are lossy.
//
// Each source keeps four packets queued. A packet goes to tiers 0 to 2 with
// odds of four in ten (16,383 bytes seven times in ten, else 1 to 16,383
// bytes), to tier 3 with five in ten (1 to 128 bytes) and to class 0 with one
// in ten (1 to 1,518 bytes). A flow takes packets from one source at a time,
// and moves to another only once its packets there have been accepted for
// LOCK_GAP cycles, so that each flow is merged in the order it was sent. A
// source that draws a group whose flows are all held by other sources draws
// again.
//
// For 40,000 cycles, every 200 cycles the MAC switches with odds of one in
// ten between taking a beat in seven cycles of ten and taking none, and
// class 2 is paused or released with odds of one in twenty. The pause is
// then released, the MAC takes a beat every cycle, the sources stop and the
// block drains.
//
// The sources offer a beat a cycle, more than the MAC takes, so the pools
// fill and drop. The scoreboard checks the data of every packet sent, each
// drop against the admission rule and the DROPS counters, so a packet
// admitted and not sent is an error. With the eligible work counted from
// the last beat of a packet sent to its first MAC beat, the port must not
// spend STARVE_LIMIT cycles without a beat while work of a class that is not
// paused waits and the MAC is not stopped.
//
// The rule check replays both classes. A decision is a fault when, for every
// timing its windows allow, a list of class 2 was listed and eligible while
// class 0 was chosen, or a list of class 2 with a smaller finish tag, or an
// equal one of a lower tier, while class 2 was chosen. It also checks the
// order of each flow and of each list, and that no class is chosen while
// paused. Its lead_max is the most cycles the MAC took over the run to
// accept the lead and one packet of MTU size, plus the path margin.
class agt_test_sched_tag_range_random extends agt_test_tag_range;
  localparam int LOW_CLASS    = 0;
  localparam int LOW_PRIO     = 0;
  localparam int TAG_TIERS    = 4;
  localparam int TIER_FLOWS   = 3;
  localparam int LOW_FLOWS    = 4;
  localparam int FIRST_FLOW   = 2000;
  localparam int LOW_FIRST    = 2100;
  localparam int DEPTH        = 4;
  localparam int RUN_CYCLES   = 40000;
  localparam int STEP         = 200;
  localparam int MAC_PCT      = 10;
  localparam int PAUSE_PCT    = 5;
  localparam int IDLE_PCT     = 30;
  localparam int LOCK_GAP     = 128;
  localparam int STARVE_LIMIT = 30000;
  localparam int TAG_RESERVE  = 1024;
  localparam int LOW_RESERVE  = 256;
  localparam int PATH_MARGIN  = 135;
  localparam int DRAWS        = 8;

  typedef enum int {
    GROUP_HEAVY,
    GROUP_LIGHT,
    GROUP_LOW
  } agt_group_e;

  int          weights [TAG_TIERS] = '{INV_WEIGHT_MAX, 6144, 4096, 1};
  logic [31:0] over [3]            = '{32'h0000_FFFF, 32'h0000_C000, 32'h0000_8000};

  int     groups [3][$];
  int     flows [$];
  int     drawn [3];
  int     redrawn [3];
  bit     generating;
  bit     watching;
  bit     mac_running;
  bit     tag_paused;
  int     mac_switches;
  int     pause_switches;
  longint trace_from;
  bit     ready_trace [$];
  bit     beat_trace [$];
  longint mac_at [$];
  bit     mac_on [$];
  longint pause_at [$];
  bit     pause_on [$];

  function new(agt_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function int queued_at(int s);
    return env.src[s].queue.size() + ((env.src[s].cur != null) ? 1 : 0);
  endfunction

  // The flow's packets all come from source s, or the last of them from
  // another source was accepted more than LOCK_GAP cycles ago
  function bit free_for(int flow, int s);
    agt_pkt last;
    if (!flow_pkts.exists(flow) || flow_pkts[flow].size() == 0) return 1;
    last = flow_pkts[flow][flow_pkts[flow].size() - 1];
    if (last.src == s) return 1;
    return last.t_last >= 0 && env.sys.cycle - last.t_last > LOCK_GAP;
  endfunction

  function int draw_length(agt_group_e group);
    case (group)
      GROUP_HEAVY: return env.rng.chance(70) ? MTU_MAX : env.rng.range(1, MTU_MAX);
      GROUP_LIGHT: return env.rng.range(1, 128);
      default:     return env.rng.range(1, 1518);
    endcase
  endfunction

  // Returns 0 when DRAWS draws in a row find every flow held elsewhere, and
  // the source is topped up again in the next cycle
  function bit add_packet(int s);
    repeat (DRAWS) begin
      int         pick = env.rng.range(0, 9);
      agt_group_e group = (pick < 4) ? GROUP_HEAVY : (pick < 9) ? GROUP_LIGHT : GROUP_LOW;
      int         free [$];
      int         flow;
      agt_pkt     p;
      foreach (groups[group][i]) if (free_for(groups[group][i], s)) free.push_back(groups[group][i]);
      if (free.size() == 0) begin
        redrawn[group]++;
        continue;
      end
      flow = free[env.rng.range(0, free.size() - 1)];
      p    = env.send(s, flow, env.cfg.flow_cls[flow], draw_length(group), 0);
      flow_pkts[flow].push_back(p);
      drawn[group]++;
      return 1;
    end
    return 0;
  endfunction

  task generate_traffic();
    while (generating) begin
      for (int s = 0; s < NUM_SRC; s++)
        while (queued_at(s) < DEPTH && add_packet(s));
      env.wait_cycles(1);
    end
  endtask

  // TREADY and the beats of every cycle from trace_from
  task watch_port();
    while (watching) begin
      @(posedge env.sys.clk);
      ready_trace.push_back(env.mac_vif.tready === 1'b1);
      beat_trace.push_back(env.mac_vif.tready === 1'b1 && env.mac_vif.tvalid === 1'b1);
    end
  endtask

  // Running, the MAC drops TREADY in IDLE_PCT of the cycles
  task set_mac(bit on, int idle_pct = IDLE_PCT);
    env.mac.line_rate        = 0;
    env.mac.backpressure_pct = on ? idle_pct : 100;
    mac_running              = on;
    mac_at.push_back(env.sys.cycle);
    mac_on.push_back(on);
  endtask

  task pause_tag(bit paused);
    set_pause(paused);
    tag_paused = paused;
    pause_at.push_back(env.sys.cycle);
    pause_on.push_back(paused);
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Cycles without a beat while eligible work waits and the MAC runs, most
  // between two beats
  function void check_starvation();
    int     span = ready_trace.size();
    int     queued_low [];
    int     queued_tag [];
    int     low = 0;
    int     tag = 0;
    int     idle = 0;
    int     most = 0;
    longint most_at = -1;
    int     mac_next = 0;
    int     pause_next = 0;
    bit     mac_state = 1;
    bit     paused = 0;
    queued_low = new[span + 1];
    queued_tag = new[span + 1];
    foreach (flows[i])
      foreach (flow_pkts[flows[i]][k]) begin
        agt_pkt p = flow_pkts[flows[i]][k];
        longint from, till;
        if (p.fate != FATE_SENT) continue;
        from = p.t_last - trace_from;
        till = p.t_out_first - trace_from;
        if (from < 0) from = 0;
        if (till > span) till = span;
        if (from >= till) continue;
        if (p.cls == TAG_CLASS) begin
          queued_tag[from]++;
          queued_tag[till]--;
        end else begin
          queued_low[from]++;
          queued_low[till]--;
        end
      end
    for (int t = 0; t < span; t++) begin
      longint cycle = trace_from + t;
      low += queued_low[t];
      tag += queued_tag[t];
      while (mac_next < mac_at.size() && mac_at[mac_next] <= cycle) mac_state = mac_on[mac_next++];
      while (pause_next < pause_at.size() && pause_at[pause_next] <= cycle) paused = pause_on[pause_next++];
      if (beat_trace[t]) idle = 0;
      else if (mac_state && (low > 0 || (tag > 0 && !paused))) idle++;
      if (idle > most) begin
        most    = idle;
        most_at = cycle;
      end
    end
    tb_info($sformatf("port: at most %0d cycles without a beat while eligible work waited and the MAC ran (at cycle %0d), %0d allowed",
                      most, most_at, STARVE_LIMIT));
    tb_check(most < STARVE_LIMIT,
             $sformatf("port: %0d cycles without a beat by cycle %0d while eligible work waited and the MAC ran",
                       most, most_at));
  endfunction

  // Most cycles the MAC took to accept the lead and one packet of MTU size
  function int mac_lead_cycles();
    int need = LEAD_BEATS + MTU_CELLS * CELL_BYTES / BEAT_BYTES;
    int most = 0;
    int till = 0;
    int ready = 0;
    for (int from = 0; from < ready_trace.size(); from++) begin
      while (till < ready_trace.size() && ready < need) ready += ready_trace[till++];
      if (ready < need) break;
      if (till - from > most) most = till - from;
      ready -= ready_trace[from];
    end
    return most;
  endfunction

  function void report_traffic();
    string names [3] = '{"tiers 0 to 2", "tier 3", "class 0"};
    int    total = drawn[0] + drawn[1] + drawn[2];
    foreach (names[g])
      tb_info($sformatf("%s: %0d packets (%0.1f%%), %0d draws taken again with every flow held by another source",
                        names[g], drawn[g], 100.0 * real'(drawn[g]) / real'(total), redrawn[g]));
    tb_info($sformatf("packets: %0d sent, %0d dropped, %0d MAC switches, %0d pause changes", env.sb.count_fate(FATE_SENT),
                      env.sb.count_fate(FATE_DROPPED), mac_switches, pause_switches));
  endfunction

  task body();
    env.power_on();
    env.regs.set_mtu(MTU_MAX);
    env.regs.agt_class(.inst(1), .cls(TAG_CLASS), .prio(TAG_PRIO), .rank(FINISH_TAG), .min_cells(TAG_RESERVE),
                       .alpha_shift(1));
    env.regs.agt_class(.inst(1), .cls(LOW_CLASS), .prio(LOW_PRIO), .rank(START_TAG), .min_cells(LOW_RESERVE),
                       .alpha_shift(1));
    model.set_class(TAG_CLASS, 1, TAG_PRIO, agt_sched_pkg::RANK_FINISH_TAG);
    model.set_class(LOW_CLASS, 1, LOW_PRIO, agt_sched_pkg::RANK_START_TAG);

    // Weights above 8,191 refused, then the ones of the test
    foreach (over[t]) refuse_weight(t, over[t]);
    foreach (weights[t]) accept_weight(t, weights[t]);
    for (int t = 0; t < TAG_TIERS; t++)
      for (int k = 0; k < TIER_FLOWS; k++) begin
        int f = FIRST_FLOW + 4 * t + k;
        add_flow(f, TAG_CLASS, t);
        groups[(t < TAG_TIERS - 1) ? GROUP_HEAVY : GROUP_LIGHT].push_back(f);
        flows.push_back(f);
      end
    for (int k = 0; k < LOW_FLOWS; k++) begin
      add_flow(LOW_FIRST + k, LOW_CLASS, 0);
      groups[GROUP_LOW].push_back(LOW_FIRST + k);
      flows.push_back(LOW_FIRST + k);
    end
    tb_info($sformatf("class 2 flows %0d to %0d in tiers 0 to 3, class 0 flows %0d to %0d, %0d cycles of traffic",
                      FIRST_FLOW, FIRST_FLOW + 4 * (TAG_TIERS - 1) + TIER_FLOWS - 1, LOW_FIRST,
                      LOW_FIRST + LOW_FLOWS - 1, RUN_CYCLES));

    // Traffic under MAC stops and pauses
    trace_from = env.sys.cycle + 1;
    watching   = 1;
    generating = 1;
    set_mac(1);
    fork
      watch_port();
      generate_traffic();
    join_none
    for (int waited = 0; waited < RUN_CYCLES; waited += STEP) begin
      if (env.rng.chance(MAC_PCT)) begin
        set_mac(!mac_running);
        mac_switches++;
      end
      if (env.rng.chance(PAUSE_PCT)) begin
        pause_tag(!tag_paused);
        pause_switches++;
      end
      env.wait_cycles(STEP);
    end

    // Drain with TREADY held high
    if (tag_paused) pause_tag(0);
    set_mac(1, 0);
    generating = 0;
    env.drain();
    watching = 0;
    env.wait_cycles(2);

    check_starvation();
    model.lead_max = mac_lead_cycles() + PATH_MARGIN;
    check_rules("sched_tag_range_random", flows);
    tb_info($sformatf("V of class 2 from the rule check: %0d to %0d (%0.3f x 2^30)", model.v_low(TAG_CLASS),
                      model.v_high(TAG_CLASS), real'(model.v_high(TAG_CLASS)) / real'(64'sd1 <<< 30)));
    env.end_of_test();
    report_traffic();
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_spread_test(string name, agt_env env, output bit found);
  agt_test test;
  found = 1'b1;
  case (name)
    "sched_tag_spread":       begin agt_test_sched_tag_spread t = new(env, 0); test = t; end
    "sched_tag_spread_two":   begin agt_test_sched_tag_spread t = new(env, 1); test = t; end
    "sched_tag_range_random": begin agt_test_sched_tag_range_random t = new(env); test = t; end
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test.body();
endtask
