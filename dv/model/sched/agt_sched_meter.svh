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
  int  total;
  int  hits;
  real worst_early;
  real worst_late;

  function new();
    clear();
  endfunction

  function void clear();
    total       = 0;
    hits      = 0;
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
  // Packets that arrived while their class was held count as arriving at
  // the release cycle.
  function void add_schedule(agt_sched_packet_t packets[$], int inv_weight[int],
                             longint released = 0, int tag_overhead = FRAME_OVERHEAD);
    agt_sched_wfq wfq;
    wfq = new();
    wfq.tag_overhead = tag_overhead;
    foreach (packets[i])
      if (packets[i].last_beat >= 0)
        wfq.add(packets[i].id, packets[i].flow, inv_weight[packets[i].flow], packets[i].length,
                (packets[i].arrival > released) ? packets[i].arrival : released);
    if (wfq.count() == 0) return;
    wfq.run();
    foreach (packets[i])
      if (packets[i].last_beat >= 0)
        add(wfq.departure(packets[i].id), real'(packets[i].last_beat));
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
// Pacing against the eligible time
// -----------------------------------------------------------------------------
// Eligible times follow the flow's departures as the block computes them, with
// the first beat at the MAC standing in for the decision time. A packet that
// arrives after its eligible time is due at its arrival.
class agt_sched_pacing;
  int     window = PACING_CYCLES;
  real    target = PACING_TARGET;
  int     total;
  int     hits;
  longint worst_early;
  longint worst_late;
  protected longint eligible[int];

  function new();
    clear();
  endfunction

  function void clear();
    total       = 0;
    hits      = 0;
    worst_early = 0;
    worst_late  = 0;
    eligible.delete();
  endfunction

  // packets of one flow in departure order
  function void add(int flow, int pace_interval, int length, longint arrival, longint leave);
    longint due, error, base;
    if (!eligible.exists(flow)) eligible[flow] = 0;
    due   = (eligible[flow] > arrival) ? eligible[flow] : arrival;
    error = leave - due;
    total++;
    if (error <= window && error >= -window) hits++;
    if (error > worst_late) worst_late = error;
    if (-error > worst_early) worst_early = -error;
    base           = (eligible[flow] > leave) ? eligible[flow] : leave;
    eligible[flow] = base + ((longint'(length) * longint'(pace_interval)) >>> 12);
  endfunction

  function real fraction();
    return (total == 0) ? 0.0 : real'(hits) / real'(total);
  endfunction

  function bit report(string name);
    bit met;
    met = (total > 0) && (fraction() >= target);
    $display("[sched] %-28s pacing %8.4f%% of %0d packets within %0d cycles of eligible time (worst %0d early, %0d late), target %.1f%%: %s",
             name, 100.0 * fraction(), total, window, worst_early, worst_late,
             100.0 * target, agt_sched_verdict(met));
    return met;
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
