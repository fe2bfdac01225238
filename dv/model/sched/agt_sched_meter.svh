// =============================================================================
// agt_sched_meter.svh : fairness, pacing, throughput and decision rate
// =============================================================================

// Every report prints its figure beside the target and returns 1 when the
// target is met. The verdict words are "met" and "MISSED".
function automatic string agt_sched_verdict(bit met);
  return met ? "met" : "MISSED";
endfunction

// -----------------------------------------------------------------------------
// Fairness against exact WFQ
// -----------------------------------------------------------------------------
class agt_sched_fairness;
  int  window = FAIRNESS_CYCLES;
  real target = FAIRNESS_TARGET;
  int           total;
  int           hits;
  real          worst_early;
  real          worst_late;
  agt_sched_wfq schedule;

  function new();
    clear();
  endfunction

  function void clear();
    total       = 0;
    hits        = 0;
    worst_early = 0.0;
    worst_late  = 0.0;
  endfunction

  function void add(real expected, real observed);
    real error;
    error = observed - expected;
    total++;
    if (error <= real'(window) && error >= -real'(window)) hits++;
    if (error > worst_late) worst_late = error;
    if (-error > worst_early) worst_early = -error;
  endfunction

  // Runs exact WFQ over the packets that left, with each flow at its tier
  // weight, and compares each packet's last beat with its WFQ departure.
  // Equal finish tags go to the lower list of list_of, then by arrival, and
  // a flow missing from list_of counts as list 0. Packets that arrived while
  // their class was held count as arriving at the release cycle.
  function void add_schedule(agt_sched_packet_t packets[$], int inv_weight[int], int list_of[int],
                             longint released = 0, int tag_overhead = FRAME_OVERHEAD);
    agt_sched_wfq wfq;
    wfq      = new();
    schedule = wfq;
    wfq.tag_overhead = tag_overhead;
    foreach (packets[i])
      if (packets[i].last_beat >= 0)
        wfq.add(packets[i].id, packets[i].flow, inv_weight[packets[i].flow], packets[i].length,
                (packets[i].arrival > released) ? packets[i].arrival : released,
                list_of.exists(packets[i].flow) ? list_of[packets[i].flow] : 0);
    if (wfq.count() == 0) return;
    wfq.run();
    foreach (packets[i])
      if (packets[i].last_beat >= 0) add(wfq.departure(packets[i].id), real'(packets[i].last_beat));
  endfunction

  function real fraction();
    return (total == 0) ? 0.0 : real'(hits) / real'(total);
  endfunction

  function bit report(string name);
    bit met;
    met = (total > 0) && (fraction() >= target);
    $display("[sched] %-28s fairness %8.4f%% of %0d packets within %0d cycles of WFQ (worst %0.1f early, %0.1f late), target %.1f%%: %s",
             name, 100.0 * fraction(), total, window, worst_early, worst_late,
             100.0 * target, agt_sched_verdict(met));
    return met;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Pacing against the due cycle
// -----------------------------------------------------------------------------
// Eligible times follow from port events alone. Per flow, in per-flow order,
// E[1] = A[1] x 4096 and E[k+1] = max(E[k] + L[k] x PACE_INTERVAL,
// A[k+1] x 4096) in units of 2^-12 cycle, where A is the cycle of the last
// beat at the source port. The packet is due at floor(E / 4096) and departs
// at its first MAC beat. Only packets that left take a place in the sequence.
class agt_sched_pacing;
  int               window = PACING_CYCLES;
  real              target = PACING_TARGET;
  int               total;
  int               hits;
  int               early;
  int               late;
  longint           worst_early;
  longint           worst_late;
  protected longint eligible[int];
  protected longint work[int];

  function new();
    clear();
  endfunction

  function void clear();
    total       = 0;
    hits        = 0;
    early       = 0;
    late        = 0;
    worst_early = 0;
    worst_late  = 0;
    eligible.delete();
    work.delete();
  endfunction

  // due cycle of the next packet of a flow, which moves the flow on
  function longint due(int flow, int pace_interval, int length, longint arrival);
    longint next;
    next = arrival * 4096;
    if (eligible.exists(flow) && eligible[flow] + work[flow] > next) next = eligible[flow] + work[flow];
    eligible[flow] = next;
    work[flow]     = longint'(length) * longint'(pace_interval);
    return next >>> 12;
  endfunction

  protected function void count(longint error);
    total++;
    if (error > window) late++;
    else if (error < -window) early++;
    else hits++;
    if (error > worst_late) worst_late = error;
    if (-error > worst_early) worst_early = -error;
  endfunction

  // packets of one flow in per-flow order
  function void add(int flow, int pace_interval, int length, longint arrival, longint departure);
    count(departure - due(flow, pace_interval, length, arrival));
  endfunction

  // Every packet of the given flows that left, each flow in arrival order,
  // which is per-flow order when a flow uses one source. Packets due before
  // from or after till are left out of the figure.
  function void add_record(agt_sched_packet_t packets[$], int pace_interval[int],
                           longint from = 0, longint till = 64'h3FFF_FFFF_FFFF_FFFF);
    longint key_q[$];
    int     index_q[$], sorted[$];
    longint due_cycle;
    foreach (packets[i])
      if (packets[i].first_beat >= 0 && pace_interval.exists(packets[i].flow)) begin
        key_q.push_back(packets[i].arrival);
        index_q.push_back(i);
      end
    agt_sched_sort_index(key_q, sorted);
    foreach (sorted[n]) begin
      agt_sched_packet_t packet = packets[index_q[sorted[n]]];
      due_cycle = due(packet.flow, pace_interval[packet.flow], packet.length, packet.arrival);
      if (due_cycle >= from && due_cycle <= till) count(packet.first_beat - due_cycle);
    end
  endfunction

  // The same packets on an ideal wire that starts each at its due cycle, or
  // once the wire is free, in order of due cycle and never early. Packets of
  // other flows are not on this wire. Prints the share within the window.
  function void report_ideal(string name, agt_sched_packet_t packets[$], int pace_interval[int],
                             longint from = 0, longint till = 64'h3FFF_FFFF_FFFF_FFFF);
    agt_sched_pacing reference;
    longint          key_q[$], due_q[$];
    int              index_q[$], sorted[$], order[$];
    longint          free_tick, start_tick, late, worst;
    int              count, on_time;
    reference = new();
    foreach (packets[i])
      if (packets[i].first_beat >= 0 && pace_interval.exists(packets[i].flow)) begin
        key_q.push_back(packets[i].arrival);
        index_q.push_back(i);
      end
    agt_sched_sort_index(key_q, sorted);
    foreach (sorted[n])
      due_q.push_back(reference.due(packets[index_q[sorted[n]]].flow,
                                    pace_interval[packets[index_q[sorted[n]]].flow],
                                    packets[index_q[sorted[n]]].length, packets[index_q[sorted[n]]].arrival));
    agt_sched_sort_index(due_q, order);
    free_tick = 0;
    count     = 0;
    on_time   = 0;
    worst     = 0;
    foreach (order[n]) begin
      agt_sched_packet_t packet = packets[index_q[sorted[order[n]]]];
      start_tick = due_q[order[n]] * TICKS_PER_CYCLE;
      if (free_tick > start_tick) start_tick = free_tick;
      free_tick = start_tick + TICKS_PER_BYTE * (packet.length + FRAME_OVERHEAD);
      if (due_q[order[n]] < from || due_q[order[n]] > till) continue;
      late = (start_tick + TICKS_PER_CYCLE - 1) / TICKS_PER_CYCLE - due_q[order[n]];
      count++;
      if (late <= window) on_time++;
      if (late > worst) worst = late;
    end
    $display("[sched] %-28s pacing on an ideal wire %8.4f%% of %0d packets within %0d cycles (worst %0d late)",
             name, (count == 0) ? 0.0 : 100.0 * real'(on_time) / real'(count), count, window, worst);
  endfunction

  function real fraction();
    return (total == 0) ? 0.0 : real'(hits) / real'(total);
  endfunction

  function bit report(string name);
    bit met;
    met = (total > 0) && (fraction() >= target);
    $display("[sched] %-28s pacing %8.4f%% of %0d packets within %0d cycles of their due cycle, %0d early and %0d late beyond it (worst %0d early, %0d late), target %.1f%%: %s",
             name, 100.0 * fraction(), total, window, early, late, worst_early, worst_late,
             100.0 * target, agt_sched_verdict(met));
    return met;
  endfunction

  // no paced packet may depart more than the window ahead of its due cycle
  function bit report_early(string name);
    $display("[sched] %-28s pacing %0d of %0d packets more than %0d cycles early, none allowed: %s",
             name, early, total, window, agt_sched_verdict(total > 0 && early == 0));
    return total > 0 && early == 0;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Egress throughput against 100 GbE
// -----------------------------------------------------------------------------
// A frame counts its length plus 20 bytes in the cycle of its last beat. The
// window is shrunk to run from one frame end to another, so that a jumbo frame
// cut by the window edge does not bias the figure.
class agt_sched_throughput;
  real              target = THROUGHPUT_TARGET;
  protected longint time_q[$];
  protected int     length_q[$];

  function void clear();
    time_q.delete();
    length_q.delete();
  endfunction

  function void add(int length, longint last_beat);
    time_q.push_back(last_beat);
    length_q.push_back(length);
  endfunction

  function real ratio(longint from, longint till);
    longint bytes, first, last;
    first = -1;
    last  = -1;
    foreach (time_q[i]) if (time_q[i] >= from && time_q[i] <= till) begin
      if (first < 0 || time_q[i] < first) first = time_q[i];
      if (last < 0 || time_q[i] > last) last = time_q[i];
    end
    if (first < 0 || last <= first) return 0.0;
    bytes = 0;
    foreach (time_q[i])
      if (time_q[i] > first && time_q[i] <= last) bytes += length_q[i] + FRAME_OVERHEAD;
    return real'(bytes) / (LINE_BYTES * real'(last - first));
  endfunction

  function bit report(string name, longint from, longint till);
    bit  met;
    real figure;
    figure = ratio(from, till);
    met    = figure >= target;
    $display("[sched] %-28s throughput %8.4f%% of 100 GbE over cycles %0d to %0d, target %.1f%%: %s",
             name, 100.0 * figure, from, till, 100.0 * target, agt_sched_verdict(met));
    return met;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Decisions per cycle
// -----------------------------------------------------------------------------
// Each packet is one decision, counted in the cycle of its first beat.
class agt_sched_decision_rate;
  real              target = DECISION_TARGET;
  protected longint time_q[$];

  function void clear();
    time_q.delete();
  endfunction

  function void add(longint first_beat);
    time_q.push_back(first_beat);
  endfunction

  function real rate(longint from, longint till);
    int count;
    count = 0;
    if (till <= from) return 0.0;
    foreach (time_q[i]) if (time_q[i] > from && time_q[i] <= till) count++;
    return real'(count) / real'(till - from);
  endfunction

  function bit report(string name, longint from, longint till);
    bit  met;
    real figure;
    figure = rate(from, till);
    met    = figure >= target;
    $display("[sched] %-28s decisions %0.4f per cycle over cycles %0d to %0d, target %0.4f: %s",
             name, figure, from, till, target, agt_sched_verdict(met));
    return met;
  endfunction
endclass
