// =============================================================================
// agt_sched_scenario.svh : top-level scheduling scenarios
// =============================================================================

// -----------------------------------------------------------------------------
// Environment handle
// -----------------------------------------------------------------------------
// The testbench extends this class over its own register tasks, drivers and
// MAC model. Times are testbench cycles of i_clk.
virtual class agt_sched_env;
  // CLASS_CFG and the class shapers through agt_class; pool settings are the
  // testbench's own defaults
  pure virtual task set_class(int cls, bit enable, int prio, bit lossless, int rank,
                              longint const_value, int min_rate, int max_rate, int max_burst,
                              output bit pslverr);
  pure virtual task set_tier(int cls, int tier, int inv_weight);
  pure virtual task set_flow(int flow, int cls, int tier, int pace_interval);
  pure virtual task apb_write(int address, int data, output bit pslverr);
  pure virtual task apb_read(int address, output int data, output bit pslverr);

  // queues one packet on a source driver and returns at once with its id
  pure virtual task send(int flow, int cls, int length, output int id);
  pure virtual task set_pause(bit [7:0] mask);
  // 1: the MAC model takes a beat every cycle, 0: it drains at 100 GbE
  pure virtual task set_mac_full_rate(bit full);
  pure virtual task wait_cycles(int cycles);
  pure virtual function longint now();

  // Every packet sent since clear_record(): arrival is the cycle its last beat
  // was accepted at the source port, first_beat and last_beat the cycles of
  // its beats at the MAC, each -1 until it happens.
  pure virtual function void record(ref agt_sched_packet_t packets[$]);
  pure virtual function void clear_record();
endclass

