// =============================================================================
// agt_tests_flush_chain.svh : start tag limit after chains of flushed heads
// =============================================================================

// -----------------------------------------------------------------------------
// sched_flush_chain: one flow flushed again and again in an idle class
// -----------------------------------------------------------------------------
// Flow X (INV_WEIGHT 8,191) and eight light flows (INV_WEIGHT 1) share one
// lossy tag class at an MTU of 16,383 bytes. In each round the class is
// paused, X gets one packet of MTU size, which is ranked on arrival, and X is
// DISCARD-flushed. Once the packet's charge is back the pause ends, the list
// entry of X is popped empty and the flush completes. Nothing of the class
// starts, so V stays 0 while each round leaves F_prev of X one span of
// 134,193,153 further on, up to the start tag limit (Interface
// Specification, Sections 6.1, 6.2 and 7.7).
//
// The chain is then probed with the class paused: one more packet on X and a
// 1-byte packet on each light flow. Under the limit X starts at most 3 x 2^27
// past V, so every light packet (start tag 0, finish tag 1) leaves before X's
// packet.
//
// Without the limit the serial max of F_prev and V takes V once F_prev is
// 2^31 or more ahead, so the chain length decides how the probe fails. After
// 16 rounds of the FINISH_TAG phase F_prev is 2^31 - 393,200 ahead and X's
// finish tag 2^31 + 133,799,953, which precedes the light tags as a serial
// number. After 17 rounds of the START_TAG phase F_prev is 2^31 + 133,799,953
// ahead, so X starts at V, ties with the light flows and goes first by list,
// or, with F_prev kept in full, precedes them. X's tier is below the light
// tier in both phases for this reason.
//
// Seed 1 runs the FINISH_TAG phase on class 1 (PRIO 3) with X as flow 800 and
// the light flows 801 to 808, then the START_TAG phase on class 2 (PRIO 5)
// with flows 900 to 908, tiers 0 and 1 in both. Other seeds draw the two
// classes, their PRIOs, the flows and the two tiers.
class agt_case_flush_chain extends agt_sched_case;
  localparam int MTU_MAX       = 16383;
  localparam int HEAVY_INV     = 8191;
  localparam int LIGHT_INV     = 1;
  localparam int LIGHT_FLOWS   = 8;
  localparam int LIGHT_LEN     = 1;
  localparam int FINISH_ROUNDS = 16;
  localparam int START_ROUNDS  = 17;
  localparam int PAUSE_SETTLE  = 64;
  localparam int LIST_SETTLE   = 300;
  localparam int FREE_TIMEOUT  = 20000;
  localparam int PROBE_SETTLE  = 2000;
  localparam int LEAVE_TIMEOUT = 20000;

  localparam longint SPAN        = longint'(MTU_MAX) * HEAVY_INV;
  localparam longint AHEAD_LIMIT = 3 * (64'sd1 <<< 27);

  int classes[$] = '{1, 2};
  int prios[$]   = '{3, 5};
  int tiers[$]   = '{0, 1};
  int heavy[$]   = '{800, 900};
  int light[2][$];

  // Empty decisions of the flushed heads, each with its window
  int     flushed_ids[$];
  longint flushed_lo[$];
  longint flushed_hi[$];

  function new(string name, agt_tb_sched_env handle, longint unsigned seed = 1);
    super.new(name, handle, seed);
    for (int phase = 0; phase < 2; phase++)
      for (int f = 1; f <= LIGHT_FLOWS; f++) light[phase].push_back(heavy[phase] + f);
  endfunction

  protected function void draw();
    int drawn[$];
    draw_distinct(2, 0, NUM_CLASS - 1, classes);
    draw_distinct(2, 0, 7, prios);
    draw_distinct(2, 0, tb.cfg.tiers - 1, tiers);
    tiers.sort();
    draw_distinct(2 * (LIGHT_FLOWS + 1), 100, 4000, drawn);
    for (int phase = 0; phase < 2; phase++) begin
      heavy[phase] = drawn[phase * (LIGHT_FLOWS + 1)];
      light[phase].delete();
      for (int f = 1; f <= LIGHT_FLOWS; f++) light[phase].push_back(drawn[phase * (LIGHT_FLOWS + 1) + f]);
    end
  endfunction

  // Start tag of X's probe packet by the rule, from V at 0
  protected function longint probe_start(int rounds);
    longint fprev, start;
    fprev = 0;
    for (int r = 0; r < rounds; r++) begin
      start = (fprev > AHEAD_LIMIT) ? AHEAD_LIMIT : fprev;
      fprev = start + SPAN;
    end
    return (fprev > AHEAD_LIMIT) ? AHEAD_LIMIT : fprev;
  endfunction

  protected task read_occupancy(int cls, output int cells);
    logic [31:0] data;
    tb.regs.read(CLASS_BASE + BLOCK_STRIDE * cls + CLS_OCC_CELLS, data);
    cells = data[13:0];
  endtask

  // Packets of the class that have started on the MAC port
  protected function int class_started(int cls);
    agt_sched_pkg::agt_sched_packet_t record_q[$];
    int                               count;
    env.record(record_q);
    count = 0;
    foreach (record_q[i]) if (record_q[i].cls == cls && record_q[i].first_beat >= 0) count++;
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // One round: a ranked head of X freed by a DISCARD flush, then popped empty
  // ---------------------------------------------------------------------------
  protected task flush_round(int phase, int round);
    agt_sched_pkg::agt_sched_packet_t packet;
    int                               cls, x, id, cells, waited;
    int                               ids[$];
    bit                               busy, done;
    longint                           release_at;
    cls = classes[phase];
    x   = heavy[phase];

    send(x, MTU_MAX, id);
    ids.push_back(id);
    wait_ids_arrived(ids);
    env.wait_cycles(LIST_SETTLE);
    tb.regs.agt_flush(.inst(1), .flow(x), .mode(DISCARD), .wait_done(0), .paused(1));

    // charge returned while the class is paused
    cells = -1;
    for (waited = 0; waited < FREE_TIMEOUT; waited += 32) begin
      read_occupancy(cls, cells);
      if (cells == 0) break;
      env.wait_cycles(32);
    end
    check(cells == 0, $sformatf("round %0d: flushed packet %0d of flow %0d freed while class %0d is paused (%0d cells after %0d cycles)",
                                round, id, x, cls, cells, waited));
    flush_status(busy, done);
    check(busy && !done, $sformatf("round %0d: flush of flow %0d waits for the pause to end", round, x));

    // the empty decision, then flush done
    release_at = env.now();
    pause(8'h00);
    tb.regs.flush_wait(x);
    flush_status(busy, done);
    check(!busy && done, $sformatf("round %0d: flush of flow %0d done after the pause", round, x));
    flushed_ids.push_back(id);
    flushed_lo.push_back(release_at);
    flushed_hi.push_back(env.now());

    pause(8'(1 << cls));
    env.wait_cycles(PAUSE_SETTLE);
    check(find(id, packet) && packet.first_beat < 0,
          $sformatf("round %0d: flushed packet %0d of flow %0d not sent", round, id, x));
    check(class_started(cls) == 0,
          $sformatf("round %0d: no packet of class %0d started, so V[%0d] stays 0", round, cls, cls));
  endtask

  // ---------------------------------------------------------------------------
  // One phase: the chain of flushed heads, then the probe
  // ---------------------------------------------------------------------------
  protected task run_phase(int phase, int rank, int rounds);
    agt_sched_pkg::agt_sched_packet_t packet, x_packet;
    int                               cls, x, id, x_id, late;
    int                               ids[$];
    bit                               left;
    longint                           start, tag;
    cls = classes[phase];
    x   = heavy[phase];

    configure_class(cls, prios[phase], rank, 0);
    configure_tier(cls, tiers[0], HEAVY_INV);
    configure_tier(cls, tiers[1], LIGHT_INV);
    configure_flow(x, cls, tiers[0]);
    foreach (light[phase][i]) configure_flow(light[phase][i], cls, tiers[1]);
    pause(8'(1 << cls));
    env.wait_cycles(PAUSE_SETTLE);

    for (int round = 0; round < rounds; round++) flush_round(phase, round);

    // Probe, with the class paused until every packet is listed
    send(x, MTU_MAX, x_id);
    ids.push_back(x_id);
    foreach (light[phase][i]) begin
      send(light[phase][i], LIGHT_LEN, id);
      ids.push_back(id);
    end
    wait_ids_arrived(ids);
    env.wait_cycles(PROBE_SETTLE);
    pause(8'h00);
    wait_ids_left(ids, LEAVE_TIMEOUT, left);
    check(left, $sformatf("class %0d: %0d of %0d probe packets sent", cls, count_left(ids), ids.size()));

    start = probe_start(rounds);
    tag   = (rank == agt_sched_pkg::RANK_FINISH_TAG) ? start + SPAN : start;
    late  = LIGHT_FLOWS;
    if (find(x_id, x_packet) && x_packet.first_beat >= 0) begin
      late = 0;
      for (int i = 1; i < ids.size(); i++)
        if (!find(ids[i], packet) || packet.first_beat < 0 || packet.first_beat > x_packet.first_beat) late++;
    end
    $display("[sched] %-28s %s class %0d: X (flow %0d) after %0d flushed heads takes tag %0d under the limit, the light flows %0d; %0d of %0d light packets left after X's",
             name, (rank == agt_sched_pkg::RANK_FINISH_TAG) ? "FINISH_TAG" : "START_TAG", cls, x, rounds, tag,
             (rank == agt_sched_pkg::RANK_FINISH_TAG) ? LIGHT_INV : 0, late, LIGHT_FLOWS);
    check(late == 0, $sformatf("class %0d: %0d of %0d light packets sent after X's packet, none allowed by the start tag limit",
                               cls, late, LIGHT_FLOWS));
  endtask

  // Arrivals, empty decisions and first beats in cycle order. A flushed
  // head arrives like any packet and leaves by its empty decision, taken
  // at the end of its window.
  protected function void replay_flushed(agt_sched_pkg::agt_sched_packet_t packets[$]);
    longint key_q[$];
    int     kind_q[$], index_q[$], sorted[$];
    bit     flushed[int];
    foreach (flushed_ids[k]) flushed[flushed_ids[k]] = 1;
    foreach (packets[i]) begin
      if (packets[i].first_beat < 0 && !flushed.exists(packets[i].id)) continue;
      key_q.push_back(4 * packets[i].arrival + 2);
      kind_q.push_back(0);
      index_q.push_back(i);
      if (packets[i].first_beat < 0) continue;
      key_q.push_back(4 * packets[i].first_beat);
      kind_q.push_back(1);
      index_q.push_back(i);
    end
    foreach (flushed_ids[k]) begin
      key_q.push_back(4 * flushed_hi[k] + 1);
      kind_q.push_back(2);
      index_q.push_back(k);
    end
    agt_sched_pkg::agt_sched_sort_index(key_q, sorted);
    foreach (sorted[n]) begin
      int index = index_q[sorted[n]];
      case (kind_q[sorted[n]])
        0:       model.arrive(packets[index]);
        1:       model.depart(packets[index].id, packets[index].first_beat);
        default: model.discard(flushed_ids[index], flushed_lo[index], flushed_hi[index]);
      endcase
    end
  endfunction

  virtual task run();
    agt_sched_pkg::agt_sched_packet_t record_q[$];

    if (seed != 1) draw();
    $display("[sched] %-28s FINISH_TAG class %0d (PRIO %0d) flows %0d and %0d to %0d, START_TAG class %0d (PRIO %0d) flows %0d and %0d to %0d, tiers %0d and %0d",
             name, classes[0], prios[0], heavy[0], light[0][0], light[0][LIGHT_FLOWS - 1], classes[1], prios[1],
             heavy[1], light[1][0], light[1][LIGHT_FLOWS - 1], tiers[0], tiers[1]);

    tb.regs.set_mtu(MTU_MAX);
    model.lead_max = ((agt_sched_pkg::BUDGET_BEATS + (MTU_MAX + 63) / 64) * 84 * 4 + 124) / 125 + 135;
    env.clear_record();

    run_phase(0, agt_sched_pkg::RANK_FINISH_TAG, FINISH_ROUNDS);
    run_phase(1, agt_sched_pkg::RANK_START_TAG, START_ROUNDS);
    wait_drained();

    env.record(record_q);
    replay_flushed(record_q);
    check(model.report(name), "tier rules with the start tag limit");
    release_class(classes[0]);
    release_class(classes[1]);
  endtask
endclass
