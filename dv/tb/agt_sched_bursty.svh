// =============================================================================
// agt_sched_bursty.svh : fairness of flows that empty and come back
// =============================================================================

// -----------------------------------------------------------------------------
// Bursty flows on p-median tiers
// -----------------------------------------------------------------------------
// 128 flows of one lossy FINISH_TAG class on 32 p-median tiers, rates drawn
// from one of the six distributions (1 to 100, or 1 to 2 for the narrow set).
// Each flow sends bursts of 1 to 24 packets, with at most depth of them not
// yet sent, topped up every top_up cycles. Once the last packet of a burst is
// queued the flow stays idle, with probability one half, for 0 to idle_most
// cycles. New packets stop once target_left packets have left, and every
// packet that left counts in the figures.
//
// Departure is the first MAC beat on both sides, against the WFQ start of the
// packet. The tiered discipline is run on the same arrivals without a
// pipeline, deciding when the wire is free, and with the lead, and both
// figures are printed beside the block's. Only the block's figure is checked.
class agt_sched_bursty_test extends agt_sched_pkg::agt_sched_fairness_test;
  agt_tb_sched_env handle;
  bit              narrow;
  int              depth       = 3;
  int              burst_most  = 24;
  int              top_up      = 100;
  int              idle_most   = 30000;
  int              target_left = 1300;
  int              run_limit   = 2000000;
  int              runs[2]     = '{0, agt_sched_pkg::BUDGET_BEATS};

  function new(string name, agt_tb_sched_env handle, agt_sched_pkg::agt_sched_dist_e shape, bit narrow,
               int length, longint unsigned seed = 1);
    super.new(name, handle, shape, 0, seed);
    this.handle = handle;
    this.narrow = narrow;
    this.length = length;
    flows       = 128;
    if (length == 64) begin
      target_left = 6000;
      top_up      = 20;
      idle_most   = 3000;
    end
  endfunction

  virtual task run();
    agt_sched_pkg::agt_sched_packet_t record_q[$], sent_q[$];
    agt_sched_pkg::agt_sched_demand   demand;
    agt_pkt                           waiting[int][$];
    real                              rate_q[$];
    int                               burst_left[$], sent[$];
    longint                           idle_till[$];
    int                               id, left, dropped;
    longint                           released;

    demand = new(rng.next());
    demand.draw(shape, flows, 1.0, narrow ? 2.0 : 100.0, rate_q);
    void'(tiers.choose(rate_q, agt_sched_pkg::TIERS));
    configure_class(0, 0, rank, 0);
    foreach (tiers.supply[t]) configure_tier(0, t, tiers.inv_weight(t));
    for (int f = 0; f < flows; f++) begin
      configure_flow(f, 0, tiers.tier_of(rate_q[f]));
      burst_left.push_back(0);
      sent.push_back(0);
      idle_till.push_back(0);
    end
    $display("[sched] %-28s %0d flows, %0d bytes, inverse weights %0d to %0d, bursts of 1 to %0d, depth %0d, top-up every %0d cycles, idle up to %0d cycles, until %0d packets left",
             name, flows, length, tiers.inv_weight(tiers.supply.size() - 1), tiers.inv_weight(0), burst_most,
             depth, top_up, idle_most, target_left);

    // Bursts and idle times
    env.clear_record();
    released = env.now();
    left     = 0;
    dropped  = 0;
    while (left < target_left && env.now() - released < run_limit) begin
      for (int f = 0; f < flows; f++) begin
        while (waiting[f].size() > 0 && waiting[f][0].fate != FATE_PENDING) begin
          if (waiting[f][0].fate == FATE_SENT) left++;
          else dropped++;
          void'(waiting[f].pop_front());
        end
        if (idle_till[f] > env.now()) continue;
        if (burst_left[f] == 0) burst_left[f] = rng.range(1, burst_most);
        while (burst_left[f] > 0 && waiting[f].size() < depth) begin
          send(f, length, id);
          waiting[f].push_back(handle.packet_q[handle.packet_q.size() - 1]);
          sent[f]++;
          burst_left[f]--;
        end
        if (burst_left[f] == 0 && rng.uniform() < 0.5) idle_till[f] = env.now() + rng.range(0, idle_most);
      end
      env.wait_cycles(top_up);
    end
    check(left >= target_left, $sformatf("%0d packets left within %0d cycles, %0d needed", left, run_limit,
                                         target_left));
    wait_drained();

    // Packets that left
    env.record(record_q);
    foreach (record_q[i]) if (record_q[i].first_beat >= 0) sent_q.push_back(record_q[i]);
    $display("[sched] %-28s %0d packets sent, %0d left, %0d dropped at ingress, cycles %0d to %0d", name,
             record_q.size(), sent_q.size(), record_q.size() - sent_q.size(), released, env.now());
    check(sent_q.size() >= target_left, $sformatf("%0d packets left, %0d needed", sent_q.size(), target_left));

    meter.add_schedule(sent_q, flow_inv, flow_list, released);
    check(first_beats(sent_q, released), "fairness");
    replay(sent_q);
    check(model.report(name), "tier rules");
    release_class(0);
  endtask

  // ---------------------------------------------------------------------------
  // Figures against the WFQ start
  // ---------------------------------------------------------------------------
  // Prints the block's figure and worst packets, then the same for the tiered
  // discipline without a pipeline and with the lead. Returns the block's
  // verdict.
  protected function bit first_beats(agt_sched_pkg::agt_sched_packet_t sent_q[$], longint released);
    agt_sched_pkg::agt_sched_tier_run run;
    bit                               met;
    met = figure("block", sent_q, 1);
    foreach (runs[b]) begin
      run              = new(model);
      run.budget_beats = runs[b];
      if (!run.run(sent_q)) begin
        check(0, $sformatf("tiered discipline, budget %0d beats, runs to the end", runs[b]));
        continue;
      end
      void'(figure((runs[b] == 0) ? "discipline without pipeline" : $sformatf("discipline, lead %0d beats", runs[b]),
                   run.result, 0));
      if (runs[b] == 0) compare_block(sent_q, run);
    end
    return met;
  endfunction

  protected function bit figure(string label, agt_sched_pkg::agt_sched_packet_t packets[$], bit verdict);
    agt_sched_pkg::agt_sched_fairness result;
    agt_sched_pkg::agt_sched_wfq      wfq;
    real                              error, late, early;
    int                               late_at, early_at;
    result   = new();
    wfq      = meter.schedule;
    late     = 0.0;
    early    = 0.0;
    late_at  = -1;
    early_at = -1;
    foreach (packets[i]) begin
      if (packets[i].first_beat < 0) continue;
      error = real'(packets[i].first_beat) - wfq.start(packets[i].id);
      result.add(wfq.start(packets[i].id), real'(packets[i].first_beat));
      if (error > late) begin late = error; late_at = i; end
      if (-error > early) begin early = -error; early_at = i; end
    end
    $display("[sched] %-28s %-28s %8.4f%% of %0d packets within %0d cycles (1.47 us) of WFQ, first beats%s",
             name, label, 100.0 * result.fraction(), result.total, result.window,
             verdict ? $sformatf(", target %.1f%%: %s", 100.0 * result.target,
                                 agt_sched_pkg::agt_sched_verdict(result.fraction() >= result.target &&
                                                                  result.total > 0)) : "");
    if (early_at >= 0) worst(label, "early", packets[early_at], wfq);
    if (late_at >= 0) worst(label, "late", packets[late_at], wfq);
    return result.total > 0 && result.fraction() >= result.target;
  endfunction

  protected function void worst(string label, string side, agt_sched_pkg::agt_sched_packet_t packet,
                                agt_sched_pkg::agt_sched_wfq wfq);
    $display("[sched] %-28s %-28s worst %-5s packet %0d flow %0d list %0d inverse weight %0d, arrival %0d, first beat %0d against WFQ %0.1f (%0.1f cycles)",
             name, label, side, packet.id, packet.flow, model.list_of(packet.flow), model.weight_of(packet.flow),
             packet.arrival, packet.first_beat, wfq.start(packet.id),
             real'(packet.first_beat) - wfq.start(packet.id));
  endfunction

  // Block against the discipline without a pipeline, packet by packet
  protected function void compare_block(agt_sched_pkg::agt_sched_packet_t sent_q[$],
                                        agt_sched_pkg::agt_sched_tier_run run);
    longint model_first[int];
    longint difference, most;
    int     most_at, over;
    foreach (run.result[i]) model_first[run.result[i].id] = run.result[i].first_beat;
    most    = 0;
    most_at = -1;
    over    = 0;
    foreach (sent_q[i]) begin
      difference = sent_q[i].first_beat - model_first[sent_q[i].id];
      if (difference > agt_sched_pkg::FAIRNESS_CYCLES || difference < -agt_sched_pkg::FAIRNESS_CYCLES) over++;
      if (difference < 0) difference = -difference;
      if (difference > most) begin most = difference; most_at = i; end
    end
    $display("[sched] %-28s block against the discipline without pipeline: %0d packets more than %0d cycles apart, most %0d cycles",
             name, over, agt_sched_pkg::FAIRNESS_CYCLES, most);
    if (most_at >= 0)
      $display("[sched] %-28s   packet %0d flow %0d list %0d: block first beat %0d, discipline %0d, tag %0d",
               name, sent_q[most_at].id, sent_q[most_at].flow, model.list_of(sent_q[most_at].flow),
               sent_q[most_at].first_beat, model_first[sent_q[most_at].id], run.value_of[sent_q[most_at].id]);
    if ($test$plusargs("sched_dump"))
      foreach (sent_q[i])
        $display("[sched] bursty %0d flow %0d list %0d arrival %0d block %0d discipline %0d appended %0d behind %0d tag %0d",
                 sent_q[i].id, sent_q[i].flow, model.list_of(sent_q[i].flow), sent_q[i].arrival,
                 sent_q[i].first_beat, model_first[sent_q[i].id], run.appended_at[sent_q[i].id],
                 run.ahead_of[sent_q[i].id], run.value_of[sent_q[i].id]);
  endfunction
endclass
