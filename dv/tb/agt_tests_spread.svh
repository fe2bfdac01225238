// =============================================================================
// agt_tests_spread.svh : FINISH_TAG spread at its bound
// =============================================================================

// -----------------------------------------------------------------------------
// sched_tag_spread: one flow's tag 3 MTU + 1,216 bytes of work ahead of V
// -----------------------------------------------------------------------------
// One FINISH_TAG class holds a heavy flow H (INV_WEIGHT 0xFFFF) and 30 light
// flows (INV_WEIGHT 1). The MTU is 16,383 bytes and H is kept four packets
// deep with packets of that length, so its tags run as far ahead of V as the
// lead lets them. The MAC takes a beat every cycle.
//
// In each round the MAC stalls from the last beat of H's packet k, so V
// stays at that packet's start tag S. Packet k + 1 is 1,216 bytes (19 beats)
// and was decided before the stall, so packet k + 2 is decided in it and H's
// head, packet k + 3, is ranked at S plus the work of four packets. The
// light flows then send one 1-byte packet each, ranked at S + 1, and every
// one of them precedes H's head in the unwrapped order. The stall lasts until
// the rule check sees every light flow listed.
//
// H's start tags are its F_prev, because its F_prev is never behind V, and
// the light packets start behind V. V after H's n-th first beat is therefore
// 0xFFFF times the bytes of H's earlier packets, known from the MAC port.
//
// Seed 1 runs class 0 at PRIO 3, H as flow 8 in tier 0, the light flows on
// sources 1 to 3 from flow 65 up in tier 1, rounds at packets 6, 12 and 18
// and the light packets 100 cycles into each stall. Other seeds draw the
// class, PRIO, the flows, the two tiers, the first round (6 to 8) and the
// delay (60 to 140 cycles).
class agt_test_sched_tag_spread extends agt_test_sched2;
  localparam int MTU_MAX      = 16383;
  localparam int HEAVY_INV    = 'hFFFF;
  localparam int LIGHT_INV    = 1;
  localparam int GAP_LEN      = (LEAD_BEATS - 1) * 64;
  localparam int LIGHT_LEN    = 1;
  localparam int LIGHT_FLOWS  = 30;
  localparam int ROUNDS       = 3;
  localparam int ROUND_STRIDE = 6;
  localparam int DEPTH        = 4;
  localparam int STALL        = 800;
  localparam int RESERVE      = 1024;

  // The rule check must see each light flow listed before the stall ends,
  // within its append bound (act_max) and entry delay of the arrival
  localparam int LISTED_MARGIN = 256 + 6 + 16;

  // Least spread reached, against the bound
  localparam real REACH = 0.99;

  int cls         = 0;
  int prio        = 3;
  int heavy       = 8;
  int heavy_tier  = 0;
  int light_tier  = 1;
  int first_round = 6;
  int delay       = 100;
  int light [$];
  int rounds [ROUNDS];
  int heavy_total;

  function new(agt_env env);
    super.new(env);
    for (int f = 65; light.size() < LIGHT_FLOWS; f++)
      if (f % NUM_SRC != heavy % NUM_SRC) light.push_back(f);
  endfunction

  function void draw();
    bit used [int];
    cls         = env.rng.range(0, NUM_CLASS - 1);
    prio        = env.rng.range(0, 7);
    heavy       = env.rng.range(4, env.cfg.flows - 1);
    heavy_tier  = env.rng.range(0, env.cfg.tiers - 1);
    light_tier  = env.rng.range(0, env.cfg.tiers - 2);
    if (light_tier >= heavy_tier) light_tier++;
    first_round = env.rng.range(6, 8);
    delay       = env.rng.range(60, 140);
    used[heavy] = 1;
    light.delete();
    while (light.size() < LIGHT_FLOWS) begin
      int f = env.rng.range(4, env.cfg.flows - 1);
      if (used.exists(f) || f % NUM_SRC == heavy % NUM_SRC) continue;
      used[f] = 1;
      light.push_back(f);
    end
  endfunction

  // The packet after each round's stalled one fits the lead with a beat to
  // spare
  function int heavy_len(int index);
    foreach (rounds[r]) if (index == rounds[r] + 1) return GAP_LEN;
    return MTU_MAX;
  endfunction

  function longint heavy_work(int index);
    return longint'(heavy_len(index)) * HEAVY_INV;
  endfunction

  // Start tag of H's packet, the sum of the work before it
  function longint heavy_start(int index);
    longint start = 0;
    for (int i = 0; i < index; i++) start += heavy_work(i);
    return start;
  endfunction

  // Furthest head ahead of V against a 1-byte head at V
  function longint bound();
    return longint'(3 * MTU_MAX + GAP_LEN) * HEAVY_INV - LIGHT_INV;
  endfunction

  // Decision of a sent packet, counted from 0 in first-beat order as the
  // rule check takes them
  function int decision_of(agt_sched_pkg::agt_sched_packet_t packets [$], agt_pkt p);
    int earlier = 0;
    foreach (packets[i]) if (packets[i].first_beat >= 0 && packets[i].first_beat < p.t_out_first) earlier++;
    return earlier;
  endfunction

  // Departures from packet k + 1 of H to the later of H's packet k + 4 and
  // the last light packet of the round, H's by number and the light ones as
  // runs
  function string order_text(int r);
    longint key_q [$];
    int     tag_q [$];
    int     sorted [$];
    longint from = flow_pkts[heavy][rounds[r] + 1].t_out_first;
    longint till = flow_pkts[heavy][rounds[r] + 4].t_out_first;
    string  text = "";
    int     run = 0;
    foreach (light[i]) if (flow_pkts[light[i]][r].t_out_first > till) till = flow_pkts[light[i]][r].t_out_first;
    foreach (flow_pkts[heavy][k]) begin
      agt_pkt p = flow_pkts[heavy][k];
      if (p.fate != FATE_SENT || p.t_out_first < from || p.t_out_first > till) continue;
      key_q.push_back(p.t_out_first);
      tag_q.push_back(k);
    end
    foreach (light[i]) begin
      agt_pkt p = flow_pkts[light[i]][r];
      if (p.fate != FATE_SENT || p.t_out_first < from || p.t_out_first > till) continue;
      key_q.push_back(p.t_out_first);
      tag_q.push_back(-1);
    end
    agt_sched_pkg::agt_sched_sort_index(key_q, sorted);
    foreach (sorted[n]) begin
      if (tag_q[sorted[n]] < 0) begin
        run++;
        continue;
      end
      if (run > 0) text = {text, $sformatf(" light x%0d", run)};
      run  = 0;
      text = {text, $sformatf(" H%0d", tag_q[sorted[n]])};
    end
    if (run > 0) text = {text, $sformatf(" light x%0d", run)};
    return text;
  endfunction

  task top_up();
    while (waiting(heavy) < DEPTH && flow_pkts[heavy].size() < heavy_total)
      void'(send_flow(heavy, heavy_len(flow_pkts[heavy].size())));
  endtask

  // Top-ups every cycle until H's packet has left the MAC port
  task wait_heavy_sent(int index, int timeout = 50000);
    longint start = env.sys.cycle;
    do begin
      top_up();
      env.wait_cycles(1);
    end while ((flow_pkts[heavy].size() <= index || flow_pkts[heavy][index].fate != FATE_SENT) &&
               env.sys.cycle - start < timeout);
    if (flow_pkts[heavy].size() <= index || flow_pkts[heavy][index].fate != FATE_SENT)
      tb_abort($sformatf("packet %0d of flow %0d not sent within %0d cycles", index, heavy, timeout));
  endtask

  task body();
    agt_sched_pkg::agt_sched_packet_t packets [$];
    agt_sched_pkg::agt_sched_tier     model;
    agt_pkt                           sent [$];
    int                               all_flows [$];
    longint                           stall_at [ROUNDS];
    longint                           latest [ROUNDS];
    longint                           v_ports, reached;
    int                               late, rank_errors;
    string                            name = "sched_tag_spread";

    if (env.seed != 1) draw();
    foreach (rounds[r]) rounds[r] = first_round + ROUND_STRIDE * r;
    heavy_total = rounds[ROUNDS - 1] + ROUND_STRIDE;
    all_flows   = light;
    all_flows.push_front(heavy);
    tb_info($sformatf("class %0d at PRIO %0d, flow %0d in tier %0d at 0x%04h, %0d flows from %0d in tier %0d at %0d, rounds at packets %0d, %0d and %0d, light packets %0d cycles into the stall",
                      cls, prio, heavy, heavy_tier, HEAVY_INV, LIGHT_FLOWS, light[0], light_tier, LIGHT_INV,
                      rounds[0], rounds[1], rounds[2], delay));

    env.power_on();
    env.sb.no_drop    = 1;
    env.mac.line_rate = 0;
    env.regs.set_mtu(MTU_MAX);
    env.regs.agt_class(.inst(1), .cls(cls), .prio(prio), .rank(FINISH_TAG), .min_cells(RESERVE));
    env.regs.agt_tier(.inst(1), .cls(cls), .tier(heavy_tier), .inv_weight(HEAVY_INV));
    env.regs.agt_tier(.inst(1), .cls(cls), .tier(light_tier), .inv_weight(LIGHT_INV));
    env.regs.agt_flow(.inst(1), .flow(heavy), .cls(cls), .tier(heavy_tier));
    foreach (light[i]) env.regs.agt_flow(.inst(1), .flow(light[i]), .cls(cls), .tier(light_tier));

    // Rounds: the stall from the last beat of packet k, then the light packets
    foreach (rounds[r]) begin
      int k = rounds[r];
      wait_heavy_sent(k - 1);
      env.mac.stall_at_last = STALL;
      wait_heavy_sent(k);
      stall_at[r] = env.mac.stall_began;
      tb_check(stall_at[r] == flow_pkts[heavy][k].t_out_last,
               $sformatf("round %0d: stall began at cycle %0d, not at the last beat of packet %0d (cycle %0d)", r,
                         stall_at[r], k, flow_pkts[heavy][k].t_out_last));
      env.wait_cycles(delay);
      sent.delete();
      foreach (light[i]) sent.push_back(send_flow(light[i], LIGHT_LEN));
      foreach (sent[i]) wait_accepted(sent[i]);
      latest[r] = 0;
      foreach (sent[i]) if (sent[i].t_last > latest[r]) latest[r] = sent[i].t_last;
      tb_info($sformatf("round %0d: stall from cycle %0d, V at packet %0d's start tag 0x%0h (lap %0d of 2^32), light packets in by cycle %0d",
                        r, stall_at[r], k, heavy_start(k), heavy_start(k) >> 32, latest[r]));
      tb_check(latest[r] + LISTED_MARGIN < stall_at[r] + STALL,
               $sformatf("round %0d: light packets in by cycle %0d, too late to be listed in the stall to cycle %0d", r,
                         latest[r], stall_at[r] + STALL));
    end
    wait_heavy_sent(heavy_total - 1);
    env.drain();
    check_delivery(all_flows);

    // Light packets ahead of H's head of each round
    foreach (rounds[r]) begin
      agt_pkt head = flow_pkts[heavy][rounds[r] + 3];
      late = 0;
      foreach (light[i]) begin
        agt_pkt p = flow_pkts[light[i]][r];
        if (p.fate == FATE_SENT && p.t_out_first > head.t_out_first) late++;
      end
      tb_info($sformatf("round %0d: head packet %0d at tag 0x%0h (S + 0x%0h) started at cycle %0d, %0d of %0d light packets at tag S + 1 after it",
                        r, rounds[r] + 3, heavy_start(rounds[r] + 4), heavy_start(rounds[r] + 4) -
                        heavy_start(rounds[r]), head.t_out_first, late, LIGHT_FLOWS));
      tb_check(late == 0,
               $sformatf("round %0d: %0d light packets at S + 1 sent after H's head at S + 0x%0h, against the order of rank",
                         r, late, heavy_start(rounds[r] + 4) - heavy_start(rounds[r])));
    end

    // Tier rules and the spread, with the lead stretched by the stall
    model                = new();
    model.lead_max       = STALL + ((LEAD_BEATS + (MTU_MAX + 63) / 64) * 84 * 4 + 124) / 125 + 135;
    model.measure_spread = 1;
    model.set_class(cls, 1, prio, agt_sched_pkg::RANK_FINISH_TAG);
    model.set_tier(cls, heavy_tier, HEAVY_INV);
    model.set_tier(cls, light_tier, LIGHT_INV);
    model.set_flow(heavy, cls, heavy_tier);
    foreach (light[i]) model.set_flow(light[i], cls, light_tier);
    record(all_flows, packets);
    replay(model, packets);
    void'(model.report(name));
    rank_errors = model.errors_by_kind.exists("rank") ? model.errors_by_kind["rank"] : 0;
    tb_check(model.decisions > 0 && model.errors == rank_errors,
             $sformatf("tier rules: %0d violations, %0d of them of rank, other kinds", model.errors, rank_errors));
    tb_check(rank_errors == 0,
             $sformatf("tier rules: %0d decisions chose a head while a surely listed head preceded it in rank",
                       rank_errors));

    // Spread of each round, from the decision after packet k to that of H's
    // head, and the order of the round's departures
    foreach (rounds[r]) begin
      int     from = decision_of(packets, flow_pkts[heavy][rounds[r]]);
      int     till = decision_of(packets, flow_pkts[heavy][rounds[r] + 3]);
      longint most = 0;
      for (int d = from + 1; d <= till && d < model.spread_by_decision.size(); d++)
        if (model.spread_by_decision[d] > most) most = model.spread_by_decision[d];
      tb_info($sformatf("round %0d: spread 0x%0h (%0d) by decision %0d, %0.4f of the bound; order %s", r, most, most,
                        till + 1, real'(most) / real'(bound()), order_text(r)));
      tb_check(real'(most) >= REACH * real'(bound()),
               $sformatf("round %0d: spread 0x%0h by the decision of H's head, %0.2f of the bound 0x%0h needed", r,
                         most, REACH, bound()));
    end

    // V from the MAC port: H's start tags, since nothing else moves V
    v_ports = heavy_start(heavy_total - 1);
    tb_info($sformatf("V 0x%0h after %0d packets of flow %0d, %0d times past a multiple of 2^32; rule check V 0x%0h to 0x%0h",
                      v_ports, heavy_total, heavy, v_ports >> 32, model.v_low(cls), model.v_high(cls)));
    tb_check(model.v_low(cls) == v_ports && model.v_high(cls) == v_ports,
             $sformatf("V of the rule check 0x%0h to 0x%0h, 0x%0h from the MAC port", model.v_low(cls),
                       model.v_high(cls), v_ports));
    tb_check(v_ports >= (64'sd1 <<< 32), $sformatf("V 0x%0h never passed 2^32", v_ports));

    reached = model.spread_most;
    tb_info($sformatf("largest spread 0x%0h (%0d) at decision %0d between flow %0d at 0x%0h and flow %0d at 0x%0h, bound 0x%0h (%0d), %0.4f of it, 2^31 is %0.4f of it",
                      reached, reached, model.spread_decision, model.spread_high_flow, model.spread_high_value,
                      model.spread_low_flow, model.spread_low_value, bound(), bound(), real'(reached) / real'(bound()),
                      real'(64'sd1 <<< 31) / real'(bound())));
    env.end_of_test();
    tb_info($sformatf("%0d decisions, %0d cycles", model.decisions, env.sys.cycle));
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_spread_test(string name, agt_env env, output bit found);
  agt_test test;
  found = 1'b1;
  case (name)
    "sched_tag_spread": begin agt_test_sched_tag_spread t = new(env); test = t; end
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test.body();
endtask
