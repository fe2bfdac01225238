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
  int stage_ahead  = 3;      // lists ahead in the staging order, most, one moved a cycle
  int v_latency    = V_LATENCY;
  int v_history    = V_HISTORY;  // cycles of V kept, and cycles after reset on the ranking cycle's V
  int max_messages = 20;

  // Lists of the block (8 x TIERS), which set the bound on passing over a
  // waiting list, and the age past which order stamps are clamped
  int     lists        = LISTS;
  longint stamp_clamp  = 64'sd1 <<< 18;

  // Counts the decisions at which more than four lists must have waited,
  // from the needs to enter the PIFO and the slots. Off by default, because
  // it sorts the recent needs at every decision.
  bit     count_must_wait = 0;

  // The block's reset, counted in the record's cycles. Left unset, the first
  // arrival stands in for it, which is the latest the reset can have been.
  longint reset_cycle = NO_CYCLE;

  // Measures the spread of tag values that surely coexist in one class. Off
  // by default, because it ranks every listed flow of the class at each
  // decision.
  bit     measure_spread = 0;

  // ---------------------------------------------------------------------------
  // Rule check results
  // ---------------------------------------------------------------------------
  int decisions;
  int judged;
  int judged_wait;
  int crowded;
  int errors;
  int must_wait_decisions;
  int must_wait_most;
  int ideal_v_binds;
  int errors_by_kind[string];
  int excused_by_kind[string];
  int open_by_reason[string];

  // Largest spread of tag values of one class that surely coexisted, with
  // the decision at which it was seen and the flows of its two ends
  longint spread_most;
  int     spread_decision;
  int     spread_high_flow = -1;
  int     spread_low_flow = -1;
  longint spread_high_value;
  longint spread_low_value;

  // Largest spread measured at each decision, zero where none was
  longint spread_by_decision[$];

  // start tag of each decision of the last ideal order, and the number of
  // its ranks in which V was ahead of the flow's F_prev
  longint ideal_start[$];

  // V and F_prev left by the last ideal order, the start of the next one
  // when it carries them
  protected longint ideal_v[CLASSES];
  protected longint ideal_fprev[int];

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
  protected longint             sent_first[$];
  protected longint             sent_last[$];
  protected int                 sent_beats[$];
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

  // bounds on the waiting lists over spans of cycles, contiguous from the
  // first decision: each decision window and the gap before it
  protected longint             span_lo[$];
  protected longint             span_hi[$];
  protected int                 span_bound[$];

  // last decision of each list, and the waits of each list passed over by a
  // list of its key that entered during them
  protected int                 list_decision[LISTS];
  protected longint             list_dlo[LISTS];
  protected longint             list_dhi[LISTS];
  protected int                 equal_passed[longint];

  // recent decisions with the least key of the chosen head, and the least
  // key of each list near the decision being judged
  protected int                 recent_list[$];
  protected longint             recent_dhi[$];
  protected longint             recent_key[$];
  protected longint             near_key[LISTS];
  protected bit                 near_valid[LISTS];
  protected int                 near_decision;
  protected bit                 near_crowded;

  // needs to enter the PIFO, each a window of cycles
  protected bit                 list_busy[LISTS];
  protected longint             need_lo[$];
  protected longint             need_hi[$];

  function new();
    foreach (inv_weight[c, t]) inv_weight[c][t] = 1;
    foreach (class_enable[c]) begin
      ideal_v[c]        = 0;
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
    judged_wait   = 0;
    crowded       = 0;
    errors        = 0;
    must_wait_decisions = 0;
    must_wait_most      = 0;
    near_decision = -1;
    foreach (list_decision[l]) begin
      list_decision[l] = -1;
      list_dlo[l]      = NO_CYCLE;
      list_dhi[l]      = NO_CYCLE;
      list_busy[l]     = 0;
    end
  endfunction

  // Slots after the start of its clock in which a waiting list may be passed
  // over (Interface Specification, Section 6.3)
  function int pass_bound();
    return lists - 1;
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

  // A start tag more than START_AHEAD_MAX past V of its ranking cycle is
  // taken as V plus that (Interface Specification, Section 6.1)
  function longint limit_start(longint start, longint v_rank);
    return (start - v_rank > START_AHEAD_MAX) ? v_rank + START_AHEAD_MAX : start;
  endfunction

  // Value of a tag class as it enters the PIFO against V of that cycle
  // (Interface Specification, Section 6.3)
  function longint window_value(longint value, longint v_entry);
    if (v_entry - value > WINDOW_BEHIND) return v_entry - WINDOW_BEHIND;
    if (value - v_entry >= WINDOW_AHEAD) return v_entry + WINDOW_AHEAD - 1;
    return value;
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
  //
  // With carry set the order starts from the V and F_prev that the previous
  // call left, as a class does after a program change, instead of from reset.
  // The packets must then arrive after the previous ones have all left, so
  // that V stands still while they are ranked.
  function void ideal_order(agt_sched_packet_t packets[$], ref int ids[$], input bit carry = 0);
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
    if (!carry) begin
      foreach (ideal_v[c]) ideal_v[c] = 0;
      ideal_fprev.delete();
    end
    foreach (v[c]) v[c] = ideal_v[c];
    fprev = ideal_fprev;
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
          key_value[list_of(flow)] = entry_value(list_of(flow), head_value[flow], v[flow_class[flow]]);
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
      if (tag_program(cls)) v[cls] = max2(v[cls], key_value[best] - (head_value[flow] - head_start[flow]));

      if (lists[best].size() > 0) begin
        key_value[best] = entry_value(best, head_value[lists[best][0]], v[cls]);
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
          key_value[best] = entry_value(best, head_value[flow], v[cls]);
          key_seq[best]   = entry_count++;
        end
      end
    end
    foreach (v[c]) ideal_v[c] = v[c];
    ideal_fprev = fprev;
  endfunction

  function longint ideal_v_of(int cls);
    return ideal_v[cls];
  endfunction

  function longint ideal_fprev_of(int flow);
    return ideal_fprev.exists(flow) ? ideal_fprev[flow] : 0;
  endfunction

  // Key of a list as it enters the PIFO, the window applied under a tag
  // program
  function longint entry_value(int list, longint value, longint v_entry);
    return tag_program(list / TIERS) ? window_value(value, v_entry) : value;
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
    start  = tag_program(cls) ? limit_start(max2(fprev[flow], v[cls]), v[cls]) : v[cls];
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

  // First cycle from t at which a decision of the class can be made: a
  // class paused over the pause lag up to t stays so until its release.
  protected function longint eligible_from(int cls, longint t);
    int       next;
    bit [7:0] mask;
    if (!paused_all(cls, t - pause_lag, t)) return t;
    mask = pause_at(t, next);
    for (int i = next; i < pause_time.size(); i++) if (!pause_mask[i][cls]) return pause_time[i];
    return t;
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
    if (!list_busy[list]) begin
      list_busy[list] = 1;
      need_lo.push_back(lo);
      need_hi.push_back(hi);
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

  // Value range of a listed flow's rank as ranked, and of its start tag. The
  // flow is ranked two cycles before its append, and its time cycle is the
  // due cycle of a paced head or the arrival, each up to merge_max cycles
  // late. The start tag limit takes V of the ranking cycle.
  protected function void tag_range(agt_sched_tier_flow state, output longint lo, output longint hi,
                                    output longint start_lo, output longint start_hi);
    int     cls;
    longint work, time_lo, seen_lo, seen_hi;
    cls      = flow_class[state.flow];
    work     = longint'(state.queue[0].length) * weight_of(state.flow);
    time_lo  = (flow_pace[state.flow] != 0) ? due_of[state.queue[0].id] : state.queue[0].arrival;
    start_v_range(cls, time_lo, time_lo + merge_max, state.append_lo - 2, state.append_hi - 2, seen_lo,
                  seen_hi);
    start_lo = seen_lo;
    start_hi = seen_hi;
    if (tag_program(cls)) begin
      start_lo = limit_start(max2(state.fprev_lo, seen_lo), v_lo_at(cls, state.append_lo - 2));
      start_hi = limit_start(max2(state.fprev_hi, seen_hi), v_hi_at(cls, state.append_hi - 2));
    end
    case (class_rank[cls])
      RANK_START_TAG:  begin lo = start_lo;                 hi = start_hi; end
      RANK_FINISH_TAG: begin lo = start_lo + work;          hi = start_hi + work; end
      RANK_ARRIVAL:    begin lo = state.queue[0].arrival;   hi = state.queue[0].arrival + merge_max; end
      RANK_PACING:     begin lo = time_lo;                  hi = lo + merge_max; end
      default:         begin lo = class_const[cls];         hi = class_const[cls]; end
    endcase
    hi = max2(hi, state.raise_hi);
  endfunction

  // Value range of a listed flow's key. A tag in the PIFO holds its value
  // taken against V of its entry, which lies between the append and now,
  // and a list waiting outside keeps the tag as ranked, so the range covers
  // both.
  protected function void value_range(agt_sched_tier_flow state, output longint lo, output longint hi,
                                      output longint start_lo, output longint start_hi);
    int cls;
    cls = flow_class[state.flow];
    tag_range(state, lo, hi, start_lo, start_hi);
    if (!tag_program(cls)) return;
    lo = min2(lo, window_value(lo, v_lo_at(cls, state.append_lo)));
    hi = max2(hi, window_value(hi, v_hi[cls]));
  endfunction

  // V of the class after every first beat so far, as a range
  function longint v_low(int cls);
    return v_lo[cls];
  endfunction

  function longint v_high(int cls);
    return v_hi[cls];
  endfunction

  // The chosen head is listed up to its decision, so it coexists with every
  // head of its class surely listed by the least cycle of the decision
  // window. Their values are ranges, so the spread taken is the least that
  // the ranges allow.
  protected function longint measure_tag_spread(agt_sched_tier_flow chosen, int cls, longint lo, longint hi,
                                                longint dlo);
    agt_sched_tier_flow other;
    longint             other_lo, other_hi, start_lo, start_hi, spread, most;
    most = 0;
    for (int l = cls * TIERS; l < (cls + 1) * TIERS; l++)
      foreach (members[l][i]) begin
        other = flows[members[l][i]];
        if (other == chosen || other.append_hi > dlo) continue;
        tag_range(other, other_lo, other_hi, start_lo, start_hi);
        spread = max2(lo - other_hi, other_lo - hi);
        most   = max2(most, spread);
        if (spread <= spread_most) continue;
        spread_most       = spread;
        spread_decision   = decisions;
        spread_high_flow  = (lo - other_hi >= other_lo - hi) ? chosen.flow : other.flow;
        spread_low_flow   = (lo - other_hi >= other_lo - hi) ? other.flow : chosen.flow;
        spread_high_value = (lo - other_hi >= other_lo - hi) ? lo : other_lo;
        spread_low_value  = (lo - other_hi >= other_lo - hi) ? other_hi : hi;
        if ($test$plusargs("sched_debug"))
          $display("[sched] spread %0d at decision %0d: flow %0d at %0d to %0d, flow %0d at %0d to %0d, listed by %0d",
                   spread, decisions, chosen.flow, lo, hi, other.flow, other_lo, other_hi, other.append_hi);
      end
    return most;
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
  // the passed-over one, may have taken the push in its place. Lists of the
  // chosen class are skipped, because eligibility is per class and that
  // class was eligible at the decision, whatever its pauses in the window.
  protected function bit ineligible_ahead(int prio, longint value_hi, int chosen_cls, longint dlo,
                                          longint dhi);
    agt_sched_tier_flow heads[$];
    longint             lo, hi, start_lo, start_hi;
    int                 other_cls;
    for (int l = 0; l < LISTS; l++) begin
      other_cls = l / TIERS;
      if (other_cls == chosen_cls) continue;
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

  // ===========================================================================
  // Passing over a waiting list
  // ===========================================================================
  // A list begins to wait when it becomes non-empty or when it is chosen and
  // keeps a flow. The last time is no later than the later of its last
  // decision and the least append bound of its flows, because a list emptied
  // by that decision became non-empty again at the first append after it. It
  // is no earlier than that decision, or than the first append of a list
  // never chosen. Slots between two decisions are counted from their windows
  // and from the decisions in between, one a slot.

  protected function longint half_floor(longint cycles);
    return cycles >>> 1;
  endfunction

  protected function longint first_append_hi(int list, longint dhi);
    longint least;
    least = END_CYCLE;
    foreach (members[list][i]) begin
      if (flows[members[list][i]].append_lo > dhi) break;
      least = min2(least, flows[members[list][i]].append_hi);
    end
    return least;
  endfunction

  protected function longint wait_begin_hi(int list, longint dhi);
    longint begin_hi;
    begin_hi = first_append_hi(list, dhi);
    if (list_decision[list] >= 0) begin_hi = max2(begin_hi, list_dhi[list] + 1);
    return begin_hi;
  endfunction

  protected function longint wait_begin_lo(int list, longint dhi);
    longint least;
    if (list_decision[list] >= 0) return list_dlo[list];
    least = END_CYCLE;
    foreach (members[list][i]) least = min2(least, flows[members[list][i]].append_lo);
    return least;
  endfunction

  // Least number of slots from the last wait of the list to the decision
  protected function longint wait_slots(int list, longint dlo, longint dhi);
    longint first_hi, at_decision;
    first_hi = first_append_hi(list, dhi);
    if (list_decision[list] < 0) return half_floor(dlo - first_hi);
    at_decision = max2(half_floor(dlo - list_dhi[list] - 1), decisions - list_decision[list]);
    if (first_hi >= list_dlo[list]) return min2(at_decision, half_floor(dlo - first_hi));
    return at_decision;
  endfunction

  // Most lists that may wait at any cycle from from to till. Before the first
  // span kept nothing is known.
  protected function int waiting_between(longint from, longint till);
    int most;
    if (span_lo.size() == 0 || from < span_lo[0]) return LISTS;
    most = 0;
    for (int i = span_lo.size() - 1; i >= 0 && span_hi[i] >= from; i--)
      if (span_lo[i] <= till && span_bound[i] > most) most = span_bound[i];
    return most;
  endfunction

  // Least key of every list that may have been non-empty within B slots
  // before the decision, from the heads chosen since and the heads now
  protected function void near_lists(longint dlo, longint dhi);
    agt_sched_tier_flow heads[$];
    longint             from, lo, hi, start_lo, start_hi;
    if (near_decision == decisions) return;
    near_decision = decisions;
    from          = dlo - 2 * pass_bound() - 4;
    near_crowded  = waiting_between(from, dhi) > 4;
    foreach (near_valid[l]) near_valid[l] = 0;
    foreach (recent_list[i]) begin
      if (recent_dhi[i] < from) continue;
      if (!near_valid[recent_list[i]] || recent_key[i] < near_key[recent_list[i]])
        near_key[recent_list[i]] = recent_key[i];
      near_valid[recent_list[i]] = 1;
    end
    for (int l = 0; l < LISTS; l++) begin
      if (members[l].size() == 0) continue;
      candidates(l, dhi, heads);
      foreach (heads[i]) begin
        value_range(heads[i], lo, hi, start_lo, start_hi);
        if (!near_valid[l] || lo < near_key[l]) near_key[l] = lo;
        near_valid[l] = 1;
      end
    end
  endfunction

  // W may have met four waiting lists ahead of it within B slots before the
  // decision: more than four lists may have waited then, and four other
  // lists that may precede W may have been non-empty.
  protected function bit four_ahead(int list, int prio, longint value_hi, longint dlo, longint dhi);
    int ahead;
    near_lists(dlo, dhi);
    if (!near_crowded) return 0;
    ahead = 0;
    for (int l = 0; l < LISTS; l++) begin
      if (l == list || !near_valid[l]) continue;
      if (class_prio[l / TIERS] > prio || (class_prio[l / TIERS] == prio && near_key[l] <= value_hi)) ahead++;
    end
    return ahead >= 4;
  endfunction

  // Cycles from the wait of a list to its first compare, while at most four
  // lists wait: the entry delay of a list that waits alone, and one cycle
  // for each list that may have become non-empty up to stage_ahead cycles
  // before it, which may be ahead of it in the staging order. Its own
  // activation is one of those counted. A list chosen that keeps a flow
  // does not pass the staging order, and one that became non-empty did so
  // at the append of one of its flows.
  protected function longint stage_cycles(int list, longint dhi, longint begin_hi);
    longint first_lo;
    int     ahead;
    first_lo = END_CYCLE;
    foreach (members[list][i]) begin
      if (flows[members[list][i]].append_lo > dhi) break;
      first_lo = min2(first_lo, flows[members[list][i]].append_lo);
    end
    ahead = -1;
    foreach (entry_lo[i]) if (entry_hi[i] >= first_lo - stage_ahead - 1 && entry_lo[i] <= begin_hi) ahead++;
    if (ahead < 0) ahead = 0;
    if (ahead > stage_ahead) ahead = stage_ahead;
    return entry_max + ahead;
  endfunction

  // The case of the specification that lets a decision pass over the waiting
  // list, or an empty string. A list that waits among at most four is passed
  // over only before its first compare. Once more than four may wait, it may
  // be passed over within B slots of its wait or of meeting four lists ahead
  // of it, and by a list of its key that entered the PIFO during its wait,
  // once for each such list. With consume set, that last case is used up.
  protected function string allowance(int list, int prio, longint value_hi, bit equal, int chosen,
                                      longint dlo, longint dhi, int waiting, bit consume);
    longint begin_hi, begin_lo, key;
    bit     beyond;
    begin_hi = wait_begin_hi(list, dhi);
    begin_lo = wait_begin_lo(list, dhi);
    if (dlo <= begin_hi + stage_cycles(list, dhi, begin_hi)) return "before its first compare";
    beyond = waiting_between(begin_lo, dhi) > 4;
    if (beyond && wait_slots(list, dlo, dhi) <= pass_bound()) return "within B slots of its wait";
    if (four_ahead(list, prio, value_hi, dlo, dhi)) return "within B slots of four lists ahead";
    if (waiting > 0 && ineligible_ahead(prio, value_hi, chosen / TIERS, dlo, dhi))
      return "ineligible list took the push";
    if (equal && beyond) begin
      if (dhi - begin_lo > stamp_clamp) return "stamps clamped";
      key = longint'(list) * LISTS + chosen;
      if (!equal_passed.exists(key) || equal_passed[key] != list_decision[list]) begin
        if (consume) equal_passed[key] = list_decision[list];
        return "list of its key entered during the wait";
      end
    end
    return "";
  endfunction

  // Raises a pass-over error unless the specification allows it
  protected function void passed_over(string kind, string text, int list, int prio, longint value_hi, bit equal,
                                      int chosen, longint dlo, longint dhi, int waiting);
    string reason;
    reason = allowance(list, prio, value_hi, equal, chosen, dlo, dhi, waiting, 1);
    if (reason == "") begin
      violation(kind, $sformatf("%s, waiting since cycle %0d at the latest, %0d slots before at least", text,
                                wait_begin_hi(list, dhi), wait_slots(list, dlo, dhi)));
      return;
    end
    if ($test$plusargs("sched_debug")) $display("[sched] tier rule %s allowed, %s: %s", kind, reason, text);
    reason = {kind, ", ", reason};
    if (!excused_by_kind.exists(reason)) excused_by_kind[reason] = 0;
    excused_by_kind[reason]++;
  endfunction

  protected function void violation(string kind, string text);
    errors++;
    if (!errors_by_kind.exists(kind)) errors_by_kind[kind] = 0;
    errors_by_kind[kind]++;
    if (errors <= max_messages) $display("[sched] tier rule %s: %s", kind, text);
  endfunction

  // ===========================================================================
  // Lists that must wait
  // ===========================================================================
  // Every list that becomes non-empty, and every list chosen that keeps a
  // flow, needs one entry to the PIFO, and at most one list enters a slot.
  // The needs surely made from cycle t0 to cycle t, less the slots in that
  // span, is a least count of the lists waiting at t.
  protected function int must_wait(longint till);
    longint lo_q[$];
    int     sorted[$];
    int     count, most;
    longint horizon;
    horizon = till - 8 * lists - 2048;
    foreach (need_hi[i]) if (need_hi[i] <= till && need_lo[i] >= horizon) lo_q.push_back(-need_lo[i]);
    agt_sched_sort_index(lo_q, sorted);
    most  = 0;
    count = 0;
    foreach (sorted[n]) begin
      count++;
      if (n + 1 < sorted.size() && lo_q[sorted[n + 1]] == lo_q[sorted[n]]) continue;
      most = (count - int'(half_floor(till + lo_q[sorted[n]])) - 1 > most) ?
             count - int'(half_floor(till + lo_q[sorted[n]])) - 1 : most;
    end
    return most;
  endfunction

  // ===========================================================================
  // Decisions
  // ===========================================================================
  // A decision is made only while fewer than BUDGET_BEATS beats of the
  // packets chosen before it are still to be sent, the packet of the
  // previous slot counted as one beat (Interface Specification, Section 4).
  // A packet whose first beat comes after a cycle has all its beats to send
  // then, and one whose last beat comes after it at least one, so the first
  // cycle at which the earlier packets of the record leave fewer is a least
  // cycle of the decision. Packets outside the record only add to them.
  protected function longint lead_floor();
    longint cycles[$];
    int     unsent, last;
    last = sent_first.size() - 1;
    foreach (sent_first[i]) begin
      cycles.push_back(sent_first[i]);
      cycles.push_back(sent_last[i]);
    end
    cycles.sort();
    unsent = 0;
    foreach (sent_first[i]) unsent += (i != last) ? sent_beats[i] : 1;
    if (unsent < BUDGET_BEATS) return NO_CYCLE;
    foreach (cycles[c]) begin
      unsent = 0;
      foreach (sent_first[i]) begin
        if (cycles[c] < sent_first[i] && i != last) unsent += sent_beats[i];
        else if (cycles[c] < sent_last[i]) unsent++;
      end
      if (unsent < BUDGET_BEATS) return cycles[c];
    end
    return NO_CYCLE;
  endfunction

  // A packet that started on the MAC port
  function void depart(int id, longint first_beat);
    longint dlo, dhi;
    dlo = max2(max2(previous_dlo + 2, first_beat - lead_max), lead_floor());
    dhi = max2(first_beat - lead_min, dlo);
    decide(id, dlo, dhi, first_beat);
  endfunction

  // The empty decision of a flow whose head packet was freed by a DISCARD
  // flush, made in cycles lo to hi. It leaves the flow's F_prev as ranked,
  // does not move V and sends nothing (Interface Specification, Section
  // 6.2). The flushed packets behind the head were never ranked and must not
  // be passed to arrive(). Feed it in decision order among the departures.
  function void discard(int id, longint lo, longint hi);
    longint dlo, dhi;
    dlo = max2(max2(previous_dlo + 2, lo), lead_floor());
    dhi = max2(hi, dlo);
    decide(id, dlo, dhi, -1);
  endfunction

  // One decision in cycles dlo to dhi, empty when first_beat is negative
  protected function void decide(int id, longint dlo, longint dhi, longint first_beat);
    agt_sched_tier_flow state, other;
    agt_sched_tier_flow heads[$];
    agt_sched_packet_t  packet;
    longint             chosen_lo, chosen_hi, start_lo, start_hi, head_lo, head_hi, work, tag_lo, tag_hi;
    longint             unused_lo, unused_hi, chosen_stamp_lo, gap_lo, keep_from, chosen_append_lo, need_at;
    longint             carried_lo, carried_hi;
    int                 cls, list, other_cls, found, waiting, occupied, gap_bound, least;
    bit                 any_min_rate, pushed, higher, equal, open, kept, empty;
    string              where, reason;

    empty        = first_beat < 0;
    previous_dlo = dlo;
    decisions++;
    occupied = 0;
    foreach (members[l]) if (members[l].size() > 0) occupied++;

    // waiting lists in the gap before the window, then in it
    gap_lo = (span_hi.size() > 0) ? span_hi[span_hi.size() - 1] + 1 : first_arrival;
    if (gap_lo < dlo) begin
      gap_bound = waiting_at(gap_lo, dlo - 1);
      span_lo.push_back(gap_lo);
      span_hi.push_back(dlo - 1);
      span_bound.push_back((gap_bound > occupied) ? occupied : gap_bound);
    end
    waiting = waiting_at(dlo, dhi);
    if (waiting > occupied) waiting = occupied;
    if (waiting > 4) crowded++;
    span_lo.push_back(dlo);
    span_hi.push_back(dhi);
    span_bound.push_back(waiting);
    keep_from = dlo - 4 * pass_bound() - 2 * lead_max - 2 * act_max - 1024;
    while (span_hi.size() > 1 && span_hi[0] < keep_from) begin
      void'(span_lo.pop_front());
      void'(span_hi.pop_front());
      void'(span_bound.pop_front());
    end
    while (recent_dhi.size() > 0 && recent_dhi[0] < dlo - 2 * pass_bound() - 4) begin
      void'(recent_list.pop_front());
      void'(recent_dhi.pop_front());
      void'(recent_key.pop_front());
    end
    where = empty ? $sformatf("decision %0d, packet %0d, empty in cycles %0d to %0d", decisions, id, dlo, dhi) :
                    $sformatf("decision %0d, packet %0d, first beat %0d", decisions, id, first_beat);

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
    if (!empty) begin
      sent_first.push_back(first_beat);
      sent_last.push_back((packet.last_beat >= first_beat) ? packet.last_beat : first_beat);
      sent_beats.push_back((packet.length + 63) / 64);
    end
    if (sent_first.size() > 2 * BUDGET_BEATS) begin
      void'(sent_first.pop_front());
      void'(sent_last.pop_front());
      void'(sent_beats.pop_front());
    end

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

    // Earliest eligible key. Every list that may precede the chosen one is
    // looked at, and the decision is judged on the waiting rule when none of
    // them is under a case that lets it be passed over.
    value_range(state, chosen_lo, chosen_hi, start_lo, start_hi);
    chosen_stamp_lo = state.append_lo;
    if (list_decision[list] >= 0) chosen_stamp_lo = max2(chosen_stamp_lo, list_dlo[list]);
    any_min_rate = min_rate_between(dlo - rate_lag, dhi);
    if (!any_min_rate) begin
      judged++;
      open = 0;
      for (int l = 0; l < LISTS; l++) begin
        if (l == list || members[l].size() == 0) continue;
        other_cls = l / TIERS;
        if (!class_enable[other_cls]) continue;

        // the chosen class was eligible, and so were its other lists
        if (other_cls != cls && class_max_rate[other_cls] != 0) continue;
        if (other_cls != cls && paused_any(other_cls, dlo - pause_lag, dhi)) continue;
        if (class_prio[other_cls] < class_prio[cls]) continue;
        if (!surely_listed(l, dlo)) continue;

        candidates(l, dhi, heads);
        head_lo = END_CYCLE;
        head_hi = -(64'sd1 <<< 62);
        equal   = heads.size() > 0 && chosen_lo == chosen_hi && tie_of(l) == tie_of(list);
        foreach (heads[i]) begin
          value_range(heads[i], unused_lo, unused_hi, start_lo, start_hi);
          head_lo = min2(head_lo, unused_lo);
          head_hi = max2(head_hi, unused_hi);
          if (unused_lo != chosen_lo || unused_hi != chosen_lo) equal = 0;
        end
        higher = class_prio[other_cls] > class_prio[cls];
        if (!higher && (heads.size() == 0 || head_lo > chosen_hi ||
                        (head_lo == chosen_hi && tie_of(l) > tie_of(list))))
          continue;
        if (heads.size() == 0) head_hi = 64'sh3FFF_FFFF_FFFF_FFFF;

        reason = allowance(l, class_prio[other_cls], head_hi, equal, list, dlo, dhi, waiting, 0);
        if (reason != "" && !open) begin
          open = 1;
          if (!open_by_reason.exists(reason)) open_by_reason[reason] = 0;
          open_by_reason[reason]++;
        end

        if (higher) begin
          passed_over("priority", $sformatf("%s: class %0d chosen while list %0d of class %0d waits", where,
                                            cls, l, other_cls), l, class_prio[other_cls], head_hi, 0, list,
                      dlo, dhi, waiting);
        end else if (head_hi < chosen_lo || (head_hi == chosen_lo && tie_of(l) < tie_of(list)) ||
                     (equal && chosen_stamp_lo > wait_begin_hi(l, dhi))) begin
          string detail;
          detail = "";
          foreach (heads[i]) begin
            value_range(heads[i], unused_lo, unused_hi, start_lo, start_hi);
            detail = {detail, $sformatf(" (flow %0d appended %0d to %0d, value %0d to %0d)", heads[i].flow,
                                        heads[i].append_lo, heads[i].append_hi, unused_lo, unused_hi)};
          end
          passed_over((head_hi < chosen_lo) ? "rank" : equal ? "turn" : "tie",
                      $sformatf("%s: flow %0d of list %0d, value %0d to %0d, chosen while list %0d holds %0d:%s",
                                where, state.flow, list, chosen_lo, chosen_hi, l, head_hi, detail),
                      l, class_prio[other_cls], head_hi, equal, list, dlo, dhi, waiting);
        end
      end
      if (!open) judged_wait++;
    end

    // apply the decision
    value_range(state, chosen_lo, chosen_hi, start_lo, start_hi);
    tag_range(state, tag_lo, tag_hi, start_lo, start_hi);
    if (measure_spread)
      spread_by_decision.push_back(tag_program(cls) ? measure_tag_spread(state, cls, tag_lo, tag_hi, dlo) : 0);
    work = longint'(packet.length) * weight_of(state.flow);
    chosen_append_lo = state.append_lo;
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
    recent_list.push_back(list);
    recent_dhi.push_back(dhi);
    recent_key.push_back(chosen_lo);
    list_decision[list] = decisions;
    list_dlo[list]      = dlo;
    list_dhi[list]      = dhi;
    if (decision_lo.size() > wait_span + 1) trim_entries(decision_lo[decision_lo.size() - wait_span - 2]);
    state.listed   = 0;
    state.fprev_lo = start_lo + work;
    state.fprev_hi = start_hi + work;

    // V takes the start tag that the decision carries: the value the list
    // entered the PIFO with, less the work under FINISH_TAG
    if (tag_program(cls) && !empty) begin
      carried_lo = window_value(tag_lo, v_lo_at(cls, state.append_lo));
      carried_hi = window_value(tag_hi, v_hi[cls]);
      if (class_rank[cls] == RANK_FINISH_TAG) begin
        carried_lo -= work;
        carried_hi -= work;
      end
      v_lo[cls] = max2(v_lo[cls], carried_lo);
      v_hi[cls] = max2(v_hi[cls], carried_hi);
      history_beat[cls].push_back(first_beat);
      history_vlo[cls].push_back(v_lo[cls]);
      history_vhi[cls].push_back(v_hi[cls]);
    end

    // Blocked entries of a shared priority keep their place. Only a class
    // that may be ineligible, or may lose to an under-minimum class, can
    // hold an entry ahead of the chosen one.
    if (class_rank[cls] >= RANK_ARRIVAL) begin
      for (int l = 0; l < LISTS; l++) begin
        other_cls = l / TIERS;
        if (other_cls == cls || class_prio[other_cls] != class_prio[cls] || members[l].size() == 0) continue;
        if (class_max_rate[other_cls] == 0 && !any_min_rate && !paused_any(other_cls, dlo - pause_lag - 4, dhi))
          continue;
        candidates(l, dhi, heads);
        foreach (heads[i]) heads[i].raise_hi = max2(heads[i].raise_hi, chosen_hi);
      end
    end

    state.served        = 1;
    state.last_decision = decisions;
    state.last_dlo      = dlo;
    state.last_dhi      = dhi;
    kept = members[list].size() > 0 || state.queue.size() > 0;
    if (state.queue.size() > 0) head_of_line(state);

    // the list needs to enter again once it holds a flow
    if (kept) begin
      need_at = END_CYCLE;
      foreach (members[list][i]) need_at = min2(need_at, flows[members[list][i]].append_hi);
      need_lo.push_back(eligible_from(cls, max2(dlo, chosen_append_lo)));
      need_hi.push_back(max2(dhi, need_at));
    end else begin
      list_busy[list] = 0;
    end
    if (count_must_wait) begin
      least = must_wait(dhi);
      if (least > 4) must_wait_decisions++;
      if (least > must_wait_most) must_wait_most = least;
    end
  endfunction

  function bit report(string name);
    string kinds, allowed, open_text;
    bit    met;
    kinds     = "";
    allowed   = "";
    open_text = "";
    foreach (errors_by_kind[kind]) kinds = {kinds, $sformatf(" %s %0d", kind, errors_by_kind[kind])};
    foreach (excused_by_kind[reason])
      allowed = {allowed, $sformatf("%s%0d (%s)", (allowed == "") ? "" : ", ", excused_by_kind[reason], reason)};
    foreach (open_by_reason[reason])
      open_text = {open_text, $sformatf("%s%0d %s", (open_text == "") ? "" : ", ", open_by_reason[reason], reason)};
    met = (decisions > 0) && (errors == 0);
    $display("[sched] %-28s tier rules: %0d decisions, %0d judged on rank, %0d judged on the waiting rule (B = %0d slots), %0d with more than four lists possibly waiting, %0d violations%s: %s",
             name, decisions, judged, judged_wait, pass_bound(), crowded, errors, kinds, met ? "met" : "MISSED");
    $display("[sched] %-28s tier rules: decisions not judged on the waiting rule, by the first case met: %s",
             name, (open_text == "") ? "none" : open_text);
    $display("[sched] %-28s tier rules: pass-overs allowed: %s", name, (allowed == "") ? "none" : allowed);
    if (count_must_wait)
      $display("[sched] %-28s tier rules: %0d decisions at which more than four lists must have waited, at most %0d",
               name, must_wait_decisions, must_wait_most);
    return met;
  endfunction
endclass
