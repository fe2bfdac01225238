// =============================================================================
// agt_sched_wfq.svh : exact WFQ with GPS virtual time
// =============================================================================

// Time runs in ticks of 1/125 cycle, so a byte on the 100 GbE wire is exactly
// four ticks and link times stay integral. GPS virtual time is a real.
class agt_sched_wfq;
  int tag_overhead = FRAME_OVERHEAD;
  int rate_divisor = 1;

  // ---------------------------------------------------------------------------
  // Input, by order of add()
  // ---------------------------------------------------------------------------
  protected int     id_q[$];
  protected int     flow_q[$];
  protected int     inv_q[$];
  protected int     length_q[$];
  protected longint arrival_q[$];
  protected int     list_q[$];
  protected int     index_of[int];

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  protected real    start_tag_q[$];
  protected real    finish_tag_q[$];
  protected longint start_tick_q[$];
  protected longint depart_tick_q[$];
  protected int     order_q[$];

  // ---------------------------------------------------------------------------
  // GPS state
  // ---------------------------------------------------------------------------
  protected real           gps_v;
  protected real           gps_time;
  protected real           flow_last[int];
  protected int            flow_inv[int];
  protected bit            flow_busy[int];
  protected int            busy_by_inv[int];
  protected int            busy_flows;
  protected agt_sched_heap gps_heap;

  function new();
    gps_heap = new();
  endfunction

  function void clear();
    id_q.delete();
    flow_q.delete();
    inv_q.delete();
    length_q.delete();
    arrival_q.delete();
    list_q.delete();
    index_of.delete();
    order_q.delete();
  endfunction

  // Equal finish tags go to the lower list, {class, tier}, then to the
  // earlier arrival.
  function void add(int id, int flow, int inv_weight, int length, longint arrival, int list = 0);
    index_of[id] = id_q.size();
    id_q.push_back(id);
    flow_q.push_back(flow);
    inv_q.push_back(inv_weight);
    length_q.push_back(length);
    arrival_q.push_back(arrival);
    list_q.push_back(list);
  endfunction

  // ---------------------------------------------------------------------------
  // GPS virtual time
  // ---------------------------------------------------------------------------
  protected function real phi_sum();
    real sum;
    sum = 0.0;
    foreach (busy_by_inv[inv]) sum += real'(busy_by_inv[inv]) / real'(inv);
    return sum;
  endfunction

  // Work is served at 0.25 byte per tick over the sum of busy weights.
  protected function void gps_advance(real t);
    real rate, next_v, dt;
    int  flow;
    while (busy_flows > 0) begin
      while (gps_heap.size() > 0 &&
             !(flow_busy[gps_heap.top_value()] &&
               flow_last[gps_heap.top_value()] == gps_heap.top_key()))
        gps_heap.pop();
      rate   = 0.25 / real'(rate_divisor) / phi_sum();
      next_v = gps_heap.top_key();
      dt     = (next_v - gps_v) / rate;
      if (gps_time + dt > t) begin
        gps_v   += (t - gps_time) * rate;
        gps_time = t;
        return;
      end
      gps_time += dt;
      gps_v     = next_v;
      while (gps_heap.size() > 0 && gps_heap.top_key() <= gps_v) begin
        flow = gps_heap.top_value();
        if (flow_busy[flow] && flow_last[flow] == gps_heap.top_key()) begin
          flow_busy[flow] = 0;
          busy_by_inv[flow_inv[flow]]--;
          if (busy_by_inv[flow_inv[flow]] == 0) busy_by_inv.delete(flow_inv[flow]);
          busy_flows--;
        end
        gps_heap.pop();
      end
    end
    gps_time = t;
  endfunction

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  function void run();
    longint        key_q[$];
    int            sorted[$];
    int            index, flow, next, served;
    longint        now, tick;
    real           start;
    agt_sched_heap ready;

    start_tag_q.delete();
    finish_tag_q.delete();
    start_tick_q.delete();
    depart_tick_q.delete();
    order_q.delete();
    foreach (id_q[i]) begin
      start_tag_q.push_back(0.0);
      finish_tag_q.push_back(0.0);
      start_tick_q.push_back(0);
      depart_tick_q.push_back(0);
      key_q.push_back(arrival_q[i]);
    end
    agt_sched_sort_index(key_q, sorted);

    // tags at arrival
    gps_v      = 0.0;
    gps_time   = 0.0;
    busy_flows = 0;
    flow_last.delete();
    flow_inv.delete();
    flow_busy.delete();
    busy_by_inv.delete();
    gps_heap.clear();
    foreach (sorted[n]) begin
      index = sorted[n];
      flow  = flow_q[index];
      gps_advance(real'(arrival_q[index] * TICKS_PER_CYCLE));
      if (!flow_last.exists(flow)) flow_last[flow] = 0.0;
      if (!flow_busy.exists(flow)) flow_busy[flow] = 0;
      start = (flow_last[flow] > gps_v) ? flow_last[flow] : gps_v;
      start_tag_q[index]  = start;
      finish_tag_q[index] = start + real'(length_q[index] + tag_overhead) * real'(inv_q[index]);
      flow_last[flow]     = finish_tag_q[index];
      if (!flow_busy[flow]) begin
        flow_busy[flow] = 1;
        flow_inv[flow]  = inv_q[index];
        if (!busy_by_inv.exists(inv_q[index])) busy_by_inv[inv_q[index]] = 0;
        busy_by_inv[inv_q[index]]++;
        busy_flows++;
      end
      gps_heap.push(flow_last[flow], 0, flow);
    end

    // packet by packet, smallest finish tag first, ties to the lower list and
    // then to the earlier arrival
    ready  = new();
    now    = 0;
    next   = 0;
    served = 0;
    while (served < sorted.size()) begin
      if (ready.size() == 0) begin
        tick = arrival_q[sorted[next]] * TICKS_PER_CYCLE;
        if (tick > now) now = tick;
      end
      while (next < sorted.size() && arrival_q[sorted[next]] * TICKS_PER_CYCLE <= now) begin
        ready.push(finish_tag_q[sorted[next]], (longint'(list_q[sorted[next]]) <<< 32) + next,
                   sorted[next]);
        next++;
      end
      index = ready.top_value();
      ready.pop();
      start_tick_q[index]  = now;
      now += longint'(TICKS_PER_BYTE) * rate_divisor * (length_q[index] + FRAME_OVERHEAD);
      depart_tick_q[index] = now;
      order_q.push_back(id_q[index]);
      served++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Queries, times in cycles
  // ---------------------------------------------------------------------------
  function int count();
    return id_q.size();
  endfunction

  function bit has(int id);
    return index_of.exists(id);
  endfunction

  function int order(int n);
    return order_q[n];
  endfunction

  function real departure(int id);
    return real'(depart_tick_q[index_of[id]]) / real'(TICKS_PER_CYCLE);
  endfunction

  function real start(int id);
    return real'(start_tick_q[index_of[id]]) / real'(TICKS_PER_CYCLE);
  endfunction

  function real start_tag(int id);
    return start_tag_q[index_of[id]];
  endfunction

  function real finish_tag(int id);
    return finish_tag_q[index_of[id]];
  endfunction
endclass
