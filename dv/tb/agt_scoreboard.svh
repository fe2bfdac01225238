// =============================================================================
// agt_scoreboard.svh : packet scoreboard and end-of-test accounting
// =============================================================================

class agt_scoreboard;
  agt_model_cfg   cfg;
  agt_model_admit adm;

  int unsigned    next_uid;
  int             epoch;
  agt_pkt         by_uid [int unsigned];
  agt_pkt         all [$];
  agt_pkt         flowq [int][$];
  agt_pkt         short_pending [$];

  // Knobs set by the test
  bit             exact_admission;
  bit             no_drop;
  bit             prove_no_drop;
  int             order_window;
  int             admit_slack;

  // Aborted frames allowed, one per uncorrectable cell link armed by the test
  int             aborts_allowed;
  agt_pkt         aborted_pkts [$];

  // Staging per source is 8 beats, with margin for the merge registers
  localparam int  HELD_BEATS = 12;
  longint         lossless_firsts [NUM_SRC][$];

  // Observed at the ports
  int             xoff_rises [NUM_CLASS];
  longint         sent_pkts;
  longint         sent_bytes;
  longint         wire_bytes;
  longint         first_out_cycle;
  longint         last_out_cycle;
  longint         last_activity;

  function new(agt_model_cfg cfg);
    this.cfg         = cfg;
    adm              = new(cfg);
    next_uid         = 16;
    epoch            = 0;
    order_window     = 64;
    admit_slack      = 1024;
    exact_admission  = 0;
    no_drop          = 0;
    prove_no_drop    = 0;
    aborts_allowed   = 0;
    clear();
  endfunction

  function void clear();
    all.delete();
    flowq.delete();
    for (int s = 0; s < NUM_SRC; s++) lossless_firsts[s].delete();
    short_pending.delete();
    for (int c = 0; c < NUM_CLASS; c++) xoff_rises[c] = 0;
    aborted_pkts.delete();
    sent_pkts       = 0;
    sent_bytes      = 0;
    wire_bytes      = 0;
    first_out_cycle = -1;
    last_out_cycle  = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus side
  // ---------------------------------------------------------------------------
  function agt_pkt create(int src, int flow, int cls, int len, bit ecn);
    agt_pkt p = new(next_uid, src, flow, cls, len, ecn);
    by_uid[next_uid] = p;
    next_uid++;
    return p;
  endfunction

  // First beat accepted at the source port
  function void on_first(agt_pkt p, longint t);
    agt_err_e desc_err;
    p.t_first  = t;
    p.epoch    = epoch;
    p.lossless   = cfg.lossless[p.cls];
    p.cfg_min    = cfg.min_cells[p.cls];
    p.cfg_alpha  = cfg.alpha[p.cls];
    p.cfg_ecn    = cfg.ecn_cells[p.cls];
    p.cfg_shared = cfg.shared_cells;
    desc_err   = cfg.check_descriptor(p.tuser[13:0], p.tuser[16:14], p.tuser[30:17]);
    p.exp_err  = (desc_err != ERR_NONE) ? desc_err : p.fault;
    if (desc_err == ERR_NONE && p.lossless) begin
      lossless_firsts[p.src].push_back(p.src_beat_first);
      if (lossless_firsts[p.src].size() > 64) void'(lossless_firsts[p.src].pop_front());
    end
    if (desc_err == ERR_NONE && exact_admission) begin
      p.exact = 1;
      void'(adm.admit(p));
      if (p.exp_pool == POOL_HOLD)
        tb_error($sformatf("model: %s would be held, the test must not reach this", p.image()));
    end
    all.push_back(p);
    last_activity = t;
  endfunction

  // Last beat accepted at the source port
  function void on_last(agt_pkt p, longint t);
    p.t_last      = t;
    last_activity = t;

    // A lossless packet held at its first beat stalls the packets staged
    // behind it on the same source
    foreach (lossless_firsts[p.src][i])
      if (lossless_firsts[p.src][i] <= p.src_beat_last &&
          lossless_firsts[p.src][i] + HELD_BEATS >= p.src_beat_last)
        p.maybe_held = 1;
    if (p.exp_err inside {[ERR_FLOW_RANGE:ERR_LENGTH]}) begin
      p.fate = FATE_ERROR;
      return;
    end
    if (p.exact && p.exp_pool == POOL_DROP) begin
      p.fate = FATE_DROPPED;
      return;
    end
    if (p.exp_err != ERR_NONE) begin
      p.fate      = FATE_ERROR;
      p.t_release = p.maybe_held ? -1 : t + admit_slack;
      if (p.exact) begin
        adm.free(p);
        adm.update_xon();
      end
      return;
    end
    flowq[p.flow].push_back(p);
    if (p.len < 4) short_pending.push_back(p);
  endfunction

  // Packets of a flow still queued when its flush starts may be discarded
  // A DISCARD flush of a paused class sends none of them
  function void flush_started(int flow, agt_flush_e mode, bit paused);
    if (mode != DISCARD || !flowq.exists(flow)) return;
    foreach (flowq[flow][i]) begin
      flowq[flow][i].may_discard  = 1;
      flowq[flow][i].must_discard = paused;
    end
  endfunction

  function void flush_done(int flow, longint t);
    foreach (all[i])
      if (all[i].flow == flow && all[i].may_discard && all[i].t_release < 0) all[i].t_release = t;
  endfunction

  // Reset loses every stored packet
  function void on_reset();
    foreach (all[i])
      if (all[i].fate inside {FATE_PENDING, FATE_SKIPPED}) all[i].fate = FATE_RESET;
    clear();
    epoch++;
    cfg.reset();
    adm.reset();
  endfunction

  function int pending();
    int n = 0;
    foreach (flowq[f]) n += flowq[f].size();
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Egress side
  // ---------------------------------------------------------------------------
  // A packet under 4 bytes carries only part of its uid, so two pending
  // packets can match. A candidate that leaves no earlier packet of its flow
  // passed over is taken first.
  function agt_pkt find_short(int len, int cls, logic [511:0] data);
    agt_pkt first = null;
    foreach (short_pending[i]) begin
      agt_pkt q = short_pending[i];
      logic [511:0] want = beat_data(q.uid, 0);
      bit same = (q.len == len) && (q.cls == cls);
      for (int b = 0; b < len; b++) if (want[b*8 +: 8] !== data[b*8 +: 8]) same = 0;
      if (!same) continue;
      if (!passes_over(q)) return q;
      if (first == null) first = q;
    end
    return first;
  endfunction

  // Whether sending p now would skip an earlier packet of its flow
  function bit passes_over(agt_pkt p);
    if (!flowq.exists(p.flow)) return 0;
    foreach (flowq[p.flow][i]) begin
      agt_pkt q = flowq[p.flow][i];
      longint gap;
      if (q == p) return 0;
      gap = (q.t_last > p.t_last) ? q.t_last - p.t_last : p.t_last - q.t_last;
      if (!(q.src != p.src && (gap <= order_window || q.maybe_held))) return 1;
    end
    return 0;
  endfunction

  function void drop_from_short(agt_pkt p);
    foreach (short_pending[i])
      if (short_pending[i] == p) begin
        short_pending.delete(i);
        return;
      end
  endfunction

  // An earlier packet of the flow that was passed over is taken as not sent
  function void skip(agt_pkt q);
    q.fate = FATE_SKIPPED;
    drop_from_short(q);
    // A DISCARD flush may free any queued packet, lossless or not
    if (q.may_discard) return;
    if (q.lossless)
      tb_error($sformatf("lossless packet missing or reordered: %s", q.image()));
    else if (q.exact)
      tb_error($sformatf("admitted packet missing or reordered (model pool %s): %s",
                         q.exp_pool.name(), q.image()));
    else if (no_drop && !q.may_discard)
      tb_error($sformatf("packet missing or reordered in a test without drops: %s", q.image()));
  endfunction

  function void on_egress(logic [511:0] data[$], logic [63:0] keep[$], logic [4:0] tuser,
                          longint t0, longint t1);
    int     len;
    int     cls   = tuser[2:0];
    bit     ce    = tuser[3];
    bit     aborted = tuser[4];
    agt_pkt p     = null;

    len = (data.size() - 1) * BEAT_BYTES + $countones(keep[data.size()-1]);
    last_activity = t1;
    tb_checks++;

    if (aborted && aborts_allowed <= 0) begin
      tb_error($sformatf("abort bit set at cycle %0d with no uncorrectable cell link injected", t1));
      return;
    end

    // Name the packet. An aborted frame has at least one whole beat.
    if (aborted || len >= 4) begin
      int unsigned uid = data[0][31:0];
      if (by_uid.exists(uid)) p = by_uid[uid];
    end else
      p = find_short(len, cls, data[0]);
    if (p == null) begin
      tb_error($sformatf("unknown packet at egress, length %0d class %0d cycle %0d", len, cls, t1));
      return;
    end
    if (p.epoch != epoch) begin
      tb_error($sformatf("packet from before reset at egress: %s", p.image()));
      return;
    end
    if (p.fate == FATE_SKIPPED) begin
      tb_error($sformatf("packet out of flow order: %s, last beat at %0d, sent after %s, last beat at %0d",
                         p.image(), p.t_last, p.passed_by.image(), p.passed_by.t_last));
      return;
    end
    if (p.fate != FATE_PENDING || p.t_last < 0) begin
      tb_error($sformatf("unexpected packet (fate %s, expected error %0d, pool %s): %s",
                         p.fate.name(), p.exp_err, p.exp_pool.name(), p.image()));
      return;
    end

    if (p.must_discard)
      tb_error($sformatf("packet sent after a DISCARD flush of its paused class: %s", p.image()));

    if (aborted) begin
      on_abort(p, data, keep, cls, ce, t0, t1);
      return;
    end

    // Length, class and data
    tb_check(len == p.len, $sformatf("length %0d, expected %0d: %s", len, p.len, p.image()));
    tb_check(cls == p.cls, $sformatf("class %0d, expected %0d: %s", cls, p.cls, p.image()));
    if (data.size() == beats_of(p.len)) begin
      for (int b = 0; b < data.size(); b++) begin
        logic [511:0] want = beat_data(p.uid, b);
        logic [63:0]  mask = keep_of(p.len, b);
        bit           same = 1;
        for (int i = 0; i < BEAT_BYTES; i++)
          if (mask[i] && want[i*8 +: 8] !== data[b][i*8 +: 8]) same = 0;
        tb_check(same, $sformatf("data mismatch in beat %0d: %s", b, p.image()));
      end
    end

    // CE mark, exact where the admission was modelled
    p.ce = ce;
    if (p.exact)
      tb_check(ce == p.exp_ce, $sformatf("CE %0b, model %0b: %s", ce, p.exp_ce, p.image()));
    else if (ce)
      tb_check(p.ecn && !p.lossless, $sformatf("CE on a packet that cannot be marked: %s", p.image()));

    if (!take_from_flow(p)) return;

    p.fate        = FATE_SENT;
    p.t_out_first = t0;
    p.t_out_last  = t1;
    p.t_release   = t1;
    if (p.exact) begin
      adm.free(p);
      adm.update_xon();
    end
    sent_pkts++;
    sent_bytes += p.len;
    wire_bytes += p.len + 20;
    if (first_out_cycle < 0) first_out_cycle = t0;
    last_out_cycle = t1;
  endfunction

  // Per-flow order: earlier packets of the flow that were passed over are
  // taken as not sent
  function bit take_from_flow(agt_pkt p);
    int     idx = -1;
    agt_pkt kept [$];
    foreach (flowq[p.flow][i])
      if (flowq[p.flow][i] == p) begin
        idx = i;
        break;
      end
    if (idx < 0) begin
      tb_error($sformatf("packet not pending in its flow: %s", p.image()));
      return 0;
    end
    foreach (flowq[p.flow][i]) begin
      agt_pkt q = flowq[p.flow][i];
      if (i < idx) begin
        longint gap = (q.t_last > p.t_last) ? q.t_last - p.t_last : p.t_last - q.t_last;
        if (q.src != p.src && (gap <= order_window || q.maybe_held))
          kept.push_back(q);
        else begin
          q.passed_by = p;
          skip(q);
        end
      end else if (i > idx)
        kept.push_back(q);
    end
    flowq[p.flow] = kept;
    drop_from_short(p);
    return 1;
  endfunction

  // A frame aborted on an uncorrectable cell link ends with TLAST and TKEEP
  // all ones on a beat of the cell whose link failed, so it stops short of
  // the packet's last cell. The beats before its last carry the packet's data.
  function void on_abort(agt_pkt p, logic [511:0] data[$], logic [63:0] keep[$], int cls, bit ce,
                         longint t0, longint t1);
    int n = data.size();
    aborts_allowed--;
    tb_check(cells_of(p.len) > 1, $sformatf("aborted frame of a packet with no cell link: %s", p.image()));
    tb_check(n <= 4 * (cells_of(p.len) - 1),
             $sformatf("aborted frame of %0d beats reaches the last cell: %s", n, p.image()));
    tb_check(keep[n-1] === '1, $sformatf("aborted frame: TKEEP 0x%016h on its last beat: %s", keep[n-1], p.image()));
    tb_check(cls == p.cls, $sformatf("aborted frame: class %0d, expected %0d: %s", cls, p.cls, p.image()));
    for (int b = 0; b < n - 1; b++) begin
      logic [511:0] want = beat_data(p.uid, b);
      tb_check(data[b] === want, $sformatf("aborted frame: data mismatch in beat %0d: %s", b, p.image()));
    end
    if (!take_from_flow(p)) return;
    p.fate        = FATE_ABORTED;
    p.ce          = ce;
    p.t_out_first = t0;
    p.t_out_last  = t1;
    p.t_release   = -1;
    p.abort_beats = n;
    aborted_pkts.push_back(p);
    tb_info($sformatf("aborted after %0d of %0d beats at cycle %0d: %s", n, beats_of(p.len), t1, p.image()));
  endfunction

  // ---------------------------------------------------------------------------
  // Rule checks
  // ---------------------------------------------------------------------------
  // Upper bound of the cells charged when p was admitted: every packet whose
  // first beat came no later than admit_slack cycles after p's last beat and
  // whose release (its last egress beat) came after p's first beat. The sums
  // are formed in one sweep over the first beats with Fenwick trees indexed
  // by release time, one per class and one for all.
  longint bound_class [agt_pkt];
  longint bound_all   [agt_pkt];

  function bit charged(agt_pkt q);
    if (q.fate inside {FATE_SENT, FATE_DISCARDED, FATE_ABORTED}) return 1;
    return q.fate == FATE_ERROR && q.exp_err >= ERR_OVERLENGTH;
  endfunction

  function void form_bounds(agt_pkt queries [$]);
    localparam longint NEVER = 64'h7FFF_FFFF_FFFF;
    longint releases [$];
    longint order [$];
    longint tree [NUM_CLASS+1][];
    int     n;
    int     next;

    bound_class.delete();
    bound_all.delete();
    foreach (all[i])
      if (charged(all[i])) releases.push_back(all[i].t_release < 0 ? NEVER : all[i].t_release);
    releases.sort();
    n = releases.size();
    for (int c = 0; c <= NUM_CLASS; c++) tree[c] = new[n + 1];

    // queries in order of their first-beat horizon
    foreach (queries[i]) begin
      longint horizon = queries[i].maybe_held ? 64'hFFFF_FFFF : queries[i].t_last + admit_slack;
      order.push_back((horizon << 20) | longint'(i));
    end
    order.sort();

    next = 0;
    foreach (order[k]) begin
      agt_pkt p;
      longint horizon;
      int     index;
      int     lo;
      int     hi;
      longint sum_class;
      longint sum_all;

      index   = int'(order[k] & 64'hFFFFF);
      p       = queries[index];
      horizon = order[k] >> 20;

      // charge every packet whose first beat lies within the horizon
      while (next < all.size() && all[next].t_first <= horizon) begin
        agt_pkt q = all[next];
        next++;
        if (!charged(q)) continue;
        begin
          longint r = (q.t_release < 0) ? NEVER : q.t_release;
          int     pos;
          lo = 0;
          hi = n;
          while (lo < hi) begin
            int mid = (lo + hi) / 2;
            if (releases[mid] < r) lo = mid + 1;
            else hi = mid;
          end
          for (pos = lo + 1; pos <= n; pos += pos & -pos) begin
            tree[q.cls][pos] += cells_of(q.len);
            tree[NUM_CLASS][pos] += cells_of(q.len);
          end
        end
      end

      // sum over releases at or after p's first beat
      lo = 0;
      hi = n;
      while (lo < hi) begin
        int mid = (lo + hi) / 2;
        if (releases[mid] < p.t_first) lo = mid + 1;
        else hi = mid;
      end
      sum_class = prefix(tree[p.cls], n) - prefix(tree[p.cls], lo);
      sum_all   = prefix(tree[NUM_CLASS], n) - prefix(tree[NUM_CLASS], lo);
      if (charged(p)) begin
        sum_class -= cells_of(p.len);
        sum_all   -= cells_of(p.len);
      end
      bound_class[p] = sum_class;
      bound_all[p]   = sum_all;
    end
  endfunction

  function longint prefix(ref longint tree [], input int pos);
    longint sum = 0;
    for (int i = pos; i > 0; i -= i & -i) sum += tree[i];
    return sum;
  endfunction

  // A congestion drop needs the reserve and the shared threshold both failed,
  // so the class must hold at least need_reserve + need_shared cells. The
  // margin is that need less the class bound, and a drop is possible only
  // when it is zero or less.
  function longint drop_margin(agt_pkt p, output longint need_reserve, output longint need_shared);
    int     n       = cells_of(p.len);
    longint free_lo = p.cfg_shared - bound_all[p];
    if (free_lo < 0) free_lo = 0;
    need_reserve = p.cfg_min + 1 - n;
    need_shared  = (free_lo >> p.cfg_alpha) + 1 - n;
    if (need_reserve < 0) need_reserve = 0;
    if (need_shared < 0) need_shared = 0;
    return need_reserve + need_shared - bound_class[p];
  endfunction

  function void check_drop_rule(agt_pkt p);
    longint need_reserve;
    longint need_shared;
    longint margin = drop_margin(p, need_reserve, need_shared);
    tb_check(margin <= 0,
             $sformatf("drop without congestion: class bound %0d cells, needs %0d+%0d: %s",
                       bound_class[p], need_reserve, need_shared, p.image()));
  endfunction

  // A test without drops must offer a load that the admission rule cannot
  // drop: every lossy packet needs a positive margin.
  function void check_no_drop_premise(agt_pkt checked [$]);
    longint least [NUM_CLASS];
    bit     seen  [NUM_CLASS];
    int     failed = 0;
    for (int c = 0; c < NUM_CLASS; c++) seen[c] = 0;
    foreach (checked[i]) begin
      agt_pkt p = checked[i];
      longint need_reserve;
      longint need_shared;
      longint margin = drop_margin(p, need_reserve, need_shared);
      if (!seen[p.cls] || margin < least[p.cls]) least[p.cls] = margin;
      seen[p.cls] = 1;
      if (margin <= 0) begin
        failed++;
        if (failed <= 4)
          tb_error($sformatf("stimulus: admission may drop in a test without drops, class bound %0d cells, needs %0d+%0d: %s",
                             bound_class[p], need_reserve, need_shared, p.image()));
      end
    end
    for (int c = 0; c < NUM_CLASS; c++)
      if (seen[c])
        tb_info($sformatf("class %0d: smallest margin to a congestion drop %0d cells", c, least[c]));
    tb_check(checked.size() > 0, "no packet to prove the absence of drops on");
    if (failed > 4) tb_error($sformatf("stimulus: %0d packets in all may be dropped by admission", failed));
  endfunction

  function void check_ce_rule(agt_pkt p);
    tb_check(bound_class[p] >= p.cfg_ecn,
             $sformatf("CE below the threshold: class bound %0d < %0d: %s",
                       bound_class[p], p.cfg_ecn, p.image()));
  endfunction

  // Settle every packet's fate after the drain
  function void settle();
    agt_pkt queries [$];
    foreach (flowq[f])
      foreach (flowq[f][i]) skip(flowq[f][i]);
    flowq.delete();
    short_pending.delete();
    foreach (all[i]) begin
      agt_pkt p = all[i];
      if (p.fate == FATE_PENDING && p.t_last < 0) begin
        tb_error($sformatf("packet never finished at its source: %s", p.image()));
        p.fate = FATE_RESET;
      end
      if (p.fate != FATE_SKIPPED) continue;
      if (p.may_discard) p.fate = FATE_DISCARDED;
      else p.fate = FATE_DROPPED;
    end
    foreach (all[i]) begin
      agt_pkt p = all[i];
      if (!p.exact && (p.fate == FATE_DROPPED || (p.fate == FATE_SENT && p.ce))) queries.push_back(p);
      else if (prove_no_drop && lossy_admitted(p)) queries.push_back(p);
    end
    form_bounds(queries);
    foreach (queries[i]) begin
      if (queries[i].fate == FATE_DROPPED) check_drop_rule(queries[i]);
      else if (queries[i].fate == FATE_SENT && queries[i].ce) check_ce_rule(queries[i]);
    end
    if (prove_no_drop) begin
      agt_pkt checked [$];
      foreach (queries[i])
        if (lossy_admitted(queries[i]) || (queries[i].fate == FATE_DROPPED && !queries[i].lossless))
          checked.push_back(queries[i]);
      check_no_drop_premise(checked);
    end
  endfunction

  // A lossy packet with no error that took cells
  function bit lossy_admitted(agt_pkt p);
    return !p.exact && !p.lossless && p.exp_err == ERR_NONE &&
           p.fate inside {FATE_SENT, FATE_DISCARDED, FATE_ABORTED};
  endfunction

  // ---------------------------------------------------------------------------
  // Expected counters
  // ---------------------------------------------------------------------------
  function void expected_class(int c, output agt_class_stats_t st, output longint ce_max);
    st     = '{default: 0};
    ce_max = 0;
    foreach (all[i]) begin
      agt_pkt p = all[i];
      if (p.cls != c || p.exp_err != ERR_NONE) continue;
      if (p.fate inside {FATE_SENT, FATE_DISCARDED, FATE_ABORTED}) begin
        st.pkts_in++;
        st.bytes_in += p.len;
      end
      if (p.fate == FATE_SENT) begin
        st.pkts_out++;
        st.bytes_out += p.len;
      end
      if (p.fate inside {FATE_SENT, FATE_ABORTED} && p.ce) st.ce_marks++;
      if (p.fate == FATE_DISCARDED) begin
        if (p.exact && p.exp_ce) st.ce_marks++;
        else if (!p.exact && p.ecn && !p.lossless) ce_max++;
      end
      if (p.fate == FATE_DROPPED) st.drops++;
    end
    ce_max += st.ce_marks;
    st.xoff_events = exact_admission ? adm.xoff_events[c] : xoff_rises[c];
  endfunction

  function void expected_source(int s, output agt_source_stats_t st);
    st = '{default: 0};
    foreach (all[i]) begin
      agt_pkt p = all[i];
      if (p.src != s) continue;
      if (p.exp_err == ERR_NONE && p.fate inside {FATE_SENT, FATE_DISCARDED, FATE_ABORTED}) begin
        st.pkts_in++;
        st.bytes_in += p.len;
      end
      if (p.fate == FATE_DROPPED) st.drops++;
      if (p.fate == FATE_ERROR) st.err_drops++;
    end
  endfunction

  function longint expected_errors(int code);
    longint n = 0;
    foreach (all[i]) if (all[i].fate == FATE_ERROR && all[i].exp_err == code) n++;
    return n;
  endfunction

  function void expected_flow_bytes(ref longint bytes [int]);
    bytes.delete();
    foreach (all[i]) begin
      agt_pkt p = all[i];
      if (p.flow >= cfg.flows || p.exp_err inside {[ERR_FLOW_RANGE:ERR_FLOW_INVALID]}) continue;
      if (!bytes.exists(p.flow)) bytes[p.flow] = 0;
      if (p.fate == FATE_SENT) bytes[p.flow] += p.len;
    end
  endfunction

  function int count_fate(agt_fate_e fate);
    int n = 0;
    foreach (all[i]) if (all[i].fate == fate) n++;
    return n;
  endfunction
endclass
