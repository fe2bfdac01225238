// =============================================================================
// tb_sched_model.sv : self-test of the scheduling models
// =============================================================================
module tb_sched_model;
  import agt_sched_pkg::*;
  import tb_sched_mock_pkg::*;

  int              checks;
  int              failures;
  longint unsigned seed;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("[tb] check failed: %s", what);
    end
  endfunction

  function automatic bit near(real a, real b, real tolerance = 1.0e-6);
    return (a - b <= tolerance) && (b - a <= tolerance);
  endfunction

  // ===========================================================================
  // GPS fluid reference
  // ===========================================================================
  // Serves every busy flow at its share of the link directly, with no virtual
  // time, and returns the GPS finish time of each packet in ticks. Packets
  // must be given in arrival order.
  class tb_gps_fluid;
    static function void run(int flow[$], int inv[$], int work[$], longint arrival[$],
                             ref real finish[$]);
      real    remaining[$];
      int     queue[int][$];
      real    now, sum, step, rate;
      int     next, done, head;
      int     active[$];

      finish.delete();
      foreach (flow[i]) begin
        finish.push_back(-1.0);
        remaining.push_back(real'(work[i]));
      end
      now  = 0.0;
      next = 0;
      done = 0;
      while (done < flow.size()) begin
        while (next < flow.size() && real'(arrival[next]) <= now + 1.0e-9) begin
          queue[flow[next]].push_back(next);
          next++;
        end
        active.delete();
        foreach (queue[f]) if (queue[f].size() > 0) active.push_back(f);
        if (active.size() == 0) begin
          now = real'(arrival[next]);
          continue;
        end
        sum = 0.0;
        foreach (active[i]) sum += 1.0 / real'(inv[queue[active[i]][0]]);
        step = -1.0;
        foreach (active[i]) begin
          head = queue[active[i]][0];
          rate = 0.25 * (1.0 / real'(inv[head])) / sum;
          if (step < 0.0 || remaining[head] / rate < step) step = remaining[head] / rate;
        end
        if (next < flow.size() && real'(arrival[next]) - now < step) step = real'(arrival[next]) - now;
        foreach (active[i]) begin
          head = queue[active[i]][0];
          rate = 0.25 * (1.0 / real'(inv[head])) / sum;
          remaining[head] -= rate * step;
        end
        now += step;
        foreach (active[i]) begin
          head = queue[active[i]][0];
          if (remaining[head] <= 1.0e-6) begin
            finish[head] = now;
            void'(queue[active[i]].pop_front());
            done++;
          end
        end
      end
    endfunction
  endclass

  // ===========================================================================
  // Exact WFQ, hand-computed cases
  // ===========================================================================
  // 105-byte packets are 125 bytes on the wire, four cycles each.
  task automatic test_wfq_hand();
    agt_sched_wfq wfq;
    real          expect_q[$];

    // two flows, equal weights
    wfq = new();
    for (int p = 0; p < 3; p++) wfq.add(p, 0, 1, 105, 0);
    for (int p = 0; p < 3; p++) wfq.add(10 + p, 1, 1, 105, 0);
    wfq.run();
    check(near(wfq.departure(0), 4.0) && near(wfq.departure(10), 8.0) &&
          near(wfq.departure(1), 12.0) && near(wfq.departure(11), 16.0) &&
          near(wfq.departure(2), 20.0) && near(wfq.departure(12), 24.0),
          "wfq equal weights departures");
    check(near(wfq.finish_tag(2), 375.0) && near(wfq.start_tag(12), 250.0),
          "wfq equal weights tags");

    // equal finish tags go to the lower list, then to the earlier arrival
    wfq = new();
    for (int p = 0; p < 3; p++) wfq.add(p, 0, 1, 105, 0, 7);
    for (int p = 0; p < 3; p++) wfq.add(10 + p, 1, 1, 105, 0, 3);
    wfq.add(20, 2, 1, 105, 8, 7);
    wfq.run();
    check(wfq.order(0) == 10 && wfq.order(1) == 0 && wfq.order(2) == 11 && wfq.order(3) == 1 &&
          near(wfq.departure(10), 4.0) && near(wfq.departure(0), 8.0), "wfq equal tags by list");
    check(near(wfq.start_tag(20), 125.0) && near(wfq.finish_tag(20), 250.0) && wfq.order(4) == 20 &&
          wfq.order(5) == 12, "wfq equal tags by list, then by arrival");

    // two flows, weights 1 and 1/2
    wfq = new();
    for (int p = 0; p < 4; p++) wfq.add(p, 0, 1, 105, 0);
    for (int p = 0; p < 4; p++) wfq.add(10 + p, 1, 2, 105, 0);
    wfq.run();
    expect_q = '{4.0, 8.0, 16.0, 20.0};
    foreach (expect_q[p]) check(near(wfq.departure(p), expect_q[p]), $sformatf("wfq 2:1 flow 0 packet %0d", p));
    expect_q = '{12.0, 24.0, 28.0, 32.0};
    foreach (expect_q[p]) check(near(wfq.departure(10 + p), expect_q[p]), $sformatf("wfq 2:1 flow 1 packet %0d", p));
    check(wfq.order(0) == 0 && wfq.order(1) == 1 && wfq.order(2) == 10 && wfq.order(3) == 2,
          "wfq 2:1 order");

    // late-activating flow: V(10) = 10 x 31.25 / 2
    wfq = new();
    for (int p = 0; p < 4; p++) wfq.add(p, 0, 1, 105, 0);
    for (int p = 0; p < 4; p++) wfq.add(10 + p, 1, 1, 105, 0);
    wfq.add(20, 2, 1, 105, 10);
    wfq.run();
    check(near(wfq.start_tag(20), 156.25) && near(wfq.finish_tag(20), 281.25), "wfq late flow tags");
    expect_q = '{4.0, 12.0, 24.0, 32.0};
    foreach (expect_q[p]) check(near(wfq.departure(p), expect_q[p]), $sformatf("wfq late flow 0 packet %0d", p));
    expect_q = '{8.0, 16.0, 28.0, 36.0};
    foreach (expect_q[p]) check(near(wfq.departure(10 + p), expect_q[p]), $sformatf("wfq late flow 1 packet %0d", p));
    check(near(wfq.departure(20), 20.0), "wfq late flow departure");

    // V speeds up when a flow leaves GPS: 15.625 a cycle to t=8, then 31.25
    wfq = new();
    wfq.add(0, 0, 1, 105, 0);
    for (int p = 0; p < 3; p++) wfq.add(10 + p, 1, 1, 105, 0);
    wfq.add(20, 2, 1, 105, 9);
    wfq.run();
    check(near(wfq.start_tag(20), 156.25), "wfq V after a flow leaves");
    check(near(wfq.departure(0), 4.0) && near(wfq.departure(10), 8.0) && near(wfq.departure(11), 12.0) &&
          near(wfq.departure(20), 16.0) && near(wfq.departure(12), 20.0), "wfq departures after a flow leaves");

    // unequal weights, idle gap: V at 7 cycles is 125 + 62.5
    wfq = new();
    wfq.add(0, 0, 1, 105, 0);
    wfq.add(1, 1, 2, 105, 0);
    wfq.add(2, 0, 1, 105, 7);
    wfq.run();
    check(near(wfq.start_tag(2), 187.5) && near(wfq.finish_tag(2), 312.5), "wfq unequal weights V");
    check(near(wfq.departure(0), 4.0) && near(wfq.departure(1), 8.0) && near(wfq.departure(2), 12.0),
          "wfq unequal weights departures");

    // idle link: second packet waits for its arrival
    wfq = new();
    wfq.add(0, 0, 1, 105, 0);
    wfq.add(1, 0, 1, 1000, 100);
    wfq.run();
    check(near(wfq.start(1), 100.0) && near(wfq.departure(1), 100.0 + 1020.0 / 31.25) &&
          near(wfq.start_tag(1), 125.0), "wfq idle link");
  endtask

  // ===========================================================================
  // Exact WFQ against the GPS fluid, random cases
  // ===========================================================================
  // Finish tags must sort as GPS finish times, and every WFQ departure must lie
  // within one largest frame of its GPS finish (Parekh and Gallager).
  task automatic test_wfq_random(agt_sched_random rng);
    agt_sched_wfq wfq;
    int           flow_q[$], inv_q[$], work_q[$], length_q[$];
    longint       arrival_q[$], tick_q[$];
    real          finish_q[$];
    int           flow_inv[int];
    int           flows, order[$], bad_order, bad_bound, largest;
    longint       now, key_q[$];

    for (int round = 0; round < 20; round++) begin
      flow_q.delete(); inv_q.delete(); work_q.delete(); length_q.delete();
      arrival_q.delete(); tick_q.delete(); flow_inv.delete();
      flows = rng.range(2, 6);
      for (int f = 0; f < flows; f++) flow_inv[f] = rng.range(1, 8);
      now     = 0;
      largest = 0;
      for (int p = 0; p < 150; p++) begin
        if (rng.range(0, 3) == 0) now += rng.range(0, 120);
        flow_q.push_back(rng.range(0, flows - 1));
        inv_q.push_back(flow_inv[flow_q[p]]);
        length_q.push_back(rng.range(40, 1500));
        work_q.push_back(length_q[p] + FRAME_OVERHEAD);
        arrival_q.push_back(now);
        tick_q.push_back(now * TICKS_PER_CYCLE);
        if (work_q[p] > largest) largest = work_q[p];
      end

      wfq = new();
      foreach (flow_q[p]) wfq.add(p, flow_q[p], inv_q[p], length_q[p], arrival_q[p]);
      wfq.run();
      tb_gps_fluid::run(flow_q, inv_q, work_q, tick_q, finish_q);

      key_q.delete();
      foreach (finish_q[p]) key_q.push_back(longint'(finish_q[p] * 16.0));
      agt_sched_sort_index(key_q, order);
      bad_order = 0;
      for (int i = 1; i < order.size(); i++)
        if (finish_q[order[i]] - finish_q[order[i-1]] > 1.0e-3 &&
            wfq.finish_tag(order[i]) < wfq.finish_tag(order[i-1]) - 1.0e-3)
          bad_order++;
      bad_bound = 0;
      foreach (finish_q[p])
        if (wfq.departure(p) * TICKS_PER_CYCLE > finish_q[p] + real'(largest * TICKS_PER_BYTE) + 1.0e-3)
          bad_bound++;
      check(bad_order == 0, $sformatf("wfq round %0d: %0d finish tags out of GPS order", round, bad_order));
      check(bad_bound == 0, $sformatf("wfq round %0d: %0d departures past the GPS bound", round, bad_bound));
    end
  endtask

  // ===========================================================================
  // Directional p-median
  // ===========================================================================
  function automatic real brute_pmedian(real demand[$], int points);
    real sorted[$];
    real best, cost;
    int  count, mask, bits;
    sorted = demand;
    sorted.sort();
    count = sorted.size();
    if (points > count) points = count;
    best = -1.0;
    // the largest demand is always a supply point
    for (mask = 0; mask < (1 << (count - 1)); mask++) begin
      bits = $countones(mask);
      if (bits != points - 1) continue;
      cost = 0.0;
      foreach (sorted[i]) begin
        for (int j = i; j < count; j++)
          if (j == count - 1 || mask[j]) begin
            cost += sorted[j] - sorted[i];
            break;
          end
      end
      if (best < 0.0 || cost < best) best = cost;
    end
    return best;
  endfunction

  function automatic real supply_cost(real demand[$], real supply[$]);
    real cost;
    cost = 0.0;
    foreach (demand[i])
      foreach (supply[j])
        if (supply[j] >= demand[i]) begin
          cost += supply[j] - demand[i];
          break;
        end
    return cost;
  endfunction

  task automatic test_pmedian(agt_sched_random rng);
    agt_sched_pmedian pm;
    agt_sched_demand  gen;
    real              demand[$];
    real              excess, brute;
    int               points, mismatches;

    pm = new();
    demand = '{7.0, 1.0, 10.0, 3.0, 8.0, 2.0};
    check(near(pm.choose(demand, 1), 29.0) && pm.supply.size() == 1 && near(pm.supply[0], 10.0),
          "pmedian hand p=1");
    check(near(pm.choose(demand, 2), 8.0) && pm.supply.size() == 2 &&
          near(pm.supply[0], 3.0) && near(pm.supply[1], 10.0), "pmedian hand p=2");
    check(near(pm.choose(demand, 3), 4.0) && pm.supply.size() == 3 && near(pm.supply[0], 3.0) &&
          near(pm.supply[1], 8.0) && near(pm.supply[2], 10.0), "pmedian hand p=3");
    check(near(pm.choose(demand, 6), 0.0) && pm.supply.size() == 6, "pmedian hand p=n");
    check(pm.tier_of(7.5) == 4 && pm.tier_of(1.0) == 0, "pmedian tier of a demand");

    gen = new(rng.next());
    mismatches = 0;
    for (int round = 0; round < 120; round++) begin
      gen.draw(agt_sched_dist_e'(round % 6), rng.range(1, 10), 1.0, 100.0, demand);
      foreach (demand[i]) demand[i] = real'($rtoi(demand[i]));
      points = rng.range(1, 4);
      excess = pm.choose(demand, points);
      brute  = brute_pmedian(demand, points);
      if (!near(excess, brute) || !near(supply_cost(demand, pm.supply), brute)) begin
        mismatches++;
        $display("[tb] pmedian round %0d: dp %0.3f, brute force %0.3f", round, excess, brute);
      end
    end
    check(mismatches == 0, "pmedian against brute force");

    // inverse weights: highest rate gets the base
    demand = '{10.0, 20.0, 40.0};
    void'(pm.choose(demand, 3));
    check(pm.inv_weight(2) == 64 && pm.inv_weight(1) == 128 && pm.inv_weight(0) == 256,
          "pmedian inverse weights");

    // Largest inverse weight of the demand sets of the top-level fairness
    // tests, drawn as their scenarios draw them. Printed only, because the
    // rates of 1 to 100 keep every set below the clamp at 8,191.
    begin
      string           names[6] = '{"uniform", "triangle", "increasing", "decreasing", "unimodal", "bimodal"};
      string           groups[4] = '{"256 flows, seed 1 (plain, onoff and 64)", "128 flows, seed 1 (bursty)",
                                     "128 flows, seed 2 (bursty_64)", "128 flows, seed 1, rates 1 to 2 (narrow_bursty)"};
      agt_sched_random scenario_rng;
      string           text;
      for (int group = 0; group < 4; group++) begin
        text = "";
        foreach (names[shape]) begin
          if (group == 3 && shape != DIST_UNIFORM) continue;
          scenario_rng = new((group == 2) ? 2 : 1);
          gen          = new(scenario_rng.next());
          gen.draw(agt_sched_dist_e'(shape), (group == 0) ? 256 : 128, 1.0, (group == 3) ? 2.0 : 100.0, demand);
          void'(pm.choose(demand, TIERS));
          text = {text, $sformatf(" %s %0d", names[shape], pm.inv_weight(0))};
        end
        $display("[tb] largest inverse weight, %s:%s", groups[group], text);
      end
    end
  endtask

  // ===========================================================================
  // Demand distributions
  // ===========================================================================
  task automatic test_demand(agt_sched_random rng);
    agt_sched_demand gen;
    real             demand[$];
    real             mean, low, mid;
    real             expect_mean[6] = '{0.5, 0.5, 2.0 / 3.0, 1.0 / 3.0, 0.5, 0.5};

    gen = new(rng.next());
    for (int d = 0; d < 6; d++) begin
      gen.draw(agt_sched_dist_e'(d), 20000, 0.0, 1.0, demand);
      mean = 0.0;
      low  = 0.0;
      mid  = 0.0;
      foreach (demand[i]) begin
        mean += demand[i];
        if (demand[i] < 0.25) low += 1.0;
        if (demand[i] > 0.375 && demand[i] < 0.625) mid += 1.0;
        if (demand[i] < 0.0 || demand[i] > 1.0) mid = -1.0e9;
      end
      mean /= 20000.0;
      low  /= 20000.0;
      mid  /= 20000.0;
      check(near(mean, expect_mean[d], 0.01), $sformatf("demand %0d mean %0.4f", d, mean));
      case (d)
        0: check(near(low, 0.25, 0.015) && near(mid, 0.25, 0.015), "uniform shape");
        1: check(near(low, 0.125, 0.015) && near(mid, 0.4375, 0.015), "triangle shape");
        2: check(near(low, 0.0625, 0.015), "increasing shape");
        3: check(near(low, 0.4375, 0.015), "decreasing shape");
        4: check(near(mid, 0.6827, 0.015) && low < 0.03, "unimodal shape");
        5: check(mid < 0.12 && near(low, 0.5 * 0.5 + 0.5 * 0.0009, 0.03), "bimodal shape");
      endcase
    end
  endtask

  // ===========================================================================
  // Measurements
  // ===========================================================================
  task automatic test_meters();
    agt_sched_fairness      fair;
    agt_sched_pacing        pace;
    agt_sched_throughput    thru;
    agt_sched_decision_rate rate;
    agt_sched_packet_t      packet_q[$];
    int                     inv[int];
    int                     lists[int];

    // fairness: 999 of 1000 inside the window meets 99.9%
    fair = new();
    for (int i = 0; i < 999; i++) fair.add(1000.0, 1000.0 + real'(i % 589));
    fair.add(0.0, 588.5);
    check(fair.hits == 999 && fair.report("selftest fairness edge"), "fairness at target");
    fair.add(1000.0, 400.0);
    check(!fair.report("selftest fairness below") && near(fair.worst_early, 600.0), "fairness below target");

    // fairness from a schedule: the equal-weight hand case, 10 cycles late
    fair = new();
    inv[0] = 1;
    inv[1] = 1;
    for (int p = 0; p < 3; p++)
      packet_q.push_back('{id: p, flow: 0, cls: 0, length: 105, arrival: 0, first_beat: 0, last_beat: 14 + 8 * p});
    for (int p = 0; p < 3; p++)
      packet_q.push_back('{id: 10 + p, flow: 1, cls: 0, length: 105, arrival: 0, first_beat: 0, last_beat: 18 + 8 * p});
    packet_q.push_back('{id: 99, flow: 1, cls: 0, length: 105, arrival: 0, first_beat: -1, last_beat: -1});
    fair.add_schedule(packet_q, inv, lists);
    check(fair.total == 6 && fair.hits == 6 && near(fair.worst_late, 10.0) && near(fair.worst_early, 0.0),
          "fairness from a schedule");

    // the same with flow 1 on the lower list, so WFQ sends it first
    fair = new();
    lists[0] = 5;
    lists[1] = 2;
    fair.add_schedule(packet_q, inv, lists);
    check(fair.total == 6 && near(fair.worst_late, 14.0) && near(fair.schedule.departure(10), 4.0) &&
          near(fair.schedule.departure(0), 8.0), "fairness from a schedule, equal tags by list");

    // pacing: one cycle a byte, 100-byte packets due at 0, 100 and 200
    // whatever their departures
    pace = new();
    pace.add(3, 4096, 100, 0, 5);
    pace.add(3, 4096, 100, 0, 110);
    pace.add(3, 4096, 100, 0, 510);
    check(pace.total == 3 && pace.hits == 2 && pace.late == 1 && pace.worst_late == 310, "pacing late");
    check(!pace.report("selftest pacing below"), "pacing below target");
    // 151.5 cycles a packet, kept in 2^-12 cycle: due at 0, 151 and 303
    pace = new();
    pace.add(4, 6144, 101, 0, 0);
    pace.add(4, 6144, 101, 0, 151 - 256);
    pace.add(4, 6144, 101, 0, 303 - 257);
    check(pace.hits == 2 && pace.early == 1 && pace.worst_early == 257 && !pace.report_early("selftest pacing early"),
          "pacing early, interval rounding");
    pace = new();
    pace.add(5, 4096, 100, 0, 0);
    pace.add(5, 4096, 100, 500, 520);
    check(pace.hits == 2 && pace.worst_late == 20 && pace.report("selftest pacing met"),
          "pacing due at arrival");

    // throughput: 105-byte packets every four cycles fill the line, and the
    // window is cut to frame ends at 4 and 400
    thru = new();
    for (int i = 1; i <= 100; i++) thru.add(105, 4 * i);
    check(near(thru.ratio(0, 402), 1.0) && thru.report("selftest throughput full", 0, 402), "throughput full");
    thru = new();
    for (int i = 1; i <= 100; i++) thru.add(105, 5 * i);
    check(near(thru.ratio(0, 500), 0.8) && !thru.report("selftest throughput low", 0, 500), "throughput low");
    thru = new();
    for (int i = 1; i <= 10; i++) thru.add(9216, 295 * i);
    check(near(thru.ratio(200, 3000), 9236.0 * 9.0 / (31.25 * 2655.0)), "throughput window on frame ends");

    // decisions
    rate = new();
    for (int i = 1; i <= 500; i++) rate.add(2 * i);
    check(near(rate.rate(0, 1000), 0.5) && rate.report("selftest decisions full", 0, 1000), "decision rate full");
    rate = new();
    for (int i = 1; i <= 333; i++) rate.add(3 * i);
    check(!rate.report("selftest decisions low", 0, 999), "decision rate low");
  endtask


  // ===========================================================================
  // Tiered discipline, ideal order
  // ===========================================================================
  function automatic agt_sched_packet_t packet(int id, int flow, int length, longint arrival);
    return '{id: id, flow: flow, cls: 0, length: length, arrival: arrival, first_beat: -1, last_beat: -1};
  endfunction

  function automatic bit same_order(int got[$], int expected[$]);
    if (got.size() != expected.size()) return 0;
    foreach (got[i]) if (got[i] != expected[i]) return 0;
    return 1;
  endfunction

  function automatic string show(int ids[$]);
    string text;
    text = "";
    foreach (ids[i]) text = {text, $sformatf(" %0d", ids[i])};
    return text;
  endfunction

  // Flows A (1) and B (2) share tier 0 at weight 1, flow C (3) is alone in
  // tier 1 at weight 1/2. Packet ids are flow x 10 + packet number.
  task automatic test_tier_ideal();
    agt_sched_tier     model;
    agt_sched_packet_t packet_q[$];
    int                got[$];
    int                expected[$];

    packet_q.delete();
    for (int p = 1; p <= 3; p++) begin
      packet_q.push_back(packet(10 + p, 1, 100, 3 * p - 3));
      packet_q.push_back(packet(20 + p, 2, 100, 3 * p - 2));
      packet_q.push_back(packet(30 + p, 3, 100, 3 * p - 1));
    end

    model = new();
    model.set_class(0, 1, 0, RANK_START_TAG);
    model.set_tier(0, 0, 1);
    model.set_tier(0, 1, 2);
    model.set_flow(1, 0, 0);
    model.set_flow(2, 0, 0);
    model.set_flow(3, 0, 1);
    model.ideal_order(packet_q, got);
    expected = '{11, 21, 31, 12, 22, 13, 23, 32, 33};
    check(same_order(got, expected), {"ideal start tag order:", show(got)});

    model.set_class(0, 1, 0, RANK_FINISH_TAG);
    model.ideal_order(packet_q, got);
    expected = '{11, 21, 12, 22, 31, 13, 23, 32, 33};
    check(same_order(got, expected), {"ideal finish tag order:", show(got)});

    // one CONSTANT value: the two lists take turns in PIFO entry order
    model.set_class(0, 1, 0, RANK_CONSTANT, 77);
    model.ideal_order(packet_q, got);
    expected = '{11, 31, 21, 32, 12, 33, 22, 13, 23};
    check(same_order(got, expected), {"ideal constant order:", show(got)});

    // arrival program over two lists
    packet_q.delete();
    packet_q.push_back(packet(11, 1, 100, 0));
    packet_q.push_back(packet(12, 1, 100, 10));
    packet_q.push_back(packet(13, 1, 100, 20));
    packet_q.push_back(packet(31, 3, 100, 5));
    packet_q.push_back(packet(32, 3, 900, 15));
    model.set_class(0, 1, 0, RANK_ARRIVAL);
    model.ideal_order(packet_q, got);
    expected = '{11, 31, 12, 32, 13};
    check(same_order(got, expected), {"ideal arrival order:", show(got)});

    // priority: class 1 at PRIO 6 goes ahead of class 0 at PRIO 1
    packet_q.delete();
    packet_q.push_back(packet(11, 1, 100, 0));
    packet_q.push_back(packet(12, 1, 100, 1));
    packet_q.push_back(packet(41, 4, 100, 2));
    packet_q.push_back(packet(42, 4, 100, 3));
    model.set_class(0, 1, 1, RANK_START_TAG);
    model.set_class(1, 1, 6, RANK_START_TAG);
    model.set_flow(4, 1, 0);
    model.ideal_order(packet_q, got);
    expected = '{41, 42, 11, 12};
    check(same_order(got, expected), {"ideal priority order:", show(got)});

    // Wraparound at the largest weight: flow 6 (tier 0, 8,191) and flow 5
    // (tier 1, 4,095) with 9,216-byte packets, whose spans are a =
    // 37,739,520 and b = 2a + 9,216. Packet j of flow 6 starts at j x b and
    // packet k of flow 5 at k x a, so packet j > 0 of flow 6 leaves between
    // packets 2j and 2j + 1 of flow 5, and packet 0 ties with packet 0 of
    // flow 5 and goes first by list. Start tags pass 2^32 from packet 57 of
    // flow 6 (4,302,830,592) and packet 114 of flow 5.
    packet_q.delete();
    for (int p = 0; p < 120; p++) packet_q.push_back(packet(1000 + p, 5, 9216, p));
    for (int p = 0; p < 60; p++) packet_q.push_back(packet(2000 + p, 6, 9216, 200 + p));
    model = new();
    model.set_class(2, 1, 3, RANK_START_TAG);
    model.set_tier(2, 0, 8191);
    model.set_tier(2, 1, 4095);
    model.set_flow(5, 2, 1);
    model.set_flow(6, 2, 0);
    model.ideal_order(packet_q, got);
    expected = '{2000};
    for (int k = 0; k < 120; k++) begin
      expected.push_back(1000 + k);
      if (k % 2 == 0 && k > 0 && k / 2 < 60) expected.push_back(2000 + k / 2);
    end
    check(same_order(got, expected), {"ideal order across 2^32:", show(got)});
    check(model.ideal_start.size() == 180 && model.ideal_start[2] == 64'd37739520 &&
          model.ideal_start[3] == 64'd75479040 && model.ideal_start[4] == 64'd75488256 &&
          model.ideal_start[172] == 64'd4302830592 && model.ideal_start[179] == 64'd4491002880 &&
          model.ideal_v_binds == 0, "ideal order start tags");

    // V and F_prev carried over program changes: flow 1 in tier 0 at weight
    // 1, flow 2 in tier 1 at 1/4, flow 3 in tier 2 at 1, 100-byte packets
    model = new();
    model.set_class(0, 1, 0, RANK_START_TAG);
    model.set_tier(0, 0, 1);
    model.set_tier(0, 1, 4);
    model.set_tier(0, 2, 1);
    model.set_flow(1, 0, 0);
    model.set_flow(2, 0, 1);
    model.set_flow(3, 0, 2);
    packet_q.delete();
    packet_q.push_back(packet(11, 1, 100, 0));
    packet_q.push_back(packet(21, 2, 100, 1));
    packet_q.push_back(packet(12, 1, 100, 2));
    model.ideal_order(packet_q, got);
    expected = '{11, 21, 12};
    check(same_order(got, expected) && model.ideal_v_of(0) == 100 && model.ideal_fprev_of(1) == 200 &&
          model.ideal_fprev_of(2) == 400, {"ideal order before the carried phases:", show(got)});

    // from V 100: flow 3 starts at V, flows 1 and 2 at their F_prev
    packet_q.delete();
    packet_q.push_back(packet(13, 1, 100, 10));
    packet_q.push_back(packet(22, 2, 100, 11));
    packet_q.push_back(packet(31, 3, 100, 12));
    model.ideal_order(packet_q, got, 1);
    expected = '{31, 13, 22};
    check(same_order(got, expected) && model.ideal_start[0] == 100 && model.ideal_start[1] == 200 &&
          model.ideal_start[2] == 400, {"ideal order carried from V and F_prev:", show(got)});

    // ARRIVAL starts at V 400 and leaves V still
    model.set_class(0, 1, 0, RANK_ARRIVAL);
    packet_q.delete();
    packet_q.push_back(packet(14, 1, 100, 20));
    model.ideal_order(packet_q, got, 1);
    check(model.ideal_start.size() == 1 && model.ideal_start[0] == 400 && model.ideal_v_of(0) == 400 &&
          model.ideal_fprev_of(1) == 500, "ideal order of a time-based program from a carried V");

    // back to START_TAG: flow 1's record is one span ahead of V, flow 3's behind
    model.set_class(0, 1, 0, RANK_START_TAG);
    packet_q.delete();
    packet_q.push_back(packet(15, 1, 100, 30));
    packet_q.push_back(packet(32, 3, 100, 31));
    model.ideal_order(packet_q, got, 1);
    expected = '{32, 15};
    check(same_order(got, expected) && model.ideal_start[0] == 400 && model.ideal_start[1] == 500 &&
          model.ideal_v_of(0) == 500, {"ideal order after a time-based program:", show(got)});
  endtask

  // ===========================================================================
  // Tiered discipline, rule check
  // ===========================================================================
  // Narrow timing bounds make each decision window one cycle wide: a decision
  // sits 10 cycles before its first beat, and a flow is listed 1 or 2 cycles
  // after its arrival or its previous decision.
  function automatic agt_sched_tier narrow_model();
    agt_sched_tier model;
    model = new();
    model.act_min  = 1;
    model.act_max  = 2;
    model.cont_max = 2;
    model.lead_min = 10;
    model.lead_max = 10;
    model.set_class(0, 1, 1, RANK_START_TAG);
    model.set_class(1, 1, 6, RANK_START_TAG);
    model.set_tier(0, 0, 1);
    model.set_tier(0, 1, 8);
    model.set_flow(1, 0, 0);
    model.set_flow(2, 0, 0);
    model.set_flow(3, 0, 1);
    model.set_flow(4, 1, 0);
    model.set_flow(7, 0, 0, 4096);
    return model;
  endfunction

  task automatic test_tier_check();
    agt_sched_tier model;

    // legal FIFO order in one list
    model = narrow_model();
    model.arrive(packet(11, 1, 100, 0));
    model.arrive(packet(21, 2, 100, 1));
    model.arrive(packet(12, 1, 100, 2));
    model.arrive(packet(22, 2, 100, 3));
    model.depart(11, 20);
    model.depart(21, 30);
    model.depart(12, 40);
    model.depart(22, 50);
    check(model.decisions == 4 && model.errors == 0 && model.report("selftest legal fifo"), "rule check legal FIFO");

    // flow 2 listed well after flow 1 but served first
    model = narrow_model();
    model.arrive(packet(11, 1, 100, 0));
    model.arrive(packet(21, 2, 100, 5));
    model.depart(21, 20);
    model.depart(11, 30);
    check(model.errors == 1 && model.errors_by_kind.exists("list order"), "rule check list order");

    // the same with wide activation bounds is a race, so legal
    model = narrow_model();
    model.act_max = 50;
    model.arrive(packet(11, 1, 100, 0));
    model.arrive(packet(21, 2, 100, 5));
    model.depart(21, 70);
    model.depart(11, 80);
    check(model.errors == 0, "rule check activation race");

    // flow 3 in tier 1 holds start tag 0 while flow 1 is sent at 100
    model = narrow_model();
    model.arrive(packet(11, 1, 100, 0));
    model.arrive(packet(12, 1, 100, 0));
    model.arrive(packet(31, 3, 100, 1));
    model.depart(11, 20);
    model.depart(12, 30);
    model.depart(31, 40);
    check(model.errors == 1 && model.errors_by_kind.exists("rank"), "rule check rank");
    model = narrow_model();
    model.arrive(packet(11, 1, 100, 0));
    model.arrive(packet(12, 1, 100, 0));
    model.arrive(packet(31, 3, 100, 1));
    model.depart(11, 20);
    model.depart(31, 30);
    model.depart(12, 40);
    check(model.errors == 0 && model.judged == 3, "rule check rank legal");

    // PACING ranks an unpaced flow by its arrival: flow 3's packet arrived at
    // 50, ahead of flow 1's second packet at 100
    for (int legal = 0; legal < 2; legal++) begin
      model = narrow_model();
      model.set_class(0, 1, 1, RANK_PACING);
      model.arrive(packet(11, 1, 100, 0));
      model.depart(11, 20);
      model.arrive(packet(31, 3, 100, 50));
      model.arrive(packet(12, 1, 100, 100));
      if (legal == 1) begin
        model.depart(31, 200);
        model.depart(12, 210);
        check(model.errors == 0 && model.judged == 3, "rule check PACING of unpaced flows legal");
      end else begin
        model.depart(12, 200);
        model.depart(31, 210);
        check(model.errors == 1 && model.errors_by_kind.exists("rank"), "rule check PACING of unpaced flows");
      end
    end

    // class 1 at PRIO 6 waits while class 0 is served
    model = narrow_model();
    model.arrive(packet(11, 1, 100, 0));
    model.arrive(packet(41, 4, 100, 0));
    model.depart(11, 20);
    model.depart(41, 30);
    check(model.errors == 1 && model.errors_by_kind.exists("priority"), "rule check priority");

    // A minimum rate on class 0 from cycle 5 to 40 may lift it above class 1,
    // so only the decision after the span and the rate lag is judged. A clear
    // without its cycles leaves the span open, so nothing is judged.
    for (int cleared = 0; cleared < 3; cleared++) begin
      model = narrow_model();
      model.set_class(0, 1, 1, RANK_START_TAG, 0, 1000, 0, 3, 5);
      if (cleared == 1) model.set_class(0, 1, 1, RANK_START_TAG, 0, 0, 0, 38, 40);
      if (cleared == 2) model.set_class(0, 1, 1, RANK_START_TAG, 0, 0, 0);
      model.arrive(packet(11, 1, 100, 0));
      model.arrive(packet(12, 1, 100, 0));
      model.arrive(packet(41, 4, 100, 0));
      model.depart(11, 20);
      model.depart(12, 40 + model.rate_lag + 11);
      if (cleared == 1)
        check(model.errors == 1 && model.errors_by_kind.exists("priority") && model.judged == 1,
              "rule check priority after the minimum rate is cleared");
      else if (cleared == 2)
        check(model.errors == 0 && model.judged == 0, "rule check minimum rate cleared without its cycles");
      else
        check(model.errors == 0 && model.judged == 0, "rule check minimum rate in force");
    end
    model = narrow_model();
    model.set_class(0, 1, 1, RANK_START_TAG, 0, 1000, 0, 3, 5);
    model.set_class(0, 1, 1, RANK_START_TAG, 0, 0, 0, 38, 40);
    model.arrive(packet(11, 1, 100, 0));
    model.arrive(packet(41, 4, 100, 0));
    model.depart(11, 40 + model.rate_lag + 10);
    check(model.errors == 0 && model.judged == 0, "rule check decision within the rate lag");

    // paused, class 1 may wait but may not be chosen
    model = narrow_model();
    model.pause(0, 8'b0000_0010);
    model.arrive(packet(11, 1, 100, 0));
    model.arrive(packet(41, 4, 100, 0));
    model.depart(11, 20);
    model.depart(41, 30);
    check(model.errors == 1 && model.errors_by_kind.exists("paused"), "rule check paused");
    model = narrow_model();
    model.pause(0, 8'b0000_0010);
    model.pause(25, 8'b0000_0000);
    model.arrive(packet(11, 1, 100, 0));
    model.arrive(packet(41, 4, 100, 0));
    model.depart(11, 20);
    model.depart(41, 50);
    check(model.errors == 0, "rule check pause released");

    // paced at one cycle a byte: eligible at 10 + 1000, released 256 early at most
    model = narrow_model();
    model.arrive(packet(71, 7, 1000, 0));
    model.arrive(packet(72, 7, 1000, 0));
    model.depart(71, 20);
    model.depart(72, 100);
    check(model.errors == 1 && model.errors_by_kind.exists("early"), "rule check paced early");
    model = narrow_model();
    model.arrive(packet(71, 7, 1000, 0));
    model.arrive(packet(72, 7, 1000, 0));
    model.depart(71, 20);
    model.depart(72, 1020);
    check(model.errors == 0, "rule check paced on time");

    // six lists become non-empty at once; within two slots a list beyond the
    // four waiting may still be passed over, with two lists it may not
    for (int lists = 2; lists <= 6; lists += 4) begin
      model = narrow_model();
      model.entry_max = 0;
      for (int t = 0; t < 6; t++) begin
        model.set_tier(0, 8 + t, 1);
        model.set_flow(60 + t, 0, 8 + t);
      end
      model.arrive(packet(600, 60, 100, 0));
      model.arrive(packet(601, 60, 100, 0));
      for (int t = 1; t < lists; t++) model.arrive(packet(600 + 10 * t, 60 + t, 100, 0));
      model.depart(600, 12);
      model.depart(601, 14);
      if (lists == 2)
        check(model.errors == 1 && model.errors_by_kind.exists("rank"), "rule check two lists waiting");
      else
        check(model.errors == 0 && model.excused_by_kind.size() == 1, "rule check six lists waiting");
    end

    // a paused class 1 list may take the push ahead of list 9
    model = narrow_model();
    model.entry_max = 0;
    model.set_tier(0, 8, 1);
    model.set_tier(0, 9, 1);
    model.set_flow(60, 0, 8);
    model.set_flow(61, 0, 9);
    model.pause(0, 8'b0000_0010);
    model.arrive(packet(41, 4, 100, 0));
    model.arrive(packet(600, 60, 100, 0));
    model.arrive(packet(601, 60, 100, 0));
    model.arrive(packet(610, 61, 100, 0));
    model.depart(600, 12);
    model.depart(601, 14);
    check(model.errors == 0 && model.excused_by_kind.size() == 1, "rule check ineligible list ahead");

    // A pause of class 0 that ends inside the window excuses no pass-over
    // of one class 0 list by another, because the class was eligible at the
    // decision
    model = narrow_model();
    model.entry_max = 0;
    model.set_tier(0, 8, 1);
    model.set_tier(0, 9, 1);
    model.set_flow(60, 0, 8);
    model.set_flow(61, 0, 9);
    model.pause(0, 8'b0000_0001);
    model.pause(5, 8'b0000_0000);
    model.arrive(packet(600, 60, 100, 0));
    model.arrive(packet(601, 60, 100, 0));
    model.arrive(packet(610, 61, 100, 0));
    model.depart(600, 20);
    model.depart(601, 22);
    check(model.errors == 1 && model.errors_by_kind.exists("rank") && model.excused_by_kind.size() == 0,
          "rule check list of the chosen class after its release");

    // equal start tags: list 0 goes ahead of list 1 under a tag program, and
    // either goes first under CONSTANT
    for (int constant = 0; constant < 2; constant++)
      for (int swapped = 0; swapped < 2; swapped++) begin
        model = narrow_model();
        model.set_tier(0, 1, 1);
        if (constant == 1) model.set_class(0, 1, 1, RANK_CONSTANT, 5);
        model.arrive(packet(11, 1, 100, 0));
        model.arrive(packet(31, 3, 100, 0));
        model.depart(swapped ? 31 : 11, 20);
        model.depart(swapped ? 11 : 31, 30);
        if (constant == 0 && swapped == 1)
          check(model.errors == 1 && model.errors_by_kind.exists("tie"), "rule check equal tags out of list order");
        else
          check(model.errors == 0 && model.judged == 2,
                $sformatf("rule check equal keys, %s, list %0d first", constant ? "constant" : "start tag", swapped));
      end

    // V moves at the first beat. Flow 8 (tier 3) is ranked after the
    // decision of packet 32 and before its first beat, so it starts at 400,
    // the start tag of packet 52, and goes ahead of flow 2 (tier 0), ranked
    // after that beat at 800.
    for (int swapped = 0; swapped < 2; swapped++) begin
      model = narrow_model();
      model.v_latency = 2;
      model.set_tier(0, 2, 4);
      model.set_tier(0, 3, 1);
      model.set_flow(5, 0, 2);
      model.set_flow(8, 0, 3);
      model.arrive(packet(31, 3, 100, 0));
      model.arrive(packet(32, 3, 100, 0));
      model.arrive(packet(51, 5, 100, 0));
      model.arrive(packet(52, 5, 100, 0));
      model.depart(31, 20);
      model.depart(51, 30);
      model.depart(52, 40);
      model.arrive(packet(81, 8, 100, 43));
      model.depart(32, 50);
      model.arrive(packet(21, 2, 100, 53));
      model.depart(swapped ? 21 : 81, 80);
      model.depart(swapped ? 81 : 21, 90);
      if (swapped)
        check(model.errors == 1 && model.errors_by_kind.exists("rank"), "rule check V at the first beat, error");
      else
        check(model.errors == 0 && model.judged == 6, "rule check V at the first beat, legal");
    end

    // per-flow order and unknown packets
    model = narrow_model();
    model.arrive(packet(11, 1, 100, 0));
    model.arrive(packet(12, 1, 100, 1));
    model.depart(12, 20);
    model.depart(99, 30);
    check(model.errors == 2 && model.errors_by_kind.exists("flow order") &&
          model.errors_by_kind.exists("unknown") && !model.report("selftest broken"), "rule check flow order");
  endtask

  // ===========================================================================
  // Tiered discipline, V of the time cycle
  // ===========================================================================
  // Reset is at cycle 0 and traffic starts at 200. Flow 1 sends packet 11
  // and goes idle at F_prev 100. Packets 12 (flow 1) and 81 (flow 8, tier 3)
  // arrive at delay + 225 and are ranked exactly delay cycles later. Packet
  // 32 of flow 3, start tag 800, reaches the wire in between, so that V is
  // 800 from 10 cycles after the last merge cycle. With V of the time cycle
  // packets 12 and 81 start at 100 and 0, and with V of the ranking cycle
  // both start at 800, when list 0 goes first.
  function automatic agt_sched_tier time_cycle_record(int delay, int merge, bit flow_8_first);
    agt_sched_tier model;
    longint        at;
    at                = delay + 225;
    model             = narrow_model();
    model.reset_cycle = 0;
    model.act_min     = delay + 2;
    model.act_max     = delay + 2;
    model.merge_max   = merge;
    model.set_tier(0, 3, 1);
    model.set_flow(8, 0, 3);
    model.arrive(packet(11, 1, 100, 200));
    model.arrive(packet(31, 3, 100, 200));
    model.arrive(packet(32, 3, 100, 200));
    model.depart(11, delay + 220);
    model.arrive(packet(12, 1, 100, at));
    model.arrive(packet(81, 8, 100, at));
    model.depart(31, delay + 230);
    model.depart(32, at + merge + 8);
    model.depart(flow_8_first ? 81 : 12, at + delay + 20);
    model.depart(flow_8_first ? 12 : 81, at + delay + 30);
    return model;
  endfunction

  task automatic test_tier_time_cycle();
    agt_sched_tier model;

    // ranked 60 cycles after arrival, V moved after the last merge cycle
    model = time_cycle_record(60, 48, 1);
    check(model.decisions == 5 && model.errors == 0 && model.judged == 5,
          $sformatf("time cycle V: ranks on V of the time cycle pass, %0d errors", model.errors));
    model = time_cycle_record(60, 48, 0);
    check(model.errors == 1 && model.errors_by_kind.exists("rank"),
          $sformatf("time cycle V: ranks on V of the ranking cycle flagged, %0d errors", model.errors));

    // 127 cycles is the oldest time cycle kept, and 128 falls back
    for (int delay = 127; delay <= 128; delay++)
      for (int flow_8_first = 0; flow_8_first < 2; flow_8_first++) begin
        model = time_cycle_record(delay, 0, flow_8_first);
        if (delay == 127 && flow_8_first)
          check(model.errors == 0, "time cycle V: 127 cycles old, V of the time cycle");
        else if (delay == 127)
          check(model.errors == 1 && model.errors_by_kind.exists("rank"),
                "time cycle V: 127 cycles old, V of the ranking cycle flagged");
        else if (flow_8_first)
          check(model.errors == 1 && model.errors_by_kind.exists("tie"),
                "time cycle V: 128 cycles old, V of the time cycle flagged");
        else
          check(model.errors == 0, "time cycle V: 128 cycles old, V of the ranking cycle");
      end

    // Weights of 8,191 on tiers 0 and 1, so a 9,216-byte packet spans
    // 75,488,256. Flows 1 and 3 take turns from tag 0, list 0 first, and
    // flow 1's fifteenth packet is 4,096 bytes, which leaves its F_prev at
    // 1,090,385,920. Packet 315 takes V from 1,056,835,584 to 1,132,323,840
    // across 2^30 between the arrival of packets 115 and 82 at 420 and their
    // rank at 520, so both start at 1,132,323,840 and list 0 goes first.
    // Without the lap rule 115 would start at its F_prev, behind 82 at
    // 1,056,835,584.
    for (int flow_8_first = 0; flow_8_first < 2; flow_8_first++) begin
      model             = narrow_model();
      model.reset_cycle = 0;
      model.act_min     = 102;
      model.act_max     = 102;
      model.merge_max   = 0;
      model.set_tier(0, 0, 8191);
      model.set_tier(0, 1, 8191);
      model.set_tier(0, 3, 1);
      model.set_flow(8, 0, 3);
      for (int k = 0; k < 15; k++) model.arrive(packet(100 + k, 1, (k < 14) ? 9216 : 4096, 0));
      for (int k = 0; k < 16; k++) model.arrive(packet(300 + k, 3, 9216, 0));
      for (int k = 0; k < 15; k++) begin
        model.depart(100 + k, 120 + 20 * k);
        model.depart(300 + k, 130 + 20 * k);
      end
      model.arrive(packet(115, 1, 100, 420));
      model.arrive(packet(82, 8, 100, 420));
      model.depart(315, 450);
      model.depart(flow_8_first ? 82 : 115, 550);
      model.depart(flow_8_first ? 115 : 82, 560);
      if (flow_8_first)
        check(model.errors == 1 && model.errors_by_kind.exists("tie"), "time cycle V: lap crossed, time cycle flagged");
      else
        check(model.errors == 0 && model.judged == 33 && model.v_low(0) == 64'd1132323840,
              "time cycle V: lap crossed, V of the ranking cycle");
    end
  endtask

  // ===========================================================================
  // Tiered discipline, start tag limit and PIFO window
  // ===========================================================================
  // Flow 1 (X, tier 0 at 8,191) and flow 3 (Y, tier 1 at 6,144) of a
  // START_TAG class have their head packets flushed while nothing of the
  // class is sent, so V stays 0 and each empty decision leaves F_prev one
  // span further on. X's 16,383-byte spans of 134,193,153 start at 0,
  // 134,193,153, 268,386,306 and 402,579,459, which is 73,725 inside the
  // limit of 402,653,184, and leave F_prev at 536,772,612. Y's eight 8,192-
  // byte spans of 50,331,648 leave F_prev at 402,653,184, exactly the limit.
  // X's next packet is then taken at the limit, equal to Y's, and goes first
  // by list. With one span of X fewer its F_prev of 402,579,459 is kept, and
  // X goes first by rank.
  function automatic agt_sched_tier flushed_chain(int x_spans, bit y_first);
    agt_sched_tier model;
    longint        at;
    model = narrow_model();
    model.set_tier(0, 0, 8191);
    model.set_tier(0, 1, 6144);
    at = 0;
    for (int k = 0; k < x_spans; k++) begin
      model.arrive(packet(100 + k, 1, 16383, at));
      model.discard(100 + k, at + 10, at + 10);
      at += 20;
    end
    for (int k = 0; k < 8; k++) begin
      model.arrive(packet(300 + k, 3, 8192, at));
      model.discard(300 + k, at + 10, at + 10);
      at += 20;
    end
    check(model.v_low(0) == 0 && model.v_high(0) == 0 && model.errors == 0,
          $sformatf("start tag limit: %0d empty decisions leave V at 0", x_spans + 8));
    model.arrive(packet(199, 1, 100, at));
    model.arrive(packet(399, 3, 100, at));
    model.depart(y_first ? 399 : 199, at + 20);
    model.depart(y_first ? 199 : 399, at + 30);
    return model;
  endfunction

  task automatic test_tier_limit();
    agt_sched_tier model;
    longint        v;

    // the rules at their edges, with V past 2^32
    model = new();
    v     = 64'd5000000000;
    check(model.limit_start(v + 64'd402653184, v) == v + 64'd402653184 &&
          model.limit_start(v + 64'd402653185, v) == v + 64'd402653184 &&
          model.limit_start(v - 64'd7, v) == v - 64'd7 &&
          model.limit_start(v + 64'd4000000000, v) == v + 64'd402653184, "start tag limit at its edge");
    check(model.window_value(v - 64'd1073741824, v) == v - 64'd1073741824 &&
          model.window_value(v - 64'd1073741825, v) == v - 64'd1073741824 &&
          model.window_value(v + 64'd536870911, v) == v + 64'd536870911 &&
          model.window_value(v + 64'd536870912, v) == v + 64'd536870911 &&
          model.window_value(v + 64'd12, v) == v + 64'd12, "PIFO window at its edges");

    // taken at the limit, equal to a tag exactly at it
    model = flushed_chain(4, 0);
    check(model.decisions == 14 && model.errors == 0 && model.v_low(0) == 64'd402653184 &&
          model.v_high(0) == 64'd402653184,
          $sformatf("start tag limit: X at the limit goes first by list (%0d errors, V %0d)", model.errors,
                    model.v_low(0)));
    model = flushed_chain(4, 1);
    check(model.errors == 1 && model.errors_by_kind.exists("tie"), "start tag limit: Y first is out of list order");

    // kept just inside the limit
    model = flushed_chain(3, 1);
    check(model.errors == 1 && model.errors_by_kind.exists("rank"), "start tag limit: Y first behind X's kept tag");
    model = flushed_chain(3, 0);
    check(model.errors == 0 && model.v_low(0) == 64'd402653184, "start tag limit: X first at its kept tag");
  endtask

  // ===========================================================================
  // Tiered discipline, timed run
  // ===========================================================================
  // Packet 32 (start tag 800) is decided at cycle 2 and starts on the wire at
  // cycle 10. Flow 1 activates at cycle 3, before that beat, so it starts at
  // 0, and flow 2 activates at cycle 30 at 800.
  task automatic test_tier_run();
    agt_sched_tier     model;
    agt_sched_tier_run run;
    agt_sched_packet_t packet_q[$];
    int                expected[$];

    model = new();
    model.set_class(0, 1, 0, RANK_START_TAG);
    model.set_tier(0, 0, 1);
    model.set_tier(0, 1, 8);
    model.set_flow(1, 0, 0);
    model.set_flow(2, 0, 0);
    model.set_flow(3, 0, 1);
    packet_q.push_back(packet(31, 3, 100, 0));
    packet_q.push_back(packet(32, 3, 100, 0));
    packet_q.push_back(packet(11, 1, 100, 3));
    packet_q.push_back(packet(21, 2, 100, 30));
    run = new(model);
    run.v_latency = 2;
    check(run.run(packet_q), "timed run ends");
    expected = '{31, 32, 11, 21};
    check(same_order(run.order, expected), {"timed run order:", show(run.order)});
    check(run.decided_at[32] == 2 && run.result[1].first_beat == 10,
          $sformatf("timed run packet 32 decided at %0d, first beat at %0d", run.decided_at[32],
                    run.result[1].first_beat));
    check(run.start_of[11] == 0 && run.start_of[21] == 800,
          $sformatf("timed run V at the first beat: start tags %0d and %0d", run.start_of[11], run.start_of[21]));

    // Appended 20 cycles after arrival, packet 11 (arrival 20) takes V of its
    // arrival, before packet 32 moves it to 800, and packet 21 (arrival 60)
    // takes 800. Appended 130 cycles after, both take V of the append.
    packet_q.delete();
    packet_q.push_back(packet(31, 3, 100, 0));
    packet_q.push_back(packet(32, 3, 100, 0));
    packet_q.push_back(packet(11, 1, 100, 20));
    packet_q.push_back(packet(21, 2, 100, 60));
    model.reset_cycle = -200;
    for (int latency = 20; latency <= 130; latency += 110) begin
      run             = new(model);
      run.v_latency   = 2;
      run.act_latency = latency;
      check(run.run(packet_q) && run.start_of[32] == 800 && run.start_of[11] == ((latency == 20) ? 0 : 800) &&
            run.start_of[21] == 800,
            $sformatf("timed run V of the time cycle, appended %0d cycles late: start tags %0d and %0d, V 800 from %0d",
                      latency, run.start_of[11], run.start_of[21], run.result[1].first_beat + 2));
    end
    model.reset_cycle = agt_sched_tier::NO_CYCLE;

    // equal start tags in two lists: list 0 first although list 1 entered first
    packet_q.delete();
    packet_q.push_back(packet(31, 3, 100, 0));
    packet_q.push_back(packet(11, 1, 100, 0));
    model.set_tier(0, 1, 1);
    run = new(model);
    run.budget_beats = 0;
    expected = '{11, 31};
    check(run.run(packet_q) && same_order(run.order, expected), {"timed run equal tags:", show(run.order)});
    model.set_class(0, 1, 0, RANK_CONSTANT, 9);
    run = new(model);
    run.budget_beats = 0;
    expected = '{31, 11};
    check(run.run(packet_q) && same_order(run.order, expected), {"timed run equal constants:", show(run.order)});
  endtask

  // ===========================================================================
  // Scenarios on the stand-in block
  // ===========================================================================
  // Each scenario gets a fresh stand-in, as a top-level test gets a block
  // fresh from reset. Sizes are cut down to keep the run short.
  task automatic run_scenario(agt_sched_scenario scenario, bit expect_pass);
    scenario.run();
    scenario.summary();
    check(scenario.passed() == expect_pass,
          $sformatf("scenario %s %s on the %s stand-in", scenario.name,
                    expect_pass ? "passes" : "fails", expect_pass ? "conforming" : "faulty"));
  endtask

  task automatic test_scenarios(longint unsigned seed);
    tb_sched_mock_env         env;
    agt_sched_rate_test       rate;
    agt_sched_throughput_test thru;
    agt_sched_fairness_test   fair;
    agt_sched_pacing_test     pace;

    env  = new();
    rate = new("mock rate 64 B one list", env, 64, 1, seed);
    rate.flows   = 16;
    rate.packets = 24;
    run_scenario(rate, 1);
    env  = new();
    rate = new("mock rate 65 B two lists", env, 65, 2, seed);
    rate.flows   = 16;
    rate.packets = 24;
    run_scenario(rate, 1);

    env  = new();
    thru = new("mock throughput 1518 B", env, 1518, seed);
    thru.flows   = 200;
    thru.warmup  = 2000;
    thru.measure = 8000;
    run_scenario(thru, 1);
    env  = new();
    thru = new("mock throughput IMIX", env, 0, seed);
    thru.flows   = 200;
    thru.warmup  = 2000;
    thru.measure = 8000;
    run_scenario(thru, 1);

    env  = new();
    fair = new("mock fairness uniform", env, DIST_UNIFORM, 0, seed);
    fair.flows  = 64;
    fair.cycles = 20000;
    run_scenario(fair, 1);
    // The on-off figure is the cost of V being the last start tag, so it is
    // reported here without an expectation.
    env  = new();
    fair = new("mock fairness bimodal on-off", env, DIST_BIMODAL, 1, seed);
    fair.flows  = 64;
    fair.cycles = 20000;
    fair.run();
    fair.summary();
    check(fair.meter.total > 500 && fair.model.errors == 0, "on-off fairness measured, tier rules kept");

    begin
      agt_sched_late_flow_test late;
      agt_sched_wrap_test      wrap;
      agt_sched_pause_test     hold;
      agt_sched_horizon_test   horizon;
      agt_sched_refusal_test   refusal;

      env  = new();
      late = new("mock late flow", env, seed);
      run_scenario(late, 1);
      env  = new();
      wrap = new("mock wraparound", env, seed);
      run_scenario(wrap, 1);
      env  = new();
      hold = new("mock pause", env, seed);
      hold.warmup = 3000;
      run_scenario(hold, 1);
      env  = new();
      pace = new("mock pacing", env, seed);
      pace.flows  = 8;
      pace.cycles = 30000;
      run_scenario(pace, 1);
      env     = new();
      horizon = new("mock horizon", env, seed);
      run_scenario(horizon, 1);
      env     = new();
      refusal = new("mock refusal", env, seed);
      run_scenario(refusal, 1);

      // order of equal ranks, and stand-ins that break it
      begin
        agt_sched_tie_test tie;
        int                programs[3] = '{RANK_START_TAG, RANK_FINISH_TAG, RANK_CONSTANT};
        foreach (programs[p]) begin
          env = new();
          tie = new($sformatf("mock tie, program %0d", programs[p]), env, programs[p], seed);
          run_scenario(tie, 1);
        end
        env       = new();
        env.fault = 3;
        tie       = new("tie in entry order", env, RANK_START_TAG, seed);
        run_scenario(tie, 0);
        check(tie.model.errors_by_kind.exists("tie"), "tie in entry order breaks the tie rule");
        env       = new();
        env.fault = 4;
        tie       = new("constant in list order", env, RANK_CONSTANT, seed);
        run_scenario(tie, 0);
      end

      // ranks ignored
      env       = new();
      env.fault = 1;
      wrap      = new("faulty wraparound", env, seed);
      run_scenario(wrap, 0);
      check(wrap.model.errors_by_kind.exists("rank"), "faulty wraparound breaks the rank rule");
      env       = new();
      env.fault = 2;
      wrap      = new("no lap count wraparound", env, seed);
      run_scenario(wrap, 0);
      env       = new();
      env.fault = 1;
      fair      = new("faulty fairness", env, DIST_DECREASING, 0, seed);
      fair.flows  = 64;
      fair.cycles = 20000;
      run_scenario(fair, 0);
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    agt_sched_random rng;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    $display("[tb] seed %0d", seed);

    test_wfq_hand();
    test_wfq_random(rng);
    test_pmedian(rng);
    test_demand(rng);
    test_meters();
    test_tier_ideal();
    test_tier_check();
    test_tier_time_cycle();
    test_tier_limit();
    test_tier_run();
    test_scenarios(seed);

    if (failures == 0 && checks > 0) $display("[tb] PASS: %0d checks", checks);
    else $fatal(1, "[tb] FAIL: %0d of %0d checks failed", failures, checks);
    $finish;
  end

endmodule
