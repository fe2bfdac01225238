// =============================================================================
// tb_sched_mock_pkg.sv : stand-in block for the scenario self-test
// =============================================================================
package tb_sched_mock_pkg;
  import agt_sched_pkg::*;

  // A cycle-stepped tiered scheduler written from the specification, with a
  // one-beat-a-cycle ingress, a 2 MiB buffer, a fixed pipeline and a MAC at
  // 100 GbE. A start tag is held to 3 x 2^27 past V of its rank, and a tag
  // enters the PIFO windowed against V of that cycle. Fault 1 serves the
  // waiting head packet that arrived first and ignores ranks. Fault 2
  // compares a stale F_prev with V as 32-bit serial numbers with no lap
  // count. Fault 3 serves equal tag keys in PIFO entry order, and fault 4
  // orders equal CONSTANT keys by list too.
  class tb_sched_mock_env extends agt_sched_env;
    int     fault;
    int     act_latency  = 12;
    int     cont_latency = 6;
    int     lead         = 10;
    longint cycle;

    // configuration
    bit     class_enable[CLASSES];
    int     class_prio[CLASSES];
    bit     class_lossless[CLASSES];
    int     class_rank[CLASSES];
    longint class_const[CLASSES];
    int     class_max_rate[CLASSES];
    int     class_max_burst[CLASSES];
    int     class_cfg[CLASSES];
    int     inv_weight[CLASSES][TIERS];
    int     flow_class[int];
    int     flow_tier[int];
    int     flow_pace[int];
    bit [7:0] pause_mask;
    bit     full_rate;

    // packets
    agt_sched_packet_t packets[$];
    int     record_start;
    int     ingress[$];
    int     beats_done;
    bit     dropping;
    int     cells_used;
    longint enqueue_time[$];
    int     enqueue_index[$];
    longint resume_time[$];
    int     resume_flow[$];
    longint wheel_time[$];
    int     wheel_flow[$];

    // scheduler
    int     flow_queue[int][$];
    bit     flow_scheduled[int];
    longint flow_fprev[int];
    longint flow_start[int];
    longint flow_value[int];
    longint packet_start[int];
    longint packet_carried[int];
    longint move_time[$];
    int     move_class[$];
    longint move_start[$];
    agt_sched_pacing pace_due = new();
    longint packet_due[int];
    longint class_v[CLASSES];
    longint seen_cycle[CLASSES][$];
    longint seen_value[CLASSES][$];
    longint max_bucket[CLASSES];
    int     lists[LISTS][$];
    int     pifo_list[$];
    longint pifo_value[$];
    longint pifo_seq[$];
    longint entry_count;

    // egress
    int     decided[$];
    longint decided_time[$];
    int     unstarted_beats;
    longint mac_free_tick;
    longint release_time[$];
    int     release_cells[$];

    function new();
      cycle           = 0;
      entry_count     = 0;
      cells_used      = 0;
      beats_done      = 0;
      unstarted_beats = 0;
      mac_free_tick   = 0;
      record_start    = 0;
      pause_mask      = '0;
      full_rate       = 0;
      foreach (inv_weight[c, t]) inv_weight[c][t] = 1;
      foreach (class_enable[c]) begin
        class_enable[c] = 0;
        class_cfg[c]    = 0;
        class_v[c]      = 0;
        max_bucket[c]   = 0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------
    protected function bit refused(int cls, int value);
      bit enable[CLASSES];
      int prio[CLASSES], rank[CLASSES];
      if (value[7:5] > 4) return 1;
      foreach (enable[c]) begin
        enable[c] = (c == cls) ? value[0] : class_cfg[c][0];
        prio[c]   = (c == cls) ? value[3:1] : class_cfg[c][3:1];
        rank[c]   = (c == cls) ? value[7:5] : class_cfg[c][7:5];
      end
      foreach (enable[a])
        for (int b = a + 1; b < CLASSES; b++)
          if (enable[a] && enable[b] && prio[a] == prio[b] &&
              (rank[a] != rank[b] || rank[a] <= RANK_FINISH_TAG))
            return 1;
      return 0;
    endfunction

    virtual task apb_write(int address, int data, output bit pslverr);
      int cls;
      pslverr = 1;
      if (address < 32'h01000 || address >= 32'h01200 || address % 32'h40 != 0) return;
      cls = (address - 32'h01000) / 32'h40;
      if (refused(cls, data)) return;
      pslverr             = 0;
      class_cfg[cls]      = data & 32'hFFF;
      class_enable[cls]   = data[0];
      class_prio[cls]     = data[3:1];
      class_lossless[cls] = data[4];
      class_rank[cls]     = data[7:5];
      step();
    endtask

    // CLASS_CFG, and TIME as the cycle of the read
    virtual task apb_read(int address, output int data, output bit pslverr);
      pslverr = 1;
      data    = 0;
      if (address == 32'h00034) begin
        pslverr = 0;
        data    = int'(cycle);
        step();
        return;
      end
      if (address < 32'h01000 || address >= 32'h01200 || address % 32'h40 != 0) return;
      pslverr = 0;
      data    = class_cfg[(address - 32'h01000) / 32'h40];
      step();
    endtask

    virtual task set_class(int cls, bit enable, int prio, bit lossless, int rank,
                           longint const_value, int min_rate, int max_rate, int max_burst,
                           output bit pslverr);
      apb_write(32'h01000 + 32'h40 * cls, (rank << 5) | (lossless << 4) | (prio << 1) | enable, pslverr);
      if (pslverr) return;
      class_const[cls]     = const_value;
      class_max_rate[cls]  = max_rate;
      class_max_burst[cls] = max_burst;
      max_bucket[cls]      = 0;
    endtask

    virtual task set_tier(int cls, int tier, int inv);
      inv_weight[cls][tier] = inv;
      step();
    endtask

    virtual task set_flow(int flow, int cls, int tier, int pace_interval);
      flow_class[flow] = cls;
      flow_tier[flow]  = tier;
      flow_pace[flow]  = pace_interval;
      if (!flow_scheduled.exists(flow)) begin
        flow_scheduled[flow] = 0;
        flow_fprev[flow]     = 0;
      end
      step();
    endtask

    // -------------------------------------------------------------------------
    // Traffic
    // -------------------------------------------------------------------------
    virtual task send(int flow, int cls, int length, output int id);
      id = packets.size();
      packets.push_back('{id: id, flow: flow, cls: cls, length: length, arrival: -1,
                          first_beat: -1, last_beat: -1});
      ingress.push_back(id);
    endtask

    virtual task set_pause(bit [7:0] mask);
      pause_mask = mask;
    endtask

    virtual task set_mac_full_rate(bit full);
      full_rate = full;
    endtask

    virtual task wait_cycles(int cycles);
      repeat (cycles) step();
    endtask

    virtual function longint now();
      return cycle;
    endfunction

    virtual function void record(ref agt_sched_packet_t packet_q[$]);
      packet_q.delete();
      for (int i = record_start; i < packets.size(); i++) packet_q.push_back(packets[i]);
    endfunction

    virtual function void clear_record();
      record_start = packets.size();
    endfunction

    // -------------------------------------------------------------------------
    // One cycle
    // -------------------------------------------------------------------------
    function void step();
      step_ingress();
      step_events();
      step_shapers();
      if (cycle % 2 == 0) decide();
      step_mac();
      cycle++;
    endfunction

    protected function void step_ingress();
      int index, cells;
      if (ingress.size() == 0) return;
      index = ingress[0];
      if (beats_done == 0) begin
        cells = (packets[index].length + 255) / 256;
        if (cells_used + cells > 8192) begin
          if (class_lossless[packets[index].cls]) return;
          dropping = 1;
        end else begin
          dropping    = 0;
          cells_used += cells;
        end
      end
      beats_done++;
      if (beats_done < (packets[index].length + 63) / 64) return;
      beats_done = 0;
      void'(ingress.pop_front());
      packets[index].arrival = cycle;
      if (dropping) return;
      if (flow_pace[packets[index].flow] != 0)
        packet_due[index] = pace_due.due(packets[index].flow, flow_pace[packets[index].flow],
                                         packets[index].length, cycle);
      enqueue_time.push_back(cycle + act_latency);
      enqueue_index.push_back(index);
    endfunction

    protected function void step_events();
      int index, flow;
      while (move_time.size() > 0 && move_time[0] <= cycle) begin
        void'(move_time.pop_front());
        if (move_start[0] > class_v[move_class[0]]) begin
          class_v[move_class[0]] = move_start[0];
          seen_cycle[move_class[0]].push_back(cycle);
          seen_value[move_class[0]].push_back(move_start[0]);
        end
        void'(move_class.pop_front());
        void'(move_start.pop_front());
      end
      while (enqueue_time.size() > 0 && enqueue_time[0] <= cycle) begin
        index = enqueue_index.pop_front();
        void'(enqueue_time.pop_front());
        flow = packets[index].flow;
        flow_queue[flow].push_back(index);
        if (!flow_scheduled[flow]) begin
          flow_scheduled[flow] = 1;
          head_of_line(flow);
        end
      end
      while (resume_time.size() > 0 && resume_time[0] <= cycle) begin
        void'(resume_time.pop_front());
        head_of_line(resume_flow.pop_front());
      end
      for (int i = wheel_time.size() - 1; i >= 0; i--)
        if (wheel_time[i] <= cycle) begin
          flow = wheel_flow[i];
          wheel_time.delete(i);
          wheel_flow.delete(i);
          append(flow);
        end
    endfunction

    protected function void step_shapers();
      foreach (max_bucket[c])
        if (class_max_rate[c] != 0) begin
          max_bucket[c] += class_max_rate[c];
          if (max_bucket[c] > longint'(class_max_burst[c]) * 4096) max_bucket[c] = longint'(class_max_burst[c]) * 4096;
        end
    endfunction

    // released at most one slot early, here 100 cycles
    protected function void head_of_line(int flow);
      if (flow_pace[flow] != 0 && packet_due[flow_queue[flow][0]] > cycle + 100) begin
        wheel_time.push_back(packet_due[flow_queue[flow][0]] - 100);
        wheel_flow.push_back(flow);
      end else begin
        append(flow);
      end
    endfunction

    // V of the time cycle, with the last 128 cycles kept
    protected function longint time_v(int cls, longint time_cycle);
      longint seen;
      if (time_cycle > cycle || cycle - time_cycle >= V_HISTORY || cycle < V_HISTORY)
        return class_v[cls];
      seen = 0;
      for (int i = seen_cycle[cls].size() - 1; i >= 0; i--)
        if (seen_cycle[cls][i] <= time_cycle) begin
          seen = seen_value[cls][i];
          break;
        end
      if ((seen >>> V_LAP_BITS) != (class_v[cls] >>> V_LAP_BITS)) return class_v[cls];
      return seen;
    endfunction

    protected function void append(int flow);
      int     cls, list, index;
      longint start, finish, seen;
      cls    = flow_class[flow];
      list   = cls * TIERS + flow_tier[flow];
      index  = flow_queue[flow][0];
      seen   = time_v(cls, (flow_pace[flow] != 0) ? packet_due[index] : packets[index].arrival);
      start  = (class_rank[cls] inside {RANK_START_TAG, RANK_FINISH_TAG} && flow_fprev[flow] > seen)
               ? flow_fprev[flow] : seen;
      if (fault == 2 && flow_fprev[flow] < seen && int'(flow_fprev[flow] - seen) > 0)
        start = seen + int'(flow_fprev[flow] - seen);
      if (class_rank[cls] inside {RANK_START_TAG, RANK_FINISH_TAG} && start - class_v[cls] > START_AHEAD_MAX)
        start = class_v[cls] + START_AHEAD_MAX;
      finish = start + longint'(packets[index].length) * inv_weight[cls][flow_tier[flow]];
      flow_fprev[flow]    = finish;
      flow_start[flow]    = start;
      packet_start[index] = start;
      case (class_rank[cls])
        RANK_START_TAG:  flow_value[flow] = start;
        RANK_FINISH_TAG: flow_value[flow] = finish;
        RANK_ARRIVAL:    flow_value[flow] = packets[index].arrival;
        RANK_PACING:     flow_value[flow] = packet_due[index];
        default:         flow_value[flow] = class_const[cls];
      endcase
      lists[list].push_back(flow);
      if (lists[list].size() == 1) push(list, flow_value[flow]);
    endfunction

    protected function int tie_of(int list);
      if (fault == 3) return 0;
      if (fault == 4 || class_rank[list / TIERS] <= RANK_FINISH_TAG) return list;
      return 0;
    endfunction

    // after every entry of an earlier or equal key
    protected function void push(int list, longint value);
      int     at, prio_part, other, cls;
      longint v_entry;
      cls     = list / TIERS;
      v_entry = class_v[cls];
      if (class_rank[cls] inside {RANK_START_TAG, RANK_FINISH_TAG}) begin
        if (v_entry - value > WINDOW_BEHIND) value = v_entry - WINDOW_BEHIND;
        if (value - v_entry >= WINDOW_AHEAD) value = v_entry + WINDOW_AHEAD - 1;
      end
      prio_part = 7 - class_prio[cls];
      at = pifo_list.size();
      while (at > 0) begin
        other = 7 - class_prio[pifo_list[at-1] / TIERS];
        if (other < prio_part) break;
        if (other == prio_part && (pifo_value[at-1] < value ||
                                   (pifo_value[at-1] == value && tie_of(pifo_list[at-1]) <= tie_of(list))))
          break;
        at--;
      end
      pifo_list.insert(at, list);
      pifo_value.insert(at, value);
      pifo_seq.insert(at, entry_count++);
    endfunction

    protected function bit eligible(int cls);
      if (pause_mask[cls]) return 0;
      return class_max_rate[cls] == 0 || max_bucket[cls] >= 0;
    endfunction

    protected function void decide();
      int     pick, list, flow, index, cls;
      longint oldest;
      if (unstarted_beats >= BUDGET_BEATS) return;
      pick = -1;
      foreach (pifo_list[i]) begin
        if (!eligible(pifo_list[i] / TIERS)) continue;
        if (fault != 1) begin
          pick = i;
          break;
        end
        index = flow_queue[lists[pifo_list[i]][0]][0];
        if (pick < 0 || packets[index].arrival < oldest) begin
          pick   = i;
          oldest = packets[index].arrival;
        end
      end
      if (pick < 0) return;

      list = pifo_list[pick];
      flow = lists[list][0];
      packet_carried[flow_queue[flow][0]] = pifo_value[pick] - (flow_value[flow] - flow_start[flow]);
      pifo_list.delete(pick);
      pifo_value.delete(pick);
      pifo_seq.delete(pick);
      flow  = lists[list].pop_front();
      if (lists[list].size() > 0) push(list, flow_value[lists[list][0]]);
      index = flow_queue[flow].pop_front();
      cls   = flow_class[flow];
      if (class_max_rate[cls] != 0) max_bucket[cls] -= longint'(packets[index].length + FRAME_OVERHEAD) * 4096;
      decided.push_back(index);
      decided_time.push_back(cycle);
      unstarted_beats += (packets[index].length + 63) / 64;
      if (flow_queue[flow].size() > 0) begin
        resume_time.push_back(cycle + cont_latency);
        resume_flow.push_back(flow);
      end else begin
        flow_scheduled[flow] = 0;
      end
    endfunction

    protected function void step_mac();
      int     index, beats;
      longint start;
      while (release_time.size() > 0 && release_time[0] <= cycle) begin
        void'(release_time.pop_front());
        cells_used -= release_cells.pop_front();
      end
      if (decided.size() == 0 || decided_time[0] + lead > cycle) return;
      if (mac_free_tick > (cycle + 1) * TICKS_PER_CYCLE - 1) return;
      index = decided.pop_front();
      void'(decided_time.pop_front());
      beats = (packets[index].length + 63) / 64;
      unstarted_beats -= beats;
      packets[index].first_beat = cycle;
      if (class_rank[packets[index].cls] <= RANK_FINISH_TAG) begin
        move_time.push_back(cycle + V_LATENCY);
        move_class.push_back(packets[index].cls);
        move_start.push_back(packet_carried[index]);
      end
      if (full_rate) begin
        packets[index].last_beat = cycle + beats - 1;
        mac_free_tick = (cycle + beats) * TICKS_PER_CYCLE;
      end else begin
        start = (mac_free_tick > cycle * TICKS_PER_CYCLE) ? mac_free_tick : cycle * TICKS_PER_CYCLE;
        mac_free_tick = start + TICKS_PER_BYTE * (packets[index].length + FRAME_OVERHEAD);
        packets[index].last_beat = (mac_free_tick - 1) / TICKS_PER_CYCLE;
      end
      release_time.push_back(packets[index].last_beat);
      release_cells.push_back((packets[index].length + 255) / 256);
    endfunction
  endclass
endpackage
