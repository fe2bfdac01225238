// =============================================================================
// agt_sched_tier.svh : tiered discipline, ideal order and rule check
// =============================================================================

// Tags are kept unwrapped in 64 bits. Ordering unwrapped values is what the
// block's 32-bit serial compare must reproduce, so wraparound is checked
// against this model rather than modelled in it.

// -----------------------------------------------------------------------------
// Per-flow rule check state
// -----------------------------------------------------------------------------
class agt_sched_tier_flow;
  int                flow;
  agt_sched_packet_t queue[$];
  bit                listed;
  int                list;
  longint            append_lo;
  longint            append_hi;
  int                cont_decision = -1;
  longint            fprev_lo;
  longint            fprev_hi;
  longint            raise_hi = -(64'sd1 <<< 62);
  bit                served;
  int                last_decision = -1;
  longint            last_dlo = -(64'sd1 <<< 40);
  longint            last_dhi = -(64'sd1 <<< 40);
endclass

class agt_sched_tier;
  localparam longint NO_CYCLE  = -(64'sd1 <<< 62);
  localparam longint END_CYCLE = 64'sd1 <<< 62;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  bit     class_enable[CLASSES];
  int     class_prio[CLASSES];
  int     class_rank[CLASSES];
  longint class_const[CLASSES];
  int     class_min_rate[CLASSES];
  int     class_max_rate[CLASSES];
  int     inv_weight[CLASSES][TIERS];
  int     flow_class[int];
  int     flow_tier[int];
  int     flow_pace[int];

  // ---------------------------------------------------------------------------
  // Timing bounds of the rule check, in cycles
  // ---------------------------------------------------------------------------
  int act_min      = 4;      // last beat accepted to list append, least
  int act_max      = 256;    // and most
  int cont_max     = 64;     // decision to continuation append
  int lead_min     = 8;      // decision to first beat at the MAC, least
  int lead_max     = ((BUDGET_BEATS + MTU_BEATS) * 84 * 4 + 124) / 125 + 135;  // and most
  int merge_max    = 48;     // last beat accepted to arrival time stamp
  int wheel_early  = RELEASE_EARLY;
  int wheel_late   = 512;
  int entry_max    = 6;      // list append to PIFO entry, none waiting
  int pause_lag    = 16;
  int rate_lag     = 64;     // class configuration write to its effect on decisions
  int wait_span    = 64;     // decisions looked back for waiting lists
  int v_latency    = V_LATENCY;
  int v_history    = V_HISTORY;  // cycles of V kept, and cycles after reset on the ranking cycle's V
  int max_messages = 20;

  // The block's reset, counted in the record's cycles. Left unset, the first
  // arrival stands in for it, which is the latest the reset can have been.
  longint reset_cycle = NO_CYCLE;

  // ---------------------------------------------------------------------------
  // Rule check results
  // ---------------------------------------------------------------------------
  int decisions;
  int judged;
  int crowded;
  int errors;
  int ideal_v_binds;
  int errors_by_kind[string];
  int excused_by_kind[string];

  // start tag of each decision of the last ideal order, and the number of
  // its ranks in which V was ahead of the flow's F_prev
  longint ideal_start[$];

  // ---------------------------------------------------------------------------
  // Rule check state
  // ---------------------------------------------------------------------------
  protected agt_sched_tier_flow flows[int];
  protected int                 owner[int];
  protected int                 members[LISTS][$];
  protected longint             v_lo[CLASSES];
  protected longint             v_hi[CLASSES];
  protected longint             history_beat[CLASSES][$];
  protected longint             history_vlo[CLASSES][$];
  protected longint             history_vhi[CLASSES][$];
  protected longint             pause_time[$];
  protected bit [7:0]           pause_mask[$];
  protected longint             previous_dlo;
  protected agt_sched_pacing    pace_due;
  protected longint             due_of[int];
  protected longint             first_arrival;

  // spans in which an enabled class may have had a minimum rate, the last
  // one open while min_rate_on is set
  protected longint             min_rate_from[$];
  protected longint             min_rate_till[$];
  protected bit                 min_rate_on;
  protected longint             min_rate_since;

  // lists waiting outside the PIFO
  protected longint             entry_lo[$];
  protected longint             entry_hi[$];
  protected longint             decision_lo[$];
  protected longint             decision_hi[$];
  protected bit                 decision_push[$];
  protected int                 waiting_bound[$];

  function new();
    foreach (inv_weight[c, t]) inv_weight[c][t] = 1;
    foreach (class_enable[c]) begin
      class_enable[c]   = 0;
      class_prio[c]     = 0;
      class_rank[c]     = RANK_START_TAG;
      class_const[c]    = 0;
      class_min_rate[c] = 0;
      class_max_rate[c] = 0;
      v_lo[c]           = 0;
      v_hi[c]           = 0;
    end
    previous_dlo  = -(64'sd1 <<< 40);
    first_arrival = END_CYCLE;
    min_rate_on   = 0;
    pace_due      = new();
    decisions     = 0;
    judged        = 0;
    crowded       = 0;
    errors        = 0;
  endfunction

  // The write takes effect between cycles from and till. Without them a
  // minimum rate counts from before the first cycle, and a clear leaves the
  // span open to the end of the record, so an undated write only widens the
  // cycles in which choices are not judged on rank.
  function void set_class(int cls, bit enable, int prio, int rank, longint const_value = 0,
                          int min_rate = 0, int max_rate = 0, longint from = NO_CYCLE,
                          longint till = NO_CYCLE);
    bit any;
    class_enable[cls]   = enable;
    class_prio[cls]     = prio;
    class_rank[cls]     = rank;
    class_const[cls]    = const_value;
    class_min_rate[cls] = min_rate;
    class_max_rate[cls] = max_rate;

    // minimum rate spans
    any = 0;
    foreach (class_min_rate[c]) if (class_enable[c] && class_min_rate[c] != 0) any = 1;
    if (any && !min_rate_on) begin
      min_rate_on    = 1;
      min_rate_since = from;
    end
    if (!any && min_rate_on) begin
      min_rate_on = 0;
      min_rate_from.push_back(min_rate_since);
      min_rate_till.push_back((till == NO_CYCLE) ? END_CYCLE : till);
    end
  endfunction

  // an enabled class may have had a minimum rate at some cycle from..till
  function bit min_rate_between(longint from, longint till);
    if (min_rate_on && min_rate_since <= till) return 1;
    foreach (min_rate_from[i]) if (min_rate_from[i] <= till && min_rate_till[i] >= from) return 1;
    return 0;
  endfunction

  function void set_tier(int cls, int tier, int inv);
    inv_weight[cls][tier] = inv;
  endfunction

  function void set_flow(int flow, int cls, int tier, int pace_interval = 0);
    flow_class[flow] = cls;
    flow_tier[flow]  = tier;
    flow_pace[flow]  = pace_interval;
  endfunction

  function int list_of(int flow);
    return flow_class[flow] * TIERS + flow_tier[flow];
  endfunction

  function int weight_of(int flow);
    return inv_weight[flow_class[flow]][flow_tier[flow]];
  endfunction

  function bit tag_program(int cls);
    return class_rank[cls] == RANK_START_TAG || class_rank[cls] == RANK_FINISH_TAG;
  endfunction

  // last part of the rank key: the list id under a tag program, else zero
  function int tie_of(int list);
    return tag_program(list / TIERS) ? list : 0;
  endfunction

  protected function longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  protected function longint min2(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  // ===========================================================================
  // Ideal order
  // ===========================================================================
  // Every packet is queued before the first decision, activations in arrival
  // order, and a continuation is appended at its decision. Every class is
  // eligible. Flows start with F_prev at or behind V, as after reset. V moves
  // at each decision here, where the block moves it when the packet reaches
  // the wire, and ranks take V at the decision. The block takes V of the
  // head packet's arrival, which is zero here, or of its ranking cycle when
  // the arrival is too old. Either trails V here, so the block gives the
  // same ranks while every continuation's F_prev is at or past V, and
  // ideal_v_binds counts the ranks where it was not. Without cycles the
  // order cannot tell which V the block took for those.
  function void ideal_order(agt_sched_packet_t packets[$], ref int ids[$]);
    longint v[CLASSES];
    longint fprev[int];
    longint head_start[int];
    longint head_value[int];
    int     queue[int][$];
    int     lists[LISTS][$];
    bit     present[LISTS];
    longint key_value[LISTS];
    longint key_seq[LISTS];
    longint entry_count, key_q[$];
    int     sorted[$];
    int     best, flow, index, cls;

    ids.delete();
    ideal_start.delete();
    ideal_v_binds = 0;
    foreach (v[c]) v[c] = 0;
    foreach (present[l]) present[l] = 0;
    entry_count = 0;
    foreach (packets[i]) key_q.push_back(packets[i].arrival);
    agt_sched_sort_index(key_q, sorted);

    foreach (sorted[n]) begin
      flow = packets[sorted[n]].flow;
      queue[flow].push_back(sorted[n]);
      if (queue[flow].size() == 1) begin
        ideal_head(flow, packets[sorted[n]], v, fprev, head_start, head_value);
        lists[list_of(flow)].push_back(flow);
        if (!present[list_of(flow)]) begin
          present[list_of(flow)]   = 1;
          key_value[list_of(flow)] = head_value[flow];
          key_seq[list_of(flow)]   = entry_count++;
        end
      end
    end

    forever begin
      best = -1;
      for (int l = 0; l < LISTS; l++) begin
        if (!present[l]) continue;
        if (best < 0 || ideal_before(l, best, key_value, key_seq)) best = l;
      end
      if (best < 0) break;

      flow  = lists[best].pop_front();
      index = queue[flow].pop_front();
      cls   = flow_class[flow];
      ids.push_back(packets[index].id);
      ideal_start.push_back(head_start[flow]);
      if (tag_program(cls)) v[cls] = max2(v[cls], head_start[flow]);

      if (lists[best].size() > 0) begin
        key_value[best] = head_value[lists[best][0]];
        key_seq[best]   = entry_count++;
      end else begin
        present[best] = 0;
      end
      if (queue[flow].size() > 0) begin
        if (fprev[flow] < v[cls]) ideal_v_binds++;
        ideal_head(flow, packets[queue[flow][0]], v, fprev, head_start, head_value);
        lists[best].push_back(flow);
        if (!present[best]) begin
          present[best]   = 1;
          key_value[best] = head_value[flow];
          key_seq[best]   = entry_count++;
        end
      end
    end
  endfunction

  protected function bit ideal_before(int a, int b, ref longint key_value[LISTS], ref longint key_seq[LISTS]);
    int prio_a, prio_b;
    prio_a = 7 - class_prio[a / TIERS];
    prio_b = 7 - class_prio[b / TIERS];
    if (prio_a != prio_b) return prio_a < prio_b;
    if (key_value[a] != key_value[b]) return key_value[a] < key_value[b];
    if (tie_of(a) != tie_of(b)) return tie_of(a) < tie_of(b);
    return key_seq[a] < key_seq[b];
  endfunction

  protected function void ideal_head(int flow, agt_sched_packet_t packet, ref longint v[CLASSES],
                                     ref longint fprev[int], ref longint head_start[int],
                                     ref longint head_value[int]);
    longint start, finish;
    int     cls;
    cls = flow_class[flow];
    if (!fprev.exists(flow)) fprev[flow] = 0;
    start  = tag_program(cls) ? max2(fprev[flow], v[cls]) : v[cls];
    finish = start + longint'(packet.length) * weight_of(flow);
    fprev[flow]      = finish;
    head_start[flow] = start;
    case (class_rank[cls])
      RANK_START_TAG:  head_value[flow] = start;
      RANK_FINISH_TAG: head_value[flow] = finish;
      RANK_ARRIVAL:    head_value[flow] = packet.arrival;
      RANK_CONSTANT:   head_value[flow] = class_const[cls];
      default:         head_value[flow] = 0;
    endcase
  endfunction

  // ===========================================================================
  // Rule check
  // ===========================================================================
  // Feed arrivals, pause changes and departures in cycle order.

  function void pause(longint cycle, bit [7:0] mask);
    pause_time.push_back(cycle);
    pause_mask.push_back(mask);
  endfunction

  protected function bit [7:0] pause_at(longint cycle, output int next);
    bit [7:0] mask;
    mask = '0;
    next = 0;
    while (next < pause_time.size() && pause_time[next] <= cycle) begin
      mask = pause_mask[next];
      next++;
    end
    return mask;
  endfunction

  function bit paused(int cls, longint cycle);
    int       next;
    bit [7:0] mask;
    mask = pause_at(cycle, next);
    return mask[cls];
  endfunction

  function bit paused_all(int cls, longint from, longint till);
    int       next;
    bit [7:0] mask;
    mask = pause_at(from, next);
    if (!mask[cls]) return 0;
    for (int i = next; i < pause_time.size() && pause_time[i] <= till; i++)
      if (!pause_mask[i][cls]) return 0;
    return 1;
  endfunction

  function bit paused_any(int cls, longint from, longint till);
    int       next;
    bit [7:0] mask;
    mask = pause_at(from, next);
    if (mask[cls]) return 1;
    for (int i = next; i < pause_time.size() && pause_time[i] <= till; i++)
      if (pause_mask[i][cls]) return 1;
    return 0;
  endfunction

  // V seen by a rank in a given cycle: it moves at the first beat of each
  // packet of a tag program and is seen v_latency cycles later. The least
  // and most values come from the start tag ranges of the packets sent.
  protected function longint v_lo_at(int cls, longint cycle);
    for (int i = history_beat[cls].size() - 1; i >= 0; i--)
      if (history_beat[cls][i] + v_latency <= cycle) return history_vlo[cls][i];
    return 0;
  endfunction

  protected function longint v_hi_at(int cls, longint cycle);
    for (int i = history_beat[cls].size() - 1; i >= 0; i--)
      if (history_beat[cls][i] + v_latency <= cycle) return history_vhi[cls][i];
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // V of the start tag
  // ---------------------------------------------------------------------------
  // A rank takes V of its head packet's time cycle a, and V of its ranking
  // cycle r when a is after r or more than v_history - 1 cycles before it,
  // when V crossed a lap boundary between the two, or when r is within
  // v_history cycles of reset. Both cycles are known only as windows, so the
  // range covers every pair the windows allow, and each case is taken only
  // over the cycles where it can hold.
  protected function void start_v_range(int cls, longint time_lo, longint time_hi, longint rank_lo,
                                        longint rank_hi, output longint lo, output longint hi);
    longint warm_end, from, till, rank_from, rank_till, lap_floor, lap_next;
    warm_end = ((reset_cycle == NO_CYCLE) ? first_arrival : reset_cycle) + v_history;
    lo       = END_CYCLE;
    hi       = NO_CYCLE;

    // time cycle, in the lap of the ranking cycle
    rank_from = max2(rank_lo, warm_end);
    from      = max2(time_lo, rank_from - (v_history - 1));
    till      = min2(time_hi, rank_hi);
    if (rank_from <= rank_hi && from <= till) begin
      rank_from = max2(rank_from, from);
      rank_till = min2(rank_hi, till + v_history - 1);
      lap_floor = (v_lo_at(cls, rank_from) >>> V_LAP_BITS) <<< V_LAP_BITS;
      if (v_hi_at(cls, till) >= max2(lap_floor, v_lo_at(cls, from))) begin
        lo = min2(lo, max2(lap_floor, v_lo_at(cls, from)));
        hi = max2(hi, v_hi_at(cls, till));
      end

      // ranking cycle, lap boundary crossed after the time cycle
      lap_next = ((v_lo_at(cls, from) >>> V_LAP_BITS) + 1) <<< V_LAP_BITS;
      if (v_hi_at(cls, rank_till) >= max2(lap_next, v_lo_at(cls, rank_from))) begin
        lo = min2(lo, max2(lap_next, v_lo_at(cls, rank_from)));
        hi = max2(hi, v_hi_at(cls, rank_till));
      end
    end

    // ranking cycle, time cycle later
    if (time_hi > rank_lo) begin
      lo = min2(lo, v_lo_at(cls, rank_lo));
      hi = max2(hi, v_hi_at(cls, min2(rank_hi, time_hi - 1)));
    end

    // ranking cycle, time cycle too old
    if (rank_hi - time_lo >= v_history) begin
      lo = min2(lo, v_lo_at(cls, max2(rank_lo, time_lo + v_history)));
      hi = max2(hi, v_hi_at(cls, rank_hi));
    end

    // ranking cycle, just after reset
    if (rank_lo < warm_end) begin
      lo = min2(lo, v_lo_at(cls, rank_lo));
      hi = max2(hi, v_hi_at(cls, min2(rank_hi, warm_end - 1)));
    end
  endfunction

  protected function agt_sched_tier_flow flow_state(int flow);
    if (!flows.exists(flow)) begin
      flows[flow]      = new();
      flows[flow].flow = flow;
    end
    return flows[flow];
  endfunction

  function void arrive(agt_sched_packet_t packet);
    agt_sched_tier_flow state;
    state = flow_state(packet.flow);
    owner[packet.id] = packet.flow;
    first_arrival    = min2(first_arrival, packet.arrival);
    if (flow_pace[packet.flow] != 0)
      due_of[packet.id] = pace_due.due(packet.flow, flow_pace[packet.flow], packet.length, packet.arrival);
    state.queue.push_back(packet);
    if (state.queue.size() == 1 && !state.listed) head_of_line(state);
  endfunction

  // The flow's head packet joins its list once it has arrived and the
  // previous head has been chosen, and, if paced, once the wheel lets it go.
  protected function void head_of_line(agt_sched_tier_flow state);
    agt_sched_packet_t packet;
    longint            lo, hi;
    int                list, at;

    packet = state.queue[0];
    lo = max2(packet.arrival + act_min, state.last_dlo + 1);
    hi = max2(packet.arrival + act_max, state.last_dhi + cont_max);
    state.cont_decision = (state.served && packet.arrival + act_max <= state.last_dlo) ?
                          state.last_decision : -1;
    if (flow_pace[state.flow] != 0 && due_of[packet.id] + wheel_late > hi) begin
      lo = max2(lo, due_of[packet.id] - wheel_early);
      hi = due_of[packet.id] + wheel_late;
      state.cont_decision = -1;
    end

    list              = list_of(state.flow);
    if (!surely_occupied(list, lo, hi)) begin
      entry_lo.push_back(lo);
      entry_hi.push_back(hi);
    end
    state.listed      = 1;
    state.list        = list;
    state.append_lo   = lo;
    state.append_hi   = hi;
    state.raise_hi    = -(64'sd1 <<< 62);
    at = members[list].size();
    while (at > 0 && flows[members[list][at-1]].append_lo > lo) at--;
    members[list].insert(at, state.flow);
  endfunction

  // Value range of a listed flow's key, and of its start tag. The flow is
  // ranked two cycles before its append, and its time cycle is the due cycle
  // of a paced head or the arrival, each up to merge_max cycles late.
  protected function void value_range(agt_sched_tier_flow state, output longint lo, output longint hi,
                                      output longint start_lo, output longint start_hi);
    int     cls;
    longint work, time_lo, seen_lo, seen_hi;
    cls      = flow_class[state.flow];
    work     = longint'(state.queue[0].length) * weight_of(state.flow);
    time_lo  = (flow_pace[state.flow] != 0) ? due_of[state.queue[0].id] : state.queue[0].arrival;
    start_v_range(cls, time_lo, time_lo + merge_max, state.append_lo - 2, state.append_hi - 2, seen_lo,
                  seen_hi);
    start_lo = tag_program(cls) ? max2(state.fprev_lo, seen_lo) : seen_lo;
    start_hi = tag_program(cls) ? max2(state.fprev_hi, seen_hi) : seen_hi;
    case (class_rank[cls])
      RANK_START_TAG:  begin lo = start_lo;                 hi = start_hi; end
      RANK_FINISH_TAG: begin lo = start_lo + work;          hi = start_hi + work; end
      RANK_ARRIVAL:    begin lo = state.queue[0].arrival;   hi = state.queue[0].arrival + merge_max; end
      RANK_PACING:     begin lo = due_of[state.queue[0].id]; hi = lo + merge_max; end
      default:         begin lo = class_const[cls];         hi = class_const[cls]; end
    endcase
    hi = max2(hi, state.raise_hi);
  endfunction

  protected function bit surely_before(agt_sched_tier_flow a, agt_sched_tier_flow b);
    if (a.append_hi < b.append_lo) return 1;
    return a.cont_decision >= 0 && b.cont_decision >= 0 && a.cont_decision < b.cont_decision;
  endfunction

  // Flows of a list that may be its head for a decision no later than dhi
  protected function void candidates(int list, longint dhi, ref agt_sched_tier_flow heads[$]);
    agt_sched_tier_flow state;
    longint             min_hi;
    bit                 continuation_seen;
    heads.delete();
    min_hi            = 64'sh3FFF_FFFF_FFFF_FFFF;
    continuation_seen = 0;
    foreach (members[list][i]) begin
      state = flows[members[list][i]];
      if (state.append_lo > dhi || state.append_lo > min_hi) break;
      if (!(state.cont_decision >= 0 && continuation_seen)) heads.push_back(state);
      if (state.append_hi < min_hi) min_hi = state.append_hi;
      if (state.cont_decision >= 0) continuation_seen = 1;
    end
  endfunction

  protected function bit surely_listed(int list, longint dlo);
    foreach (members[list][i]) begin
      if (flows[members[list][i]].append_lo >= dlo) break;
      if (flows[members[list][i]].append_hi + entry_max < dlo) return 1;
    end
    return 0;
  endfunction

  // ===========================================================================
  // Waiting lists
  // ===========================================================================
  // A list that becomes non-empty waits outside the PIFO, and one list enters
  // in every two-cycle slot. A slot whose pop leaves the popped list
  // non-empty only swaps one waiting list for it, so the number waiting
  // falls only in the other slots. The bound below counts every append that
  // may find its list empty, and every pop that may leave a flow behind, and
  // is taken over the last wait_span decisions by Lindley's recursion. Only
  // a non-empty list can wait, so the bound is cut to the lists holding a
  // flow that may not have been chosen yet.

  // A member surely listed before lo and surely not chosen by hi keeps the
  // list non-empty. A member's head packet that never left counts as kept.
  protected function bit surely_occupied(int list, longint lo, longint hi);
    agt_sched_tier_flow state;
    foreach (members[list][i]) begin
      state = flows[members[list][i]];
      if (state.append_hi >= lo) continue;
      if (state.queue.size() == 0) continue;
      if (state.queue[0].first_beat < 0 || state.queue[0].first_beat - lead_max > hi) return 1;
    end
    return 0;
  endfunction

  protected function int count_entries(longint from, longint till);
    int count;
    count = 0;
    foreach (entry_lo[i]) if (entry_hi[i] >= from && entry_lo[i] <= till) count++;
    return count;
  endfunction

  protected function void trim_entries(longint from);
    while (entry_hi.size() > 0 && entry_hi[0] < from) begin
      void'(entry_lo.pop_front());
      void'(entry_hi.pop_front());
    end
  endfunction

  // Most lists that may wait at the decision being judged, before it pops.
  // Each earlier decision i gives a bound from the lists that may have
  // arrived after it less the free slots surely passed since, and the oldest
  // one also carries the bound recorded at it.
  protected function int waiting_at(longint dlo, longint dhi);
    int     last, first, bound, arrivals, pushes, free_slots, slots;
    longint start;
    last   = decision_lo.size();
    first  = (last > wait_span) ? last - wait_span : 0;
    bound  = 0;
    pushes = 0;
    for (int i = last - 1; i >= first; i--) begin
      // from any time between decision i and the next
      arrivals   = count_entries(decision_lo[i], dhi);
      free_slots = last - i - 1 - pushes;
      if (i + 1 < last) begin
        slots = int'((dlo - decision_hi[i + 1]) / 2) - 1 - pushes;
        if (slots > free_slots) free_slots = slots;
      end
      if (arrivals - free_slots > bound) bound = arrivals - free_slots;

      // from decision i itself, carrying its own bound
      if (i == first && first > 0) begin
        slots = int'((dlo - decision_hi[i]) / 2) - 1 - pushes;
        if (slots > free_slots) free_slots = slots;
        arrivals += waiting_bound[i];
        if (arrivals - free_slots > bound) bound = arrivals - free_slots;
      end
      pushes += decision_push[i];
    end
    // from any time before the first decision, when every slot was free
    if (first == 0) begin
      start = (last > 0) ? decision_lo[0] : dlo;
      arrivals = count_entries(start, dhi);
      if (arrivals - (last - pushes) > bound) bound = arrivals - (last - pushes);
      foreach (entry_hi[e]) begin
        if (entry_hi[e] >= start) continue;
        arrivals   = count_entries(entry_hi[e], dhi);
        free_slots = int'((start - entry_hi[e]) / 2) - 1 + last - pushes;
        if (arrivals - free_slots > bound) bound = arrivals - free_slots;
      end
    end
    return bound;
  endfunction

  // A list of a class that may be ineligible, with a key that may precede
  // the passed-over one, may have taken the push in its place.
  protected function bit ineligible_ahead(int prio, longint value_hi, longint dlo, longint dhi);
    agt_sched_tier_flow heads[$];
    longint             lo, hi, start_lo, start_hi;
    int                 other_cls;
    for (int l = 0; l < LISTS; l++) begin
      other_cls = l / TIERS;
      if (!class_enable[other_cls] || members[l].size() == 0) continue;
      if (class_max_rate[other_cls] == 0 && !paused_any(other_cls, dlo - pause_lag - 4, dhi)) continue;
      if (class_prio[other_cls] > prio) return 1;
      if (class_prio[other_cls] < prio) continue;
      candidates(l, dhi, heads);
      foreach (heads[i]) begin
        value_range(heads[i], lo, hi, start_lo, start_hi);
        if (lo <= value_hi) return 1;
      end
    end
    return 0;
  endfunction

  // Raises a pass-over error unless the specification allows it
  protected function void passed_over(string kind, string text, int waiting, int prio, longint value_hi,
                                      longint dlo, longint dhi);
    string reason;
    reason = "";
    if (waiting > 4) reason = "more than four lists waiting";
    else if (waiting > 0 && ineligible_ahead(prio, value_hi, dlo, dhi)) reason = "ineligible list took the push";
    if (reason == "") begin
      violation(kind, text);
      return;
    end
    if (!excused_by_kind.exists(reason)) excused_by_kind[reason] = 0;
    excused_by_kind[reason]++;
  endfunction

  protected function void violation(string kind, string text);
    errors++;
    if (!errors_by_kind.exists(kind)) errors_by_kind[kind] = 0;
    errors_by_kind[kind]++;
    if (errors <= max_messages) $display("[sched] tier rule %s: %s", kind, text);
  endfunction

  function void depart(int id, longint first_beat);
    agt_sched_tier_flow state, other;
    agt_sched_tier_flow heads[$];
    agt_sched_packet_t  packet;
    longint             dlo, dhi, chosen_lo, chosen_hi, start_lo, start_hi, head_hi, work;
    longint             unused_lo, unused_hi;
    int                 cls, list, other_cls, found, waiting, occupied;
    bit                 any_min_rate, pushed;
    string              where;

    dlo = max2(previous_dlo + 2, first_beat - lead_max);
    dhi = max2(first_beat - lead_min, dlo);
    previous_dlo = dlo;
    decisions++;
    waiting = waiting_at(dlo, dhi);
    occupied = 0;
    foreach (members[l]) if (members[l].size() > 0) occupied++;
    if (waiting > occupied) waiting = occupied;
    if (waiting > 4) crowded++;
    where = $sformatf("decision %0d, packet %0d, first beat %0d", decisions, id, first_beat);

    if (!owner.exists(id)) begin
      violation("unknown", $sformatf("%s: packet never arrived", where));
      return;
    end
    state = flows[owner[id]];
    found = -1;
    foreach (state.queue[i]) if (state.queue[i].id == id) begin found = i; break; end
    if (found < 0) begin
      violation("unknown", $sformatf("%s: packet already left", where));
      return;
    end
    if (found != 0) begin
      violation("flow order", $sformatf("%s: flow %0d head is packet %0d", where, state.flow, state.queue[0].id));
      state.queue.delete(found);
      return;
    end

    packet = state.queue[0];
    cls    = flow_class[state.flow];
    list   = state.list;

    // listed in time
    if (state.append_lo > dhi)
      violation("early", $sformatf("%s: flow %0d could not be listed before cycle %0d", where,
                                   state.flow, state.append_lo));

    // eligible
    if (paused_all(cls, dlo - pause_lag, dhi))
      violation("paused", $sformatf("%s: class %0d paused", where, cls));

    // one FIFO per list
    foreach (members[list][i]) begin
      other = flows[members[list][i]];
      if (other.append_lo > state.append_lo) break;
      if (other != state && surely_before(other, state)) begin
        violation("list order", $sformatf("%s: flow %0d was listed ahead of flow %0d", where,
                                          other.flow, state.flow));
        break;
      end
    end

    // earliest eligible key
    value_range(state, chosen_lo, chosen_hi, start_lo, start_hi);
    any_min_rate = min_rate_between(dlo - rate_lag, dhi);
    if (!any_min_rate) begin
      judged++;
      for (int l = 0; l < LISTS; l++) begin
        if (l == list || members[l].size() == 0) continue;
        other_cls = l / TIERS;
        if (!class_enable[other_cls]) continue;

        // the chosen class was eligible, and so were its other lists
        if (other_cls != cls && class_max_rate[other_cls] != 0) continue;
        if (other_cls != cls && paused_any(other_cls, dlo - pause_lag, dhi)) continue;
        if (class_prio[other_cls] < class_prio[cls]) continue;
        if (!surely_listed(l, dlo)) continue;
        if (class_prio[other_cls] > class_prio[cls]) begin
          passed_over("priority", $sformatf("%s: class %0d chosen while list %0d of class %0d waits", where,
                                            cls, l, other_cls), waiting, class_prio[other_cls],
                      64'sh3FFF_FFFF_FFFF_FFFF, dlo, dhi);
          continue;
        end
        candidates(l, dhi, heads);
        head_hi = -(64'sd1 <<< 62);
        foreach (heads[i]) begin
          value_range(heads[i], unused_lo, unused_hi, start_lo, start_hi);
          if (unused_hi > head_hi) head_hi = unused_hi;
        end
        if (heads.size() > 0 &&
            (head_hi < chosen_lo || (head_hi == chosen_lo && tie_of(l) < tie_of(list)))) begin
          string detail;
          detail = "";
          foreach (heads[i]) begin
            value_range(heads[i], unused_lo, unused_hi, start_lo, start_hi);
            detail = {detail, $sformatf(" (flow %0d appended %0d to %0d, value %0d to %0d)", heads[i].flow,
                                        heads[i].append_lo, heads[i].append_hi, unused_lo, unused_hi)};
          end
          passed_over((head_hi < chosen_lo) ? "rank" : "tie",
                      $sformatf("%s: flow %0d of list %0d, value %0d to %0d, chosen while list %0d holds %0d:%s",
                                where, state.flow, list, chosen_lo, chosen_hi, l, head_hi, detail),
                      waiting, class_prio[other_cls], head_hi, dlo, dhi);
        end
      end
    end

    // apply the decision
    value_range(state, chosen_lo, chosen_hi, start_lo, start_hi);
    work = longint'(packet.length) * weight_of(state.flow);
    foreach (members[list][i]) if (members[list][i] == state.flow) begin
      members[list].delete(i);
      break;
    end
    void'(state.queue.pop_front());
    pushed = 0;
    foreach (members[list][i]) if (flows[members[list][i]].append_lo <= dhi) pushed = 1;
    decision_lo.push_back(dlo);
    decision_hi.push_back(dhi);
    decision_push.push_back(pushed);
    waiting_bound.push_back(waiting);
    if (decision_lo.size() > wait_span + 1) trim_entries(decision_lo[decision_lo.size() - wait_span - 2]);
    state.listed   = 0;
    state.fprev_lo = start_lo + work;
    state.fprev_hi = start_hi + work;
    if (tag_program(cls)) begin
      v_lo[cls] = max2(v_lo[cls], start_lo);
      v_hi[cls] = max2(v_hi[cls], start_hi);
      history_beat[cls].push_back(first_beat);
      history_vlo[cls].push_back(v_lo[cls]);
      history_vhi[cls].push_back(v_hi[cls]);
    end

    // blocked entries of a shared priority keep their place
    if (class_rank[cls] >= RANK_ARRIVAL) begin
      for (int l = 0; l < LISTS; l++) begin
        other_cls = l / TIERS;
        if (other_cls == cls || class_prio[other_cls] != class_prio[cls] || members[l].size() == 0) continue;
        candidates(l, dhi, heads);
        foreach (heads[i]) heads[i].raise_hi = max2(heads[i].raise_hi, chosen_hi);
      end
    end

    state.served        = 1;
    state.last_decision = decisions;
    state.last_dlo      = dlo;
    state.last_dhi      = dhi;
    if (state.queue.size() > 0) head_of_line(state);
  endfunction

  function bit report(string name);
    string kinds;
    bit    met;
    kinds = "";
    foreach (errors_by_kind[kind]) kinds = {kinds, $sformatf(" %s %0d", kind, errors_by_kind[kind])};
    foreach (excused_by_kind[reason])
      kinds = {kinds, $sformatf(", %0d passed over with %s", excused_by_kind[reason], reason)};
    met = (decisions > 0) && (errors == 0);
    $display("[sched] %-28s tier rules: %0d decisions, %0d judged on rank, %0d with more than four lists possibly waiting, %0d violations%s: %s",
             name, decisions, judged, crowded, errors, kinds, met ? "met" : "MISSED");
    return met;
  endfunction
endclass