// -----------------------------------------------------------------------------
// Scenario base
// -----------------------------------------------------------------------------
virtual class agt_sched_scenario;
  string           name;
  agt_sched_env    env;
  agt_sched_tier   model;
  agt_sched_random rng;
  longint unsigned seed;
  int              checks;
  int              failures;
  string           failed[$];
  int              drain_timeout = 400000;
  protected int    flow_cls[int];
  protected int    flow_inv[int];
  protected int    flow_list[int];

  function new(string name, agt_sched_env env, longint unsigned seed = 1);
    this.name = name;
    this.env  = env;
    this.seed = seed;
    rng       = new(seed);
    model     = new();
  endfunction

  pure virtual task run();

  function bit passed();
    return checks > 0 && failures == 0;
  endfunction

  function void check(bit ok, string text);
    checks++;
    if (!ok) begin
      failures++;
      failed.push_back(text);
      $display("[sched] %s: check failed: %s", name, text);
    end
  endfunction

  // The failed checks in the order they were made
  function string failed_text();
    string text = "";
    foreach (failed[i]) text = (i == 0) ? failed[i] : {text, ", ", failed[i]};
    return text;
  endfunction

  function void summary();
    $display("[sched] %-28s %0d checks, %0d failed", name, checks, failures);
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration, mirrored into the tiered model
  // ---------------------------------------------------------------------------
  protected task configure_class(int cls, int prio, int rank, bit lossless = 1,
                                 longint const_value = 0, int min_rate = 0,
                                 int max_rate = 0, int max_burst = 0);
    bit     pslverr;
    longint from;
    from = env.now();
    env.set_class(cls, 1, prio, lossless, rank, const_value, min_rate, max_rate, max_burst, pslverr);
    check(!pslverr, $sformatf("class %0d configuration accepted", cls));
    model.set_class(cls, 1, prio, rank, const_value, min_rate, max_rate, from, env.now());
  endtask

  protected task release_class(int cls);
    bit     pslverr;
    longint from;
    from = env.now();
    env.set_class(cls, 0, 0, 0, RANK_START_TAG, 0, 0, 0, 0, pslverr);
    model.set_class(cls, 0, 0, RANK_START_TAG, 0, 0, 0, from, env.now());
  endtask

  protected task configure_tier(int cls, int tier, int inv);
    env.set_tier(cls, tier, inv);
    model.set_tier(cls, tier, inv);
  endtask

  protected task configure_flow(int flow, int cls, int tier, int pace_interval = 0);
    env.set_flow(flow, cls, tier, pace_interval);
    model.set_flow(flow, cls, tier, pace_interval);
    flow_cls[flow]  = cls;
    flow_inv[flow]  = model.inv_weight[cls][tier];
    flow_list[flow] = model.list_of(flow);
  endtask

  protected task pause(bit [7:0] mask);
    env.set_pause(mask);
    model.pause(env.now(), mask);
  endtask

  protected task send(int flow, int length, output int id);
    env.send(flow, flow_cls[flow], length, id);
  endtask

  // ---------------------------------------------------------------------------
  // Draws from the seed
  // ---------------------------------------------------------------------------
  // Seed 1 runs the hand-written stimulus of a directed scenario, so it takes
  // the written value and draws nothing. Any other seed draws from lo to hi.
  protected function int seeded(int written, int lo, int hi);
    return (seed == 1) ? written : rng.range(lo, hi);
  endfunction

  // count distinct values from lo to hi, in the order drawn
  protected function void draw_distinct(int count, int lo, int hi, ref int values[$]);
    int pick;
    bit used[int];
    values.delete();
    while (values.size() < count) begin
      pick = rng.range(lo, hi);
      if (used.exists(pick)) continue;
      used[pick] = 1;
      values.push_back(pick);
    end
  endfunction

  protected function void shuffle(ref int values[$]);
    int other, value;
    for (int i = values.size() - 1; i > 0; i--) begin
      other         = rng.range(0, i);
      value         = values[i];
      values[i]     = values[other];
      values[other] = value;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Waiting
  // ---------------------------------------------------------------------------
  protected task wait_arrived(int count, int timeout = 200000);
    agt_sched_packet_t packets[$];
    int                arrived;
    for (int waited = 0; waited < timeout; waited += 64) begin
      env.record(packets);
      arrived = 0;
      foreach (packets[i]) if (packets[i].arrival >= 0) arrived++;
      if (arrived >= count) return;
      env.wait_cycles(64);
    end
    check(0, $sformatf("%0d packets arrived within %0d cycles", count, timeout));
  endtask

  // Waits until nothing more leaves for 4,096 cycles.
  protected task wait_drained();
    agt_sched_packet_t packets[$];
    int                left, previous, quiet;
    previous = -1;
    quiet    = 0;
    for (int waited = 0; waited < drain_timeout; waited += 256) begin
      env.record(packets);
      left = 0;
      foreach (packets[i]) if (packets[i].last_beat >= 0) left++;
      if (left == packets.size()) return;
      quiet    = (left == previous) ? quiet + 256 : 0;
      previous = left;
      if (quiet >= 4096) return;
      env.wait_cycles(256);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Offered load
  // ---------------------------------------------------------------------------
  // Sends at bytes_per_cycle for the given cycles, each packet to a flow drawn
  // by weight. Lengths come from profile: a positive value is one length, 0 is
  // simple IMIX (64, 576 and 1,518 bytes at 7:4:1), -1 is 64 to 1,518 bytes.
  protected task offer(int flows[$], real weights[$], real bytes_per_cycle, int cycles,
                       int profile);
    real total, credit, pick;
    int  flow, length, id;
    total = 0.0;
    foreach (weights[i]) total += weights[i];
    credit = 0.0;
    length = draw_length(profile);
    repeat (cycles) begin
      credit += bytes_per_cycle;
      while (credit >= real'(length)) begin
        pick = rng.uniform() * total;
        flow = flows[flows.size() - 1];
        foreach (weights[i]) begin
          if (pick < weights[i]) begin
            flow = flows[i];
            break;
          end
          pick -= weights[i];
        end
        send(flow, length, id);
        credit -= real'(length);
        length  = draw_length(profile);
      end
      env.wait_cycles(1);
    end
  endtask

  protected function int draw_length(int profile);
    int pick;
    if (profile > 0) return profile;
    if (profile < 0) return rng.range(64, 1518);
    pick = rng.range(0, 11);
    return (pick < 7) ? 64 : (pick < 11) ? 576 : 1518;
  endfunction

  // ---------------------------------------------------------------------------
  // Replay into the rule check
  // ---------------------------------------------------------------------------
  // Only packets that left are replayed, so call it once traffic has drained.
  protected function void replay(agt_sched_packet_t packets[$]);
    longint key_q[$];
    int     event_q[$];
    int     sorted[$];
    foreach (packets[i]) begin
      if (packets[i].first_beat < 0) continue;
      key_q.push_back(packets[i].arrival * 2 + 1);
      event_q.push_back(i);
      key_q.push_back(packets[i].first_beat * 2);
      event_q.push_back(-1 - i);
    end
    agt_sched_sort_index(key_q, sorted);
    foreach (sorted[n]) begin
      if (event_q[sorted[n]] >= 0) model.arrive(packets[event_q[sorted[n]]]);
      else model.depart(packets[-1 - event_q[sorted[n]]].id,
                        packets[-1 - event_q[sorted[n]]].first_beat);
    end
  endfunction

  // packets that left, in order of their first beat
  protected function void departures(agt_sched_packet_t packets[$], ref agt_sched_packet_t sent[$]);
    longint key_q[$];
    int     index_q[$], sorted[$];
    sent.delete();
    foreach (packets[i]) if (packets[i].first_beat >= 0) begin
      key_q.push_back(packets[i].first_beat);
      index_q.push_back(i);
    end
    agt_sched_sort_index(key_q, sorted);
    foreach (sorted[n]) sent.push_back(packets[index_q[sorted[n]]]);
  endfunction

  protected function void check_ideal(agt_sched_packet_t packets[$]);
    agt_sched_packet_t sent[$];
    int                ideal[$];
    int                first_difference;
    model.ideal_order(packets, ideal);
    departures(packets, sent);
    first_difference = -1;
    foreach (ideal[i])
      if (i >= sent.size() || sent[i].id != ideal[i]) begin
        first_difference = i;
        break;
      end
    check(sent.size() == ideal.size() && first_difference < 0,
          $sformatf("departure order equals the ideal tiered order (%0d of %0d sent, first difference at %0d, V ahead of F_prev in %0d ranks)",
                    sent.size(), ideal.size(), first_difference, model.ideal_v_binds));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Decision rate, 64 and 65 bytes, one or two lists
// -----------------------------------------------------------------------------
// All flows are loaded while their class is paused, then served by a MAC that
// takes a beat every cycle.
class agt_sched_rate_test extends agt_sched_scenario;
  int length;
  int lists;
  int flows   = 64;
  int packets = 48;
  agt_sched_decision_rate rate;

  function new(string name, agt_sched_env env, int length, int lists, longint unsigned seed = 1);
    super.new(name, env, seed);
    this.length = length;
    this.lists  = lists;
    rate        = new();
  endfunction

  virtual task run();
    agt_sched_packet_t record_q[$], sent[$];
    int                id, from, till;

    configure_class(0, 0, RANK_START_TAG);
    configure_tier(0, 0, 64);
    configure_tier(0, 1, 64);
    for (int f = 0; f < flows; f++) configure_flow(f, 0, (lists == 2) ? f % 2 : 0);
    env.clear_record();
    pause(8'h01);
    for (int p = 0; p < packets; p++)
      for (int f = 0; f < flows; f++) send(f, length, id);
    wait_arrived(flows * packets);
    env.set_mac_full_rate(1);
    pause(8'h00);
    wait_drained();
    env.set_mac_full_rate(0);

    env.record(record_q);
    departures(record_q, sent);
    check(sent.size() == flows * packets, $sformatf("%0d of %0d packets sent", sent.size(), flows * packets));
    foreach (sent[i]) rate.add(sent[i].first_beat);
    if (sent.size() >= 10) begin
      from = sent.size() / 10;
      till = sent.size() - 1 - sent.size() / 10;
      check(rate.report(name, sent[from].first_beat, sent[till].first_beat), "decision rate");
    end
    check_ideal(record_q);
    replay(record_q);
    check(model.report(name), "tier rules");
    release_class(0);
  endtask
endclass

// -----------------------------------------------------------------------------
// Throughput sweep
// -----------------------------------------------------------------------------
// 2,000 flows over 32 tiers of one lossy class, 200 Gb/s offered, MAC at
// 100 GbE. Drops are expected and not checked here.
class agt_sched_throughput_test extends agt_sched_scenario;
  int  profile;
  int  flows   = 2000;
  int  warmup  = 4000;
  int  measure = 20000;
  real offered = 62.5;
  agt_sched_throughput meter;

  function new(string name, agt_sched_env env, int profile, longint unsigned seed = 1);
    super.new(name, env, seed);
    this.profile = profile;
    meter        = new();
  endfunction

  virtual task run();
    agt_sched_packet_t record_q[$];
    int                flow_q[$];
    real               weight_q[$];
    longint            start;

    configure_class(0, 0, RANK_START_TAG, 0);
    for (int t = 0; t < TIERS; t++) configure_tier(0, t, 64 + t);
    for (int f = 0; f < flows; f++) begin
      configure_flow(f, 0, f % TIERS);
      flow_q.push_back(f);
      weight_q.push_back(1.0);
    end
    env.clear_record();
    start = env.now();
    offer(flow_q, weight_q, offered, warmup + measure, profile);
    wait_drained();

    env.record(record_q);
    foreach (record_q[i]) if (record_q[i].last_beat >= 0) meter.add(record_q[i].length, record_q[i].last_beat);
    check(meter.report(name, start + warmup, start + warmup + measure), "throughput");
    replay(record_q);
    check(model.report(name), "tier rules");
    release_class(0);
  endtask
endclass

// -----------------------------------------------------------------------------
// Fairness on p-median tiers
// -----------------------------------------------------------------------------
// Flow rates are drawn from one of the six distributions, 32 tiers are chosen
// by the directional p-median program and each flow takes the tier at or
// above its rate. Every packet has one length, so byte weights in the block
// and wire weights in the WFQ model agree. Every flow is loaded depth packets
// deep while the class is paused, so all start together at tag 0 in both the
// block and WFQ. After the release, every 64 cycles each flow that is on is
// topped up to depth packets queued, so it never runs empty. Without
// reactivate every flow is on throughout; with it each flow is on and off in
// turn, 2,000 to 8,000 cycles each, and restarts from V when it comes back.
// The class ranks by finish tag, the order WFQ serves in; with START_TAG a
// flow at 1/100 of the top rate leaves up to one of its own packet times
// early.
class agt_sched_fairness_test extends agt_sched_scenario;
  agt_sched_dist_e   shape;
  bit                reactivate;
  int                rank    = RANK_FINISH_TAG;
  int                flows   = 256;
  int                length  = 1024;
  int                depth   = 4;
  int                cycles  = 40000;
  agt_sched_fairness meter;
  agt_sched_pmedian  tiers;
  agt_sched_tier_run budget_run;

  function new(string name, agt_sched_env env, agt_sched_dist_e shape, bit reactivate,
               longint unsigned seed = 1);
    super.new(name, env, seed);
    this.shape      = shape;
    this.reactivate = reactivate;
    meter           = new();
    tiers           = new();
  endfunction

  virtual task run();
    agt_sched_packet_t record_q[$];
    agt_sched_demand   demand;
    real               rate_q[$];
    int                sent[$], left[$], switch_at[$];
    bit                on[$];
    int                id;
    longint            released;

    demand = new(rng.next());
    demand.draw(shape, flows, 1.0, 100.0, rate_q);
    void'(tiers.choose(rate_q, TIERS));
    configure_class(0, 0, rank);
    foreach (tiers.supply[t]) configure_tier(0, t, tiers.inv_weight(t));
    for (int f = 0; f < flows; f++) begin
      configure_flow(f, 0, tiers.tier_of(rate_q[f]));
      sent.push_back(0);
      left.push_back(0);
      on.push_back(1);
      switch_at.push_back(reactivate ? rng.range(2000, 8000) : cycles);
    end

    env.clear_record();
    pause(8'h01);
    for (int f = 0; f < flows; f++)
      for (; sent[f] < depth; sent[f]++) send(f, length, id);
    wait_arrived(flows * depth);
    released = env.now();
    pause(8'h00);

    for (int slice = 0; slice < cycles; slice += 64) begin
      env.record(record_q);
      foreach (left[f]) left[f] = 0;
      foreach (record_q[i]) if (record_q[i].first_beat >= 0) left[record_q[i].flow]++;
      for (int f = 0; f < flows; f++) begin
        if (switch_at[f] <= slice) begin
          on[f]        = !on[f];
          switch_at[f] = slice + rng.range(2000, 8000);
        end
        while (on[f] && sent[f] - left[f] < depth) begin
          send(f, length, id);
          sent[f]++;
        end
      end
      env.wait_cycles(64);
    end
    wait_drained();

    env.record(record_q);
    if ($test$plusargs("sched_dump"))
      for (int f = 0; f < flows; f++)
        $display("[sched] flow %0d list %0d inverse weight %0d", f, model.list_of(f), model.weight_of(f));
    meter.add_schedule(record_q, flow_inv, flow_list, released);
    check(meter.report(name), "fairness");
    compare_tiered(record_q, released);
    block_misses(record_q);
    replay(record_q);
    check(model.report(name), "tier rules");
    release_class(0);
  endtask
  // ---------------------------------------------------------------------------
  // The tiered discipline on the block's arrivals
  // ---------------------------------------------------------------------------
  // The model is run twice, deciding when the wire is free and deciding
  // ahead within the lead, and both figures are printed beside the
  // block's. The block's departure order is then compared with the budget
  // run, and the packets that cost the model its figure are listed.
  protected function void compare_tiered(agt_sched_packet_t record_q[$], longint released);
    agt_sched_tier_run  run;
    agt_sched_fairness  figure;
    agt_sched_packet_t  sent[$];
    int                 budgets[2] = '{0, BUDGET_BEATS};
    string              labels[2]  = '{"model, no lead", "model, budget"};
    int                 first;

    // other leads on request, to show the cost of deciding ahead
    if ($test$plusargs("sched_lead_sweep"))
      for (int beats = 8; beats <= 8 * MTU_BEATS; beats *= 2) begin
        run              = new(model);
        run.budget_beats = beats;
        void'(run.run(record_q));
        figure = new();
        figure.add_schedule(run.result, flow_inv, flow_list, released);
        void'(figure.report($sformatf("%s model, budget %0d", name, beats)));
      end

    foreach (budgets[b]) begin
      run              = new(model);
      run.budget_beats = budgets[b];
      check(run.run(record_q), $sformatf("tiered %s runs to the end", labels[b]));
      figure = new();
      figure.add_schedule(run.result, flow_inv, flow_list, released);
      void'(figure.report($sformatf("%s %s", name, labels[b])));
      if (b == 0) misses(run, figure, released);
    end
    budget_run = run;

    departures(record_q, sent);
    first = -1;
    foreach (sent[i])
      if (i >= run.order.size() || sent[i].id != run.order[i]) begin
        first = i;
        break;
      end
    if (first < 0) begin
      $display("[sched] %-28s block order equals the tiered budget run over %0d packets", name, sent.size());
      return;
    end
    $display("[sched] %-28s first divergence from the tiered budget run at departure %0d of %0d", name,
             first + 1, sent.size());
    divergence("block sent", sent[first].id, run, record_q);
    divergence("model sent", run.order[first], run, record_q);
    run.trace_at = first + 1;
    void'(run.run(record_q));
  endfunction

  protected function void divergence(string label, int id, agt_sched_tier_run run,
                                     agt_sched_packet_t record_q[$]);
    longint previous;
    foreach (record_q[i]) if (record_q[i].id == id) begin
      previous = -1;
      foreach (record_q[j])
        if (record_q[j].flow == record_q[i].flow && record_q[j].first_beat >= 0 &&
            record_q[j].first_beat < record_q[i].first_beat && record_q[j].first_beat > previous)
          previous = record_q[j].first_beat;
      $display("[sched]   %s packet %0d: flow %0d list %0d, arrival %0d, block first beat %0d, flow's previous first beat %0d; model decision %0d, appended %0d behind %0d flows, start %0d, value %0d",
               label, id, record_q[i].flow, model.list_of(record_q[i].flow), record_q[i].arrival,
               record_q[i].first_beat, previous, run.decided_at[id], run.appended_at[id], run.ahead_of[id],
               run.start_of[id], run.value_of[id]);
    end
  endfunction

  // The block's first packets outside the window, in departure order, with
  // the same packet in the budget run and the packets the block sent on the
  // other side of it from WFQ
  protected function void block_misses(agt_sched_packet_t record_q[$]);
    agt_sched_packet_t sent[$];
    agt_sched_wfq      wfq;
    agt_sched_packet_t model_packet[int];
    real               error, scale;
    int                shown, swapped;
    wfq = meter.schedule;
    if (wfq == null || budget_run == null) return;
    foreach (budget_run.result[i]) model_packet[budget_run.result[i].id] = budget_run.result[i];
    departures(record_q, sent);
    shown = 0;
    foreach (sent[n]) begin
      error = real'(sent[n].last_beat) - wfq.departure(sent[n].id);
      if (error <= real'(FAIRNESS_CYCLES) && error >= -real'(FAIRNESS_CYCLES)) continue;
      scale = real'(sent[n].length) / real'(sent[n].length + FRAME_OVERHEAD);
      $display("[sched] %-28s block miss at departure %0d: packet %0d flow %0d list %0d weight 1/%0d, arrival %0d, first beat %0d, last beat %0d against WFQ %0.1f (%0.1f), WFQ start %0.0f finish %0.0f; budget run decision %0d, last beat %0d, value %0d",
               name, n + 1, sent[n].id, sent[n].flow, model.list_of(sent[n].flow), model.weight_of(sent[n].flow),
               sent[n].arrival, sent[n].first_beat, sent[n].last_beat, wfq.departure(sent[n].id), error,
               wfq.start_tag(sent[n].id) * scale, wfq.finish_tag(sent[n].id) * scale,
               budget_run.decided_at.exists(sent[n].id) ? budget_run.decided_at[sent[n].id] : -1,
               model_packet.exists(sent[n].id) ? model_packet[sent[n].id].last_beat : -1,
               budget_run.value_of.exists(sent[n].id) ? budget_run.value_of[sent[n].id] : -1);
      swapped = 0;
      foreach (sent[k]) begin
        if (swapped >= 12) break;
        if ((wfq.departure(sent[k].id) < wfq.departure(sent[n].id)) == (k < n)) continue;
        if (k < n - 400 || k > n + 400) continue;
        scale = real'(sent[k].length) / real'(sent[k].length + FRAME_OVERHEAD);
        $display("[sched]     %s packet %0d flow %0d list %0d arrival %0d first beat %0d last beat %0d, WFQ %0.1f start %0.0f finish %0.0f, budget run value %0d",
                 (k < n) ? "ahead" : "behind", sent[k].id, sent[k].flow, model.list_of(sent[k].flow),
                 sent[k].arrival, sent[k].first_beat, sent[k].last_beat, wfq.departure(sent[k].id),
                 wfq.start_tag(sent[k].id) * scale, wfq.finish_tag(sent[k].id) * scale,
                 budget_run.value_of.exists(sent[k].id) ? budget_run.value_of[sent[k].id] : -1);
        swapped++;
      end
      if (++shown >= 3) break;
    end
  endfunction

  // Packets outside the window in a model run, worst first on each side
  protected function void misses(agt_sched_tier_run run, agt_sched_fairness figure, longint released);
    real    error, worst_late, worst_early;
    int     late_id, early_id, late, early;
    late_id  = -1;
    early_id = -1;
    late     = 0;
    early    = 0;
    worst_late  = 0.0;
    worst_early = 0.0;
    foreach (run.result[i]) begin
      error = real'(run.result[i].last_beat) - figure.schedule.departure(run.result[i].id);
      if (error > real'(FAIRNESS_CYCLES)) late++;
      if (error < -real'(FAIRNESS_CYCLES)) early++;
      if (error > worst_late) begin worst_late = error; late_id = i; end
      if (-error > worst_early) begin worst_early = -error; early_id = i; end
    end
    $display("[sched] %-28s model misses: %0d late, %0d early", name, late, early);
    if (late_id >= 0) miss_detail("latest", run.result[late_id], run, figure);
    if (early_id >= 0) miss_detail("earliest", run.result[early_id], run, figure);
  endfunction

  protected function void miss_detail(string label, agt_sched_packet_t packet, agt_sched_tier_run run,
                                      agt_sched_fairness figure);
    agt_sched_wfq wfq;
    real          scale;
    wfq   = figure.schedule;
    scale = real'(packet.length) / real'(packet.length + FRAME_OVERHEAD);
    $display("[sched]   %s packet %0d: flow %0d list %0d weight 1/%0d, arrival %0d, appended %0d behind %0d flows, tiered start %0d, WFQ start %0.0f, departure %0d against WFQ %0.1f",
             label, packet.id, packet.flow, model.list_of(packet.flow), model.weight_of(packet.flow),
             packet.arrival, run.appended_at[packet.id], run.ahead_of[packet.id], run.start_of[packet.id],
             wfq.start_tag(packet.id) * scale, packet.last_beat, wfq.departure(packet.id));
    if ($test$plusargs("sched_debug"))
      foreach (run.result[i]) begin
        agt_sched_packet_t q = run.result[i];
        if ((wfq.departure(q.id) < wfq.departure(packet.id)) != (q.last_beat < packet.last_beat))
          $display("[sched]     swapped packet %0d flow %0d list %0d arrival %0d appended %0d behind %0d value %0d dep %0d | wfq F %0.0f S %0.0f dep %0.1f",
                   q.id, q.flow, model.list_of(q.flow), q.arrival, run.appended_at[q.id], run.ahead_of[q.id],
                   run.value_of[q.id], q.last_beat, wfq.finish_tag(q.id) * scale, wfq.start_tag(q.id) * scale,
                   wfq.departure(q.id));
      end
  endfunction

endclass

// -----------------------------------------------------------------------------
// Late-activating flow
// -----------------------------------------------------------------------------
// Flows 1 to 3 share a tier and are backlogged; flow 4 joins the tier between
// the second and third decisions. The class is shaped to 10% of the line, so
// decisions are (L + 20) / 3.125 cycles apart, 436 to 492 for the lengths
// drawn here, and the join falls between them. One FIFO per tier serves flow
// 4 after the second packets of flows 1 and 2, two places later than WFQ,
// which is the n - 2 bound for four flows. Seed 1 runs flows 1 to 4 with
// 1,518-byte packets and the join 200 cycles after the second start. Other
// seeds draw the flow ids, and with them the sources, the packet length and
// the delay of the join.
class agt_sched_late_flow_test extends agt_sched_scenario;
  int length     = 1518;
  int join_delay = 200;
  int start_wait = 20000;   // release to the second start, most
  int flows[$]   = '{1, 2, 3, 4};

  function new(string name, agt_sched_env env, longint unsigned seed = 1);
    super.new(name, env, seed);
  endfunction

  virtual task run();
    agt_sched_packet_t record_q[$], sent[$];
    agt_sched_wfq      wfq;
    int                expected[7] = '{1, 2, 3, 1, 2, 4, 3};
    int                id, late_id, place, wfq_place;
    longint            released;

    if (seed != 1) draw_distinct(4, 1, 1000, flows);
    length     = seeded(length, 1344, 1518);
    join_delay = seeded(join_delay, 100, 200);
    $display("[sched] %-28s flows %0d, %0d, %0d and %0d, %0d bytes, join %0d cycles after the second start",
             name, flows[0], flows[1], flows[2], flows[3], length, join_delay);

    // 3.125 bytes a cycle in 8.12 and a one-byte burst
    configure_class(0, 0, RANK_START_TAG, 1, 0, 0, 12800, 1);
    configure_tier(0, 0, 64);
    foreach (flows[f]) configure_flow(flows[f], 0, 0);
    env.clear_record();
    pause(8'h01);
    for (int f = 0; f < 3; f++) begin
      for (int p = 0; p < 6; p++) send(flows[f], length, id);
      wait_arrived(6 * (f + 1));
    end
    released = env.now();
    pause(8'h00);

    // join after the second packet has started
    for (int waited = 0; sent.size() < 2 && waited < start_wait; waited += 8) begin
      env.wait_cycles(8);
      env.record(record_q);
      departures(record_q, sent);
    end
    check(sent.size() >= 2, $sformatf("second packet started within %0d cycles of the release (%0d started)",
                                      start_wait, sent.size()));
    env.wait_cycles(join_delay);
    send(flows[3], length, late_id);
    wait_drained();

    env.record(record_q);
    departures(record_q, sent);
    check(sent.size() == 19, $sformatf("%0d of 19 packets sent", sent.size()));
    foreach (expected[i])
      check(i < sent.size() && sent[i].flow == flows[expected[i] - 1],
            $sformatf("decision %0d goes to flow %0d", i + 1, flows[expected[i] - 1]));

    // WFQ on a link of 10% of the line, the backlog arriving at the release
    wfq = new();
    wfq.rate_divisor = 10;
    foreach (record_q[i])
      wfq.add(record_q[i].id, record_q[i].flow, 64, record_q[i].length,
              (record_q[i].arrival > released) ? record_q[i].arrival : released);
    wfq.run();
    place     = -1;
    wfq_place = -1;
    foreach (sent[i]) if (sent[i].id == late_id) place = i;
    for (int i = 0; i < wfq.count(); i++) if (wfq.order(i) == late_id) wfq_place = i;
    $display("[sched] %-28s late flow sent at place %0d, WFQ place %0d", name, place + 1, wfq_place + 1);
    check(place >= 0 && wfq_place >= 0 && place - wfq_place <= 2, "late flow within n - 2 places of WFQ");
    replay(record_q);
    check(model.report(name), "tier rules");
    release_class(0);
  endtask
endclass

// -----------------------------------------------------------------------------
// Tag wraparound
// -----------------------------------------------------------------------------
// Flows A and B (INV_WEIGHT 4,095) and C and D (8,191) send rounds of 30, 30,
// 15 and 15 packets until the ideal order has carried V past 2^32. At these
// weights that takes four or five rounds, more than the buffer holds at once,
// so each round is loaded behind a pause and drained before the next, and its
// ideal order starts from the V and F_prev that the round before left.
//
// Flow E (4,095) sends once at the start and again while V is between 2^31
// and 2^32 past its F_prev, modulo 2^32, where a plain serial compare would
// take the stale F_prev for a future tag. The moment is the first decision of
// a round with six more inside that range and REJOIN_ROOM after it, so that a
// stale tag would hold E behind the rest of the round. E sends once that
// decision's packet has started, because V moves at the wire.
//
// Seed 1 runs flows 5 and 8 in tier 1, 6 and 9 in tier 0 and 7 in tier 2 with
// 9,216-byte packets and sends each round at once. Other seeds draw the flow
// ids, the three tiers and one packet length of 7,168 to 9,216 bytes, and in
// each round send the first packets of the four flows one at a time in a
// drawn order, each arrived before the next, so that each list holds its
// flows in arrival order whatever sources the flows use.
class agt_sched_wrap_test extends agt_sched_scenario;
  localparam int     FAST_INV    = 4095;
  localparam int     SLOW_INV    = 8191;  // largest INV_WEIGHT accepted
  localparam int     FAST_PKTS   = 30;
  localparam int     SLOW_PKTS   = 15;
  localparam int     ROUND_PKTS  = 2 * (FAST_PKTS + SLOW_PKTS);
  localparam int     REJOIN_ROOM = 30;
  localparam int     ROUNDS_MOST = 8;
  localparam longint WRAP        = 64'sd1 <<< 32;
  localparam longint HALF_WRAP   = 64'sd1 <<< 31;

  int backlog_ids[$];
  int length      = 9216;
  int rejoin_wait = 100000;   // release to the rejoin decision's start, most
  int rounds;
  int flows[$]    = '{5, 8, 6, 9, 7};
  int tiers[$]    = '{0, 1, 2};

  function new(string name, agt_sched_env env, longint unsigned seed = 1);
    super.new(name, env, seed);
  endfunction

  // One round behind the pause, with its packet ids
  protected task load_round(int arrived, ref bit in_round[int]);
    int starters[$];
    int id, first;
    in_round.delete();
    first = 0;
    if (seed != 1) begin
      starters = '{flows[0], flows[1], flows[2], flows[3]};
      shuffle(starters);
      foreach (starters[i]) begin
        send(starters[i], length, id);
        in_round[id] = 1;
        wait_arrived(arrived + i + 1);
        env.wait_cycles(rng.range(64, 256));
      end
      first = 1;
    end
    for (int p = first; p < FAST_PKTS; p++) begin
      send(flows[0], length, id);
      in_round[id] = 1;
      send(flows[1], length, id);
      in_round[id] = 1;
    end
    for (int p = first; p < SLOW_PKTS; p++) begin
      send(flows[2], length, id);
      in_round[id] = 1;
      send(flows[3], length, id);
      in_round[id] = 1;
    end
  endtask

  // The first decision of the round with six more inside the stale-tag range
  // and REJOIN_ROOM after it, or -1
  protected function int rejoin_decision(longint fprev);
    longint distance;
    int     found;
    for (int k = 0; k + REJOIN_ROOM < model.ideal_start.size(); k++) begin
      found = k;
      for (int j = k; j <= k + 6; j++) begin
        distance = model.ideal_start[j] - fprev;
        if (distance <= 0 || distance % WRAP <= HALF_WRAP) found = -1;
      end
      if (found >= 0) return found;
    end
    return -1;
  endfunction

  // packets of the round that left, in order of their first beat
  protected function void round_departures(agt_sched_packet_t packets[$], bit in_round[int],
                                           ref agt_sched_packet_t sent[$]);
    agt_sched_packet_t all[$];
    departures(packets, all);
    sent.delete();
    foreach (all[i]) if (in_round.exists(all[i].id)) sent.push_back(all[i]);
  endfunction

  virtual task run();
    agt_sched_packet_t record_q[$], backlog_q[$], sent[$];
    bit                in_round[int];
    longint            fprev, v_from, rejoined_at;
    int                id, late_id, rejoin, rejoin_round, cut, others, arrived, a, b, c, d, e;

    if (seed != 1) begin
      draw_distinct(5, 1, 1000, flows);
      draw_distinct(3, 0, TIERS - 1, tiers);
    end
    length = seeded(length, 7168, 9216);
    a      = flows[0];
    b = flows[1];
    c = flows[2];
    d = flows[3];
    e = flows[4];
    $display("[sched] %-28s flows %0d and %0d in tier %0d, %0d and %0d in tier %0d, %0d in tier %0d, %0d bytes",
             name, a, b, tiers[1], c, d, tiers[0], e, tiers[2], length);

    configure_class(2, 3, RANK_START_TAG);
    configure_tier(2, tiers[0], SLOW_INV);
    configure_tier(2, tiers[1], FAST_INV);
    configure_tier(2, tiers[2], FAST_INV);
    configure_flow(a, 2, tiers[1]);
    configure_flow(b, 2, tiers[1]);
    configure_flow(c, 2, tiers[0]);
    configure_flow(d, 2, tiers[0]);
    configure_flow(e, 2, tiers[2]);
    env.clear_record();

    send(e, length, id);
    wait_drained();
    arrived      = 1;
    fprev        = longint'(length) * FAST_INV;
    late_id      = -1;
    rejoin_round = -1;

    rounds = 0;
    while (rounds < ROUNDS_MOST && (late_id < 0 || model.ideal_v_of(2) < WRAP)) begin
      // backlog behind the pause, and its order
      pause(8'h04);
      load_round(arrived, in_round);
      arrived += ROUND_PKTS;
      wait_arrived(arrived);
      env.record(record_q);
      backlog_q.delete();
      foreach (record_q[i]) if (in_round.exists(record_q[i].id)) backlog_q.push_back(record_q[i]);
      v_from = model.ideal_v_of(2);
      model.ideal_order(backlog_q, backlog_ids, rounds > 0);
      rejoin = (late_id < 0) ? rejoin_decision(fprev) : -1;
      pause(8'h00);

      // once decision rejoin of the round has started, V is inside the range
      if (rejoin >= 0) begin
        rejoin_round = rounds;
        $display("[sched] %-28s flow %0d rejoins after decision %0d of round %0d", name, e, rejoin, rounds + 1);
        env.record(record_q);
        round_departures(record_q, in_round, sent);
        for (int waited = 0; sent.size() < rejoin + 1 && waited < rejoin_wait; waited += 64) begin
          env.wait_cycles(64);
          env.record(record_q);
          round_departures(record_q, in_round, sent);
        end
        check(sent.size() >= rejoin + 1,
              $sformatf("decision %0d of round %0d started within %0d cycles of the release (%0d started)",
                        rejoin, rounds + 1, rejoin_wait, sent.size()));
        send(e, length, late_id);
        arrived++;
      end
      wait_drained();

      // the whole round in the ideal order, E left out
      env.record(record_q);
      round_departures(record_q, in_round, sent);
      cut = -1;
      foreach (backlog_ids[i])
        if (i >= sent.size() || sent[i].id != backlog_ids[i]) begin
          cut = i;
          break;
        end
      $display("[sched] %-28s round %0d: V from %0d to %0d in the ideal order, V ahead of F_prev in %0d ranks",
               name, rounds + 1, v_from, model.ideal_v_of(2), model.ideal_v_binds);
      check(sent.size() == ROUND_PKTS && cut < 0,
            $sformatf("round %0d in the ideal order (%0d of %0d sent, first difference at %0d)", rounds + 1,
                      sent.size(), ROUND_PKTS, cut));
      rounds++;
    end
    check(rejoin_round >= 0, "the backlog carries V into the stale-tag range with room for the return");
    check(model.ideal_v_of(2) >= WRAP,
          $sformatf("the backlog carries V across 2^32 in %0d rounds (V %0d)", rounds, model.ideal_v_of(2)));

    env.record(record_q);
    departures(record_q, sent);
    check(sent.size() == arrived, $sformatf("%0d of %0d packets sent", sent.size(), arrived));

    // at most the decided work and the packet in flight go ahead of E
    rejoined_at = -1;
    foreach (record_q[i]) if (record_q[i].id == late_id) rejoined_at = record_q[i].arrival;
    others = 0;
    foreach (sent[i]) begin
      if (sent[i].id == late_id) break;
      if (sent[i].first_beat > rejoined_at) others++;
    end
    check(late_id >= 0 && rejoined_at >= 0 && others <= 3,
          $sformatf("flow %0d restarts at V (%0d packets went ahead of it)", e, others));
    replay(record_q);
    $display("[sched] %-28s V of the rule check %0d to %0d after %0d rounds", name, model.v_low(2),
             model.v_high(2), rounds);
    check(model.report(name), "tier rules");
    release_class(2);
  endtask
endclass

// -----------------------------------------------------------------------------
// Pause on the class at the PIFO head
// -----------------------------------------------------------------------------
// Class 1 (PRIO 6) is loaded with 480 packets of 1,024 bytes at the start,
// enough to hold the line until well after the release, and class 0 (PRIO 2)
// is offered the line rate throughout. Only class 0 is offered while class 1
// is paused, so the test does not rest on the sources queueing per class.
class agt_sched_pause_test extends agt_sched_scenario;
  int                  warmup  = 6000;
  int                  paused  = 8000;
  int                  after   = 6000;
  int                  preload = 480;
  agt_sched_throughput meter;

  function new(string name, agt_sched_env env, longint unsigned seed = 1);
    super.new(name, env, seed);
    meter = new();
  endfunction

  virtual task run();
    agt_sched_packet_t record_q[$];
    int                flow_q[$];
    real               weight_q[$];
    longint            pause_at, release_at, resumed;
    int                beats_after, largest, class0_after, id;

    configure_class(1, 6, RANK_START_TAG);
    configure_class(0, 2, RANK_START_TAG);
    configure_tier(1, 0, 64);
    configure_tier(0, 0, 64);
    for (int f = 0; f < 8; f++) begin
      configure_flow(10 + f, 1, 0);
      configure_flow(20 + f, 0, 0);
      flow_q.push_back(20 + f);
      weight_q.push_back(1.0);
    end
    env.clear_record();
    for (int p = 0; p < preload; p++) send(10 + p % 8, 1024, id);
    offer(flow_q, weight_q, LINE_BYTES, warmup, -1);
    pause_at = env.now();
    pause(8'h02);
    offer(flow_q, weight_q, LINE_BYTES, paused, -1);
    release_at = env.now();
    pause(8'h00);
    offer(flow_q, weight_q, LINE_BYTES, after, -1);
    wait_drained();

    env.record(record_q);
    beats_after  = 0;
    largest      = 0;
    resumed      = -1;
    class0_after = 0;
    foreach (record_q[i]) begin
      if (flow_cls[record_q[i].flow] == 1 && record_q[i].length > largest) largest = record_q[i].length;
      if (record_q[i].first_beat < 0) continue;
      if (flow_cls[record_q[i].flow] == 1 && record_q[i].first_beat > pause_at &&
          record_q[i].first_beat < release_at)
        beats_after += (record_q[i].length + 63) / 64;
      if (flow_cls[record_q[i].flow] == 1 && record_q[i].first_beat >= release_at &&
          (resumed < 0 || record_q[i].first_beat < resumed))
        resumed = record_q[i].first_beat;
      if (flow_cls[record_q[i].flow] == 0 && record_q[i].first_beat > release_at + 2000 &&
          record_q[i].first_beat < release_at + after)
        class0_after++;
      if (record_q[i].last_beat >= 0) meter.add(record_q[i].length, record_q[i].last_beat);
    end
    $display("[sched] %-28s %0d beats of the paused class after the pause, %0d allowed", name,
             beats_after, BUDGET_BEATS + 2 * ((largest + 63) / 64));
    check(beats_after <= BUDGET_BEATS + 2 * ((largest + 63) / 64), "paused class stops within the lead");
    check(meter.report(name, pause_at + 2000, release_at), "other class fills the line during the pause");
    check(resumed >= 0 && resumed - release_at <= 1200,
          $sformatf("paused class resumes %0d cycles after release", resumed - release_at));
    check(class0_after == 0,
          $sformatf("%0d lower-priority packets started while class 1 was backlogged", class0_after));
    replay(record_q);
    check(model.report(name), "tier rules");
    release_class(0);
    release_class(1);
  endtask
endclass

// -----------------------------------------------------------------------------
// Paced flows with mixed lengths
// -----------------------------------------------------------------------------
// 32 flows paced at 2 Gb/s each (1.6 cycles a byte), 64 to 1,518 bytes, each
// offered about 3 Gb/s so that pacing sets the rate.
class agt_sched_pacing_test extends agt_sched_scenario;
  int              flows    = 32;
  int              interval = 6554;
  int              cycles   = 60000;
  agt_sched_pacing meter;

  function new(string name, agt_sched_env env, longint unsigned seed = 1);
    super.new(name, env, seed);
    meter = new();
  endfunction

  virtual task run();
    agt_sched_packet_t record_q[$];
    int                flow_q[$];
    int                intervals[int];
    real               weight_q[$];

    configure_class(0, 0, RANK_PACING);
    configure_tier(0, 0, 64);
    for (int f = 0; f < flows; f++) begin
      configure_flow(100 + f, 0, 0, interval);
      flow_q.push_back(100 + f);
      weight_q.push_back(1.0);
    end
    env.clear_record();
    offer(flow_q, weight_q, 3.0 * real'(flows) / 3.2, cycles, -1);
    wait_drained();

    env.record(record_q);
    foreach (flow_q[i]) intervals[flow_q[i]] = interval;
    meter.add_record(record_q, intervals);
    check(meter.report(name), "pacing");
    meter.report_ideal(name, record_q, intervals);
    check(meter.report_early(name), "no paced packet leaves more than a slot early");
    replay(record_q);
    check(model.report(name), "tier rules");
    release_class(0);
  endtask
endclass

// -----------------------------------------------------------------------------
// Paced flows beside unpaced traffic
// -----------------------------------------------------------------------------
// Class 1 (PRIO 5, RANK PACING) holds 16 flows paced at 2 Gb/s with 64 to
// 1,518 bytes, each offered 10% above its pace. Class 0 (PRIO 1, START_TAG)
// holds 32 unpaced flows of simple IMIX, offered so that the port carries 80%
// of the line with the frame overhead. Packets due inside the loaded window
// are measured. With overload set, class 0 is offered 120% of the line, the
// share is only reported, and no paced packet may still leave more than a
// slot early.
class agt_sched_pacing_mixed_test extends agt_sched_scenario;
  int              paced_flows   = 16;
  int              unpaced_flows = 32;
  int              interval      = 6554;
  int              cycles        = 40000;
  int              warmup        = 2000;
  real             load          = 0.8;
  real             excess        = 1.1;
  bit              overload;
  agt_sched_pacing meter;

  function new(string name, agt_sched_env env, bit overload = 0, longint unsigned seed = 1);
    super.new(name, env, seed);
    this.overload = overload;
    if (overload) load = 1.2;
    meter = new();
  endfunction

  virtual task run();
    agt_sched_packet_t record_q[$];
    int                paced_q[$], unpaced_q[$];
    int                intervals[int];
    real               paced_weight_q[$], unpaced_weight_q[$];
    real               paced_bytes, paced_wire, unpaced_bytes, imix;
    longint            start;

    configure_class(1, 5, RANK_PACING, 0);
    configure_class(0, 1, RANK_START_TAG, 0);
    configure_tier(1, 0, 64);
    for (int t = 0; t < 4; t++) configure_tier(0, t, 64 << t);
    for (int f = 0; f < paced_flows; f++) begin
      configure_flow(700 + f, 1, 0, interval);
      paced_q.push_back(700 + f);
      paced_weight_q.push_back(1.0);
      intervals[700 + f] = interval;
    end
    for (int f = 0; f < unpaced_flows; f++) begin
      configure_flow(800 + f, 0, f % 4);
      unpaced_q.push_back(800 + f);
      unpaced_weight_q.push_back(1.0);
    end

    // Paced bytes per cycle at the pace, with 791 bytes the mean of 64 to
    // 1,518, and the IMIX bytes that fill the rest of the load.
    paced_bytes   = real'(paced_flows) * 4096.0 / real'(interval);
    paced_wire    = paced_bytes * (791.0 + FRAME_OVERHEAD) / 791.0;
    imix          = (7.0 * 64.0 + 4.0 * 576.0 + 1518.0) / 12.0;
    unpaced_bytes = (load * LINE_BYTES - paced_wire) * imix / (imix + FRAME_OVERHEAD);

    env.clear_record();
    start = env.now();
    fork
      offer(paced_q, paced_weight_q, excess * paced_bytes, cycles, -1);
      offer(unpaced_q, unpaced_weight_q, unpaced_bytes, cycles, 0);
    join
    wait_drained();

    env.record(record_q);
    meter.add_record(record_q, intervals, start + warmup, start + cycles);
    if (overload) void'(meter.report(name));
    else check(meter.report(name), "pacing beside unpaced traffic");
    meter.report_ideal(name, record_q, intervals, start + warmup, start + cycles);
    check(meter.report_early(name), "no paced packet leaves more than a slot early");
    replay(record_q);
    check(model.report(name), "tier rules");
    release_class(0);
    release_class(1);
  endtask
endclass

// -----------------------------------------------------------------------------
// Wheel horizon
// -----------------------------------------------------------------------------
// Three flows send two packets of L bytes each, paced at 4,094, 4,095 and
// 4,096 slots a packet (PACE_INTERVAL = slots x 2^20 / L). The second packet
// is due exactly that many slots after the first packet's last beat, and the
// wheel files the flow by the slot of its release cycle, RELEASE_LEAD (24)
// cycles before the due cycle, less the release pointer, the slot of the
// cycle counter that TIME shows. Each flow's first packet is sent so that its
// last beat falls 40 to 64 cycles into a slot, so that the due cycle less the
// lead and the filing, at its decision or at the second packet's activation,
// both lie in that slot. The flows are then filed exactly 4,094, 4,095 and
// 4,096 slots ahead: into the last wheel slot, into the parking list, and
// into the parking list at the horizon. The flows go one at a time, four to
// six slots apart, so their second packets are due in that order. The seed
// draws the flow ids, their order, the length (512 to 4,096 bytes) and the
// place in the slot.
class agt_sched_horizon_test extends agt_sched_scenario;
  localparam int TIME_ADDRESS = 32'h00034;
  localparam int PHASE_FROM   = 32;   // last beat in its slot, least
  localparam int PHASE_TO     = 96;   // and most
  int              lengths[4] = '{512, 1024, 2048, 4096};
  int              slots[3]   = '{4094, 4095, 4096};
  int              length;
  int              flows[$];
  agt_sched_pacing meter;

  function new(string name, agt_sched_env env, longint unsigned seed = 1);
    super.new(name, env, seed);
    meter = new();
  endfunction

  protected function int interval_of(int slot_count);
    return int'(longint'(slot_count) * 64'd1048576 / longint'(length));
  endfunction

  virtual task run();
    agt_sched_packet_t record_q[$], sent[$];
    int                intervals[int], first_ids[3], second_ids[3], order[$];
    int                id, beats, time_value, phase, place, index;
    bit                error;
    longint            offset, read_at, read_done, slot, send_at, due[3], departed[3], first_arrival[3];

    draw_distinct(3, 1, 1000, flows);
    length = lengths[rng.range(0, 3)];
    beats  = (length + 63) / 64;
    configure_class(0, 0, RANK_START_TAG);
    configure_tier(0, 0, 64);
    foreach (flows[i]) begin
      configure_flow(flows[i], 0, 0, interval_of(slots[i]));
      intervals[flows[i]] = interval_of(slots[i]);
      $display("[sched] %-28s flow %0d: %0d bytes, PACE_INTERVAL 0x%06h, %0d slots a packet", name, flows[i],
               length, interval_of(slots[i]), slots[i]);
    end

    // TIME less the testbench cycle, to within the read
    read_at   = env.now();
    env.apb_read(TIME_ADDRESS, time_value, error);
    read_done = env.now();
    check(!error, "TIME read");
    offset = (longint'(time_value) & 64'hFFFF_FFFF) - (read_at + read_done) / 2;

    // one flow at a time, the first last beat placed in its slot
    order = '{0, 1, 2};
    shuffle(order);
    env.clear_record();
    slot = (env.now() + offset) / SLOT_CYCLES + 2;
    foreach (order[n]) begin
      index   = order[n];
      place   = rng.range(40, 64);
      send_at = slot * SLOT_CYCLES + place - offset - (beats + 1);
      if (send_at > env.now()) env.wait_cycles(int'(send_at - env.now()));
      send(flows[index], length, first_ids[index]);
      send(flows[index], length, second_ids[index]);
      for (int waited = 0; waited < 20000; waited += 16) begin
        env.record(record_q);
        departures(record_q, sent);
        if (sent.size() > n) break;
        env.wait_cycles(16);
      end
      slot += 4 + rng.range(0, 2);
    end
    for (int waited = 0; waited < 4097 * SLOT_CYCLES + 20000; waited += 1024) begin
      env.record(record_q);
      departures(record_q, sent);
      if (sent.size() == 6) break;
      env.wait_cycles(1024);
    end

    env.record(record_q);
    departures(record_q, sent);
    check(sent.size() == 6, $sformatf("%0d of 6 packets sent", sent.size()));
    meter.add_record(record_q, intervals);
    meter.target = 1.0;
    check(meter.report(name), "every packet within a slot of its due cycle");

    // each flow: the first last beat in its slot, the second packet on time
    foreach (flows[i]) begin
      first_arrival[i] = -1;
      departed[i]      = -1;
      foreach (record_q[r]) begin
        if (record_q[r].id == first_ids[i]) first_arrival[i] = record_q[r].arrival;
        if (record_q[r].id == second_ids[i]) departed[i] = record_q[r].first_beat;
      end
      phase  = int'((first_arrival[i] + offset) % SLOT_CYCLES);
      due[i] = first_arrival[i] + longint'(slots[i]) * SLOT_CYCLES;
      $display("[sched] %-28s flow %0d: first last beat %0d cycles into its slot, filed %0d slots ahead, second packet due %0d, first beat %0d (%0d)",
               name, flows[i], phase, slots[i], due[i], departed[i], departed[i] - due[i]);
      check(first_arrival[i] >= 0 && phase >= PHASE_FROM && phase <= PHASE_TO,
            $sformatf("stimulus: flow %0d first last beat %0d cycles into its slot, %0d to %0d needed", flows[i],
                      phase, PHASE_FROM, PHASE_TO));
      check(departed[i] >= due[i] - PACING_CYCLES && departed[i] <= due[i] + PACING_CYCLES,
            $sformatf("flow %0d paced at %0d slots: second packet first beat %0d, due %0d", flows[i], slots[i],
                      departed[i], due[i]));
    end

    // second packets in order of their due cycles
    for (int n = 1; n < order.size(); n++)
      check(departed[order[n]] > departed[order[n - 1]] && due[order[n]] > due[order[n - 1]],
            $sformatf("second packets of flows %0d and %0d leave in order of their due cycles",
                      flows[order[n - 1]], flows[order[n]]));
    replay(record_q);
    check(model.report(name), "tier rules");
    release_class(0);
  endtask
endclass

// -----------------------------------------------------------------------------
// Refused class configurations
// -----------------------------------------------------------------------------
// Raw CLASS_CFG writes: [0] ENABLE, [3:1] PRIO, [4] LOSSLESS, [7:5] RANK.
class agt_sched_refusal_test extends agt_sched_scenario;
  function new(string name, agt_sched_env env, longint unsigned seed = 1);
    super.new(name, env, seed);
  endfunction

  protected function int class_cfg(bit enable, int prio, int rank);
    return (rank << 5) | (prio << 1) | enable;
  endfunction

  protected task write_class(int cls, bit enable, int prio, int rank, bit refused, string text);
    int old_value, new_value;
    bit pslverr, read_error;
    env.apb_read(32'h01000 + 32'h40 * cls, old_value, read_error);
    env.apb_write(32'h01000 + 32'h40 * cls, class_cfg(enable, prio, rank), pslverr);
    env.apb_read(32'h01000 + 32'h40 * cls, new_value, read_error);
    check(pslverr == refused, $sformatf("%s: PSLVERR %0d", text, pslverr));
    if (refused) check(new_value == old_value, $sformatf("%s: CLASS_CFG unchanged", text));
    else check(new_value == class_cfg(enable, prio, rank), $sformatf("%s: CLASS_CFG written", text));
  endtask

  virtual task run();
    for (int c = 0; c < CLASSES; c++) write_class(c, 0, 0, RANK_START_TAG, 0, $sformatf("class %0d disabled", c));

    write_class(0, 1, 3, RANK_START_TAG,  0, "start tag at PRIO 3");
    write_class(1, 1, 3, RANK_FINISH_TAG, 1, "second tag program at PRIO 3");
    write_class(1, 1, 3, RANK_ARRIVAL,    1, "other program at PRIO 3");
    write_class(1, 1, 3, RANK_START_TAG,  1, "second start tag at PRIO 3");
    write_class(1, 0, 3, RANK_START_TAG,  0, "disabled class at PRIO 3");
    write_class(1, 1, 3, RANK_START_TAG,  1, "enabling it");
    write_class(1, 1, 4, RANK_FINISH_TAG, 0, "finish tag at PRIO 4");
    write_class(0, 1, 3, RANK_FINISH_TAG, 0, "class 0 changes its own program");
    write_class(2, 1, 5, RANK_ARRIVAL,    0, "arrival at PRIO 5");
    write_class(3, 1, 5, RANK_ARRIVAL,    0, "second arrival at PRIO 5");
    write_class(4, 1, 5, RANK_CONSTANT,   1, "constant beside arrival");
    write_class(4, 1, 5, RANK_PACING,     1, "pacing beside arrival");
    write_class(2, 1, 5, RANK_CONSTANT,   1, "arrival class turning constant");
    for (int rank = 5; rank < 8; rank++) write_class(5, 0, 1, rank, 1, $sformatf("program %0d", rank));

    for (int c = 0; c < CLASSES; c++) write_class(c, 0, 0, RANK_START_TAG, 0, $sformatf("class %0d released", c));
  endtask
endclass

// -----------------------------------------------------------------------------
// Order of equal ranks
// -----------------------------------------------------------------------------
// Four lists of class 0 (four tiers of one weight) hold two flows each and are
// loaded while the class is paused. The lists become non-empty from the
// highest tier down, so their PIFO entry order is the reverse of list order.
// Under a tag program every round of equal tags leaves in list order, lowest
// tier first. Under CONSTANT the lists take turns in entry order, highest tier
// first.
//
// Seed 1 runs tiers 0 to 3, flows 20 to 27, PRIO 3, 512-byte packets and
// CONSTANT value 0x12345, and sends the two flows of a list together.
// Other seeds draw the tiers, the flow ids, the PRIO, the packet length (512
// to 1,518 bytes), the CONSTANT value (0 to 2^31 - 1) and the gaps between
// the flows. They send one flow at a time, so that each list holds its flows
// in arrival order whatever sources the flows use.
class agt_sched_tie_test extends agt_sched_scenario;
  int rank;
  int lists       = 4;
  int per_list    = 2;
  int packets     = 8;
  int length      = 512;
  int const_value = 32'h0001_2345;
  int prio        = 3;
  int tier_ids[$] = '{0, 1, 2, 3};
  int flow_ids[$] = '{20, 21, 22, 23, 24, 25, 26, 27};

  function new(string name, agt_sched_env env, int rank, longint unsigned seed = 1);
    super.new(name, env, seed);
    this.rank = rank;
  endfunction

  protected function int flow_of(int list, int member);
    return flow_ids[per_list * list + member];
  endfunction

  // place of a flow's list in list order
  protected function int list_of_flow(int flow);
    foreach (tier_ids[k]) if (tier_ids[k] == model.flow_tier[flow]) return k;
    return -1;
  endfunction

  virtual task run();
    agt_sched_packet_t record_q[$], sent[$];
    int                id, round_size, list, previous, wrong, first_list, count;
    bit                seen[int];

    if (seed != 1) begin
      draw_distinct(lists, 0, TIERS - 1, tier_ids);
      tier_ids.sort();
      draw_distinct(lists * per_list, 1, 1000, flow_ids);
      length      = rng.range(512, 1518);
      const_value = int'(rng.next() & 'h7FFF_FFFF);
      prio        = rng.range(0, 7);
    end
    $display("[sched] %-28s tiers%s, PRIO %0d, %0d bytes, CONSTANT value 0x%08h", name, ids_text(tier_ids), prio,
             length, const_value);

    configure_class(0, prio, rank, 1, const_value);
    for (int k = 0; k < lists; k++) begin
      configure_tier(0, tier_ids[k], 64);
      for (int m = 0; m < per_list; m++) configure_flow(flow_of(k, m), 0, tier_ids[k]);
    end
    env.clear_record();
    pause(8'h01);

    // one list at a time on seed 1, else one flow at a time, the highest tier first
    count = 0;
    for (int k = lists - 1; k >= 0; k--) begin
      for (int m = 0; m < per_list; m++) begin
        send(flow_of(k, m), length, id);
        count++;
        if (seed != 1) begin
          wait_arrived(count);
          env.wait_cycles(rng.range(64, 256));
        end
      end
      if (seed == 1) begin
        wait_arrived(count);
        env.wait_cycles(64);
      end
    end
    for (int p = 1; p < packets; p++)
      for (int k = lists - 1; k >= 0; k--)
        for (int m = 0; m < per_list; m++) send(flow_of(k, m), length, id);
    // the rule check knows a decision only to within the lead, so every
    // list must be surely listed that long before the release
    wait_arrived(lists * per_list * packets);
    env.wait_cycles(1000);
    pause(8'h00);
    wait_drained();

    env.record(record_q);
    departures(record_q, sent);
    check(sent.size() == lists * per_list * packets,
          $sformatf("%0d of %0d packets sent", sent.size(), lists * per_list * packets));
    round_size = lists * per_list;
    wrong      = 0;
    if (rank == RANK_START_TAG || rank == RANK_FINISH_TAG) begin
      // each round of equal tags in list order
      for (int r = 0; r * round_size < sent.size(); r++) begin
        previous = -1;
        for (int i = r * round_size; i < (r + 1) * round_size && i < sent.size(); i++) begin
          list = list_of_flow(sent[i].flow);
          if (list < previous) wrong++;
          previous = list;
        end
      end
      $display("[sched] %-28s first %0d departures from tiers%s, %0d out of list order within a round of equal tags",
               name, lists, tiers_text(sent), wrong);
      check(wrong == 0, $sformatf("equal tags served in list order (%0d departures out of order)", wrong));
    end else begin
      // the first decisions visit every list once, in entry order
      first_list = (sent.size() > 0) ? list_of_flow(sent[0].flow) : -1;
      for (int i = 0; i < lists && i < sent.size(); i++) begin
        list = list_of_flow(sent[i].flow);
        if (seen.exists(list) || list != lists - 1 - i) wrong++;
        seen[list] = 1;
      end
      $display("[sched] %-28s first %0d departures from tiers%s", name, lists, tiers_text(sent));
      check(wrong == 0 && first_list == lists - 1,
            "lists of one CONSTANT value take turns in entry order, highest tier first");
    end
    check_ideal(record_q);
    replay(record_q);
    check(model.report(name), "tier rules");
    release_class(0);
  endtask

  protected function string tiers_text(agt_sched_packet_t sent[$]);
    string text;
    text = "";
    for (int i = 0; i < lists && i < sent.size(); i++)
      text = {text, $sformatf(" %0d", model.flow_tier[sent[i].flow])};
    return text;
  endfunction

  protected function string ids_text(int ids[$]);
    string text;
    text = "";
    foreach (ids[i]) text = {text, $sformatf(" %0d", ids[i])};
    return text;
  endfunction
endclass
