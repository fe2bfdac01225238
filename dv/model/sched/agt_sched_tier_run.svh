// =============================================================================
// agt_sched_tier_run.svh : timed run of the tiered discipline
// =============================================================================

// The discipline of agt_sched_tier, stepped cycle by cycle on given arrivals
// and a MAC that drains at 100 GbE the way the testbench's MAC model does.
// Shapers, minimum rates and the pacing wheel are not modelled, so the run
// is only meant for classes that use none of them.
class agt_sched_tier_run;
  agt_sched_tier cfg;

  // ---------------------------------------------------------------------------
  // Timing
  // ---------------------------------------------------------------------------
  // With budget_beats at zero a decision is made in the cycle the wire can
  // take a first beat, with no lead. Otherwise decisions come every two
  // cycles while fewer than budget_beats decided beats have not left, where
  // the decision two cycles before counts as one beat, as in the block.
  // V[c] moves to a packet's start tag at its first beat on the wire, and
  // flows appended v_latency cycles or more after that beat see it. Appends
  // are taken before the beat of their cycle, so a v_latency of 0 acts as 1.
  // A flow is ranked at its append and takes V of its head packet's arrival,
  // with the fallbacks to V of the append that time_v() lists. The arrival
  // stands for the merge cycle. Without reset_cycle in cfg the first arrival
  // is taken as the reset. The start tag limit takes V of the append, and a
  // list of a tag class enters the PIFO with its tag windowed against V of
  // that cycle.
  int budget_beats = BUDGET_BEATS;
  int act_latency  = 0;
  int cont_latency = 0;
  int lead         = 8;
  int v_latency    = V_LATENCY;
  int trace_at     = -1;

  // ---------------------------------------------------------------------------
  // Results, by packet id
  // ---------------------------------------------------------------------------
  agt_sched_packet_t result[$];
  int                order[$];
  longint            decided_at[int];
  longint            start_of[int];
  longint            value_of[int];
  int                ahead_of[int];
  longint            appended_at[int];

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  protected int     queue[int][$];
  protected bit     busy[int];
  protected longint fprev[int];
  protected longint head_start[int];
  protected longint head_value[int];
  protected longint v[CLASSES];
  protected int     lists[LISTS][$];
  protected bit     present[LISTS];
  protected longint key_value[LISTS];
  protected longint key_seq[LISTS];
  protected longint entry_count;
  protected longint cont_time[$];
  protected int     cont_flow[$];
  protected longint move_time[$];
  protected int     move_class[$];
  protected longint move_start[$];
  protected longint carried_of[int];
  protected longint seen_cycle[CLASSES][$];
  protected longint seen_value[CLASSES][$];
  protected longint warm_end;

  function new(agt_sched_tier cfg);
    this.cfg = cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // Lists and PIFO
  // ---------------------------------------------------------------------------
  protected function void enter(int list, int flow);
    present[list]   = 1;
    key_value[list] = cfg.entry_value(list, head_value[flow], v[list / TIERS]);
    key_seq[list]   = entry_count++;
  endfunction

  // V seen in a cycle
  protected function longint v_at(int cls, longint cycle);
    for (int i = seen_cycle[cls].size() - 1; i >= 0; i--) if (seen_cycle[cls][i] <= cycle) return seen_value[cls][i];
    return 0;
  endfunction

  // V of the time cycle, or of the ranking cycle when the time cycle is
  // later or too old, V crossed a lap boundary since, or reset is recent
  protected function longint time_v(int cls, longint time_cycle, longint cycle);
    longint seen;
    if (time_cycle > cycle || cycle - time_cycle >= cfg.v_history || cycle < warm_end) return v[cls];
    seen = v_at(cls, time_cycle);
    if ((seen >>> V_LAP_BITS) != (v[cls] >>> V_LAP_BITS)) return v[cls];
    return seen;
  endfunction

  protected function void append(int flow, longint cycle);
    agt_sched_packet_t packet;
    longint            start, seen;
    int                cls, list;
    packet = result[queue[flow][0]];
    cls    = cfg.flow_class[flow];
    list   = cfg.list_of(flow);
    seen   = time_v(cls, packet.arrival, cycle);
    if (!fprev.exists(flow)) fprev[flow] = 0;
    start            = (cfg.tag_program(cls) && fprev[flow] > seen) ? fprev[flow] : seen;
    if (cfg.tag_program(cls)) start = cfg.limit_start(start, v[cls]);
    fprev[flow]      = start + longint'(packet.length) * cfg.weight_of(flow);
    head_start[flow] = start;
    case (cfg.class_rank[cls])
      RANK_START_TAG:  head_value[flow] = start;
      RANK_FINISH_TAG: head_value[flow] = fprev[flow];
      RANK_ARRIVAL:    head_value[flow] = packet.arrival;
      RANK_CONSTANT:   head_value[flow] = cfg.class_const[cls];
      default:         head_value[flow] = 0;
    endcase
    start_of[packet.id]    = start;
    value_of[packet.id]    = head_value[flow];
    ahead_of[packet.id]    = lists[list].size();
    appended_at[packet.id] = cycle;
    lists[list].push_back(flow);
    if (!present[list]) enter(list, flow);
  endfunction

  protected function bit precedes(int a, int b);
    int prio_a, prio_b;
    prio_a = 7 - cfg.class_prio[a / TIERS];
    prio_b = 7 - cfg.class_prio[b / TIERS];
    if (prio_a != prio_b) return prio_a < prio_b;
    if (key_value[a] != key_value[b]) return key_value[a] < key_value[b];
    if (cfg.tie_of(a) != cfg.tie_of(b)) return cfg.tie_of(a) < cfg.tie_of(b);
    return key_seq[a] < key_seq[b];
  endfunction

  protected function int choose(longint cycle);
    int best;
    best = -1;
    for (int l = 0; l < LISTS; l++) begin
      if (!present[l] || !cfg.class_enable[l / TIERS] || cfg.paused(l / TIERS, cycle)) continue;
      if (best < 0 || precedes(l, best)) best = l;
    end
    return best;
  endfunction

  // PIFO contents and flows in transit at one decision
  protected function void trace(longint cycle);
    int order_q[$];
    int at;
    for (int l = 0; l < LISTS; l++) if (present[l]) begin
      at = order_q.size();
      while (at > 0 && precedes(l, order_q[at-1])) at--;
      order_q.insert(at, l);
    end
    $display("[sched] tier run decision %0d at cycle %0d, V %0d, PIFO head:", order.size() + 1, cycle,
             v[0]);
    foreach (order_q[i]) begin
      if (i >= 8) break;
      $display("[sched]   list %0d: head flow %0d, value %0d, entry %0d, %0d flows", order_q[i],
               lists[order_q[i]][0], key_value[order_q[i]], key_seq[order_q[i]], lists[order_q[i]].size());
    end
    foreach (cont_flow[i])
      $display("[sched]   flow %0d in transit to list %0d until cycle %0d", cont_flow[i],
               cfg.list_of(cont_flow[i]), cont_time[i]);
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  // Packets that never arrived are left out. Returns 0 if the run stalls.
  function bit run(agt_sched_packet_t packets[$]);
    longint key_q[$];
    int     sorted[$], waiting[$];
    int     next, index, flow, list, cls, beats, beat, unstarted, sent, total;
    int     credit, unseen;
    bit     decide;
    longint cycle, quiet;

    result.delete();
    order.delete();
    decided_at.delete();
    start_of.delete();
    value_of.delete();
    ahead_of.delete();
    appended_at.delete();
    queue.delete();
    busy.delete();
    fprev.delete();
    cont_time.delete();
    cont_flow.delete();
    move_time.delete();
    move_class.delete();
    move_start.delete();
    carried_of.delete();
    foreach (v[c]) begin
      v[c] = 0;
      seen_cycle[c].delete();
      seen_value[c].delete();
    end
    foreach (present[l]) begin
      present[l] = 0;
      lists[l].delete();
    end
    entry_count = 0;

    foreach (packets[i]) if (packets[i].arrival >= 0) begin
      result.push_back(packets[i]);
      result[result.size() - 1].first_beat = -1;
      result[result.size() - 1].last_beat  = -1;
      key_q.push_back(packets[i].arrival);
    end
    total = result.size();
    if (total == 0) return 1;
    agt_sched_sort_index(key_q, sorted);

    cycle     = result[sorted[0]].arrival;
    warm_end  = ((cfg.reset_cycle == agt_sched_tier::NO_CYCLE) ? cycle : cfg.reset_cycle) + cfg.v_history;
    next      = 0;
    unstarted = 0;
    unseen    = 0;
    sent      = 0;
    credit    = 0;
    beat      = 0;
    quiet     = 0;
    while (sent < total) begin
      // V from first beats
      while (move_time.size() > 0 && move_time[0] <= cycle) begin
        void'(move_time.pop_front());
        cls = move_class.pop_front();
        if (move_start[0] > v[cls]) begin
          v[cls] = move_start[0];
          seen_cycle[cls].push_back(cycle);
          seen_value[cls].push_back(v[cls]);
        end
        void'(move_start.pop_front());
      end

      // activations
      while (next < total && result[sorted[next]].arrival + act_latency <= cycle) begin
        index = sorted[next++];
        flow  = result[index].flow;
        queue[flow].push_back(index);
        if (!busy.exists(flow) || !busy[flow]) begin
          busy[flow] = 1;
          append(flow, cycle);
        end
      end

      // continuations
      while (cont_time.size() > 0 && cont_time[0] <= cycle) begin
        void'(cont_time.pop_front());
        append(cont_flow.pop_front(), cycle);
      end

      // decision
      decide = (budget_beats == 0) ? (waiting.size() == 0 && beat == 0 && credit > 0)
                                   : (cycle % 2 == 0 &&
                                      unstarted - unseen + ((unseen > 0) ? 1 : 0) < budget_beats);
      if (cycle % 2 == 0) unseen = 0;
      if (decide) begin
        list = choose(cycle);
        if (list >= 0) begin
          if (order.size() + 1 == trace_at) trace(cycle);
          flow  = lists[list].pop_front();
          index = queue[flow].pop_front();
          cls   = cfg.flow_class[flow];
          carried_of[result[index].id] = key_value[list] - (head_value[flow] - head_start[flow]);
          present[list] = 0;
          if (lists[list].size() > 0) enter(list, lists[list][0]);
          order.push_back(result[index].id);
          decided_at[result[index].id] = cycle;
          waiting.push_back(index);
          unstarted += (result[index].length + 63) / 64;
          unseen = (result[index].length + 63) / 64;
          if (queue[flow].size() == 0) busy[flow] = 0;
          else if (cont_latency == 0) append(flow, cycle);
          else begin
            cont_time.push_back(cycle + cont_latency);
            cont_flow.push_back(flow);
          end
        end
      end

      // MAC beat
      if (waiting.size() > 0 && credit > 0 &&
          (beat > 0 || decided_at[result[waiting[0]].id] + ((budget_beats == 0) ? 0 : lead) <= cycle)) begin
        index = waiting[0];
        beats = (result[index].length + 63) / 64;
        if (beat == 0) begin
          result[index].first_beat = cycle;
          if (cfg.tag_program(cfg.flow_class[result[index].flow])) begin
            move_time.push_back(cycle + ((v_latency > 0) ? v_latency : 1));
            move_class.push_back(cfg.flow_class[result[index].flow]);
            move_start.push_back(carried_of[result[index].id]);
          end
        end
        beat++;
        unstarted--;
        credit -= 4 * ((beat < beats) ? 64 : result[index].length - 64 * (beats - 1));
        if (beat == beats) begin
          credit -= 4 * FRAME_OVERHEAD;
          result[index].last_beat = cycle;
          void'(waiting.pop_front());
          beat = 0;
          sent++;
        end
        quiet = 0;
      end else if (++quiet > 1000000) begin
        $display("[sched] tier run stalled at cycle %0d with %0d of %0d packets sent", cycle, sent, total);
        return 0;
      end
      credit += TICKS_PER_CYCLE;
      if (credit > 4 * 128) credit = 4 * 128;
      cycle++;
    end
    return 1;
  endfunction
endclass
