// =============================================================================
// agt_sched_cases.svh : scheduling corner cases at the top level
// =============================================================================

// -----------------------------------------------------------------------------
// Case base
// -----------------------------------------------------------------------------
virtual class agt_sched_case extends agt_sched_pkg::agt_sched_scenario;
  agt_env tb;

  function new(string name, agt_tb_sched_env handle, longint unsigned seed);
    super.new(name, handle, seed);
    tb = handle.tb;
  endfunction

  protected function bit find(int id, output agt_sched_pkg::agt_sched_packet_t packet);
    agt_sched_pkg::agt_sched_packet_t record_q[$];
    env.record(record_q);
    foreach (record_q[i])
      if (record_q[i].id == id) begin
        packet = record_q[i];
        return 1;
      end
    return 0;
  endfunction

  protected function int count_arrived(int ids[$]);
    agt_sched_pkg::agt_sched_packet_t packet;
    int                               count;
    count = 0;
    foreach (ids[i]) if (find(ids[i], packet) && packet.arrival >= 0) count++;
    return count;
  endfunction

  protected function int count_left(int ids[$]);
    agt_sched_pkg::agt_sched_packet_t packet;
    int                               count;
    count = 0;
    foreach (ids[i]) if (find(ids[i], packet) && packet.last_beat >= 0) count++;
    return count;
  endfunction

  protected task wait_ids_arrived(int ids[$], int timeout = 50000);
    for (int waited = 0; waited < timeout; waited += 16) begin
      if (count_arrived(ids) == ids.size()) return;
      env.wait_cycles(16);
    end
    check(0, $sformatf("%0d packets arrived within %0d cycles", ids.size(), timeout));
  endtask

  protected task wait_ids_left(int ids[$], int timeout, output bit left);
    left = 0;
    for (int waited = 0; waited < timeout; waited += 16) begin
      if (count_left(ids) == ids.size()) begin
        left = 1;
        return;
      end
      env.wait_cycles(16);
    end
  endtask

  protected task flush_status(output bit busy, output bit done);
    logic [31:0] status;
    tb.regs.read(REG_STATUS, status);
    busy = status[STATUS_FLUSH_BUSY];
    done = status[STATUS_FLUSH_DONE];
  endtask

  // Tops each flow up to depth packets queued and not yet sent
  protected task top_up(int flows[$], int length, int depth, ref int sent[int]);
    agt_sched_pkg::agt_sched_packet_t record_q[$];
    int                               left[int];
    int                               id;
    env.record(record_q);
    foreach (flows[i]) left[flows[i]] = 0;
    foreach (record_q[i]) if (record_q[i].last_beat >= 0 && left.exists(record_q[i].flow)) left[record_q[i].flow]++;
    foreach (flows[i]) begin
      if (!sent.exists(flows[i])) sent[flows[i]] = 0;
      while (sent[flows[i]] - left[flows[i]] < depth) begin
        send(flows[i], length, id);
        sent[flows[i]]++;
      end
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Case 1: empty pops after DISCARD flushes
// -----------------------------------------------------------------------------
// Four flows wait in one list of paused class 1 with a 9,216-byte packet
// each. One of them is flushed, which can only complete once the pause ends
// and the flow's list entry is popped with nothing left to send. In every
// other round the flushed flow gets a 64-byte packet as soon as the flush is
// done. If a pop charged the beat budget for a packet that never leaves, a
// few rounds spend the budget and the port stops. Class 1 is lossy because
// the scoreboard takes a discarded lossless packet for a lost one.
class agt_case_flush_budget extends agt_sched_case;
  int                                 rounds  = 20;
  int                                 waiting = 4;
  int                                 warmup  = 4000;
  int                                 measure = 20000;
  agt_sched_pkg::agt_sched_throughput meter;

  function new(string name, agt_tb_sched_env handle, longint unsigned seed = 1);
    super.new(name, handle, seed);
    meter = new();
  endfunction

  virtual task run();
    agt_sched_pkg::agt_sched_packet_t record_q[$];
    int                               flow_q[$];
    real                              weight_q[$];
    int                               sent_ids[$], all_ids[$];
    int                               id, flushed;
    bit                               busy, done, left;
    longint                           start;

    configure_class(1, 5, agt_sched_pkg::RANK_START_TAG, 0);
    configure_class(0, 2, agt_sched_pkg::RANK_START_TAG);
    configure_tier(1, 0, 64);
    configure_tier(0, 0, 64);
    for (int f = 0; f < waiting; f++) configure_flow(200 + f, 1, 0);
    for (int f = 0; f < 64; f++) begin
      configure_flow(400 + f, 0, 0);
      flow_q.push_back(400 + f);
      weight_q.push_back(1.0);
    end
    env.clear_record();

    // Flush rounds
    for (int round = 0; round < rounds; round++) begin
      flushed = 200 + round % waiting;
      sent_ids.delete();
      all_ids.delete();
      pause(8'h02);
      env.wait_cycles(32);
      for (int f = 0; f < waiting; f++) begin
        send(200 + f, 9216, id);
        all_ids.push_back(id);
        if (200 + f != flushed) sent_ids.push_back(id);
      end
      wait_ids_arrived(all_ids);
      env.wait_cycles(200);

      tb.regs.agt_flush(.inst(1), .flow(flushed), .mode(DISCARD), .wait_done(0), .paused(1));
      env.wait_cycles(400);
      flush_status(busy, done);
      check(busy && !done, $sformatf("round %0d: flush of flow %0d waits for the pause to end", round, flushed));
      pause(8'h00);
      tb.regs.flush_wait(flushed);
      if (round % 2 == 1) begin
        send(flushed, 64, id);
        sent_ids.push_back(id);
      end

      wait_ids_left(sent_ids, 20000, left);
      check(left, $sformatf("round %0d: %0d of %0d packets sent after the empty pop of flow %0d", round,
                            count_left(sent_ids), sent_ids.size(), flushed));
      if (!left) break;
    end

    // Backlogged 64-byte traffic at 1.2 times the line rate
    start = env.now();
    offer(flow_q, weight_q, 1.2 * agt_sched_pkg::LINE_BYTES, warmup + measure, 64);
    wait_drained();

    env.record(record_q);
    foreach (record_q[i])
      if (record_q[i].cls == 0 && record_q[i].last_beat >= 0) meter.add(record_q[i].length, record_q[i].last_beat);
    check(meter.report(name, start + warmup, start + warmup + measure), "line rate after the empty pops");
    replay(record_q);
    check(model.report(name), "tier rules");
    release_class(0);
    release_class(1);
  endtask
endclass

// -----------------------------------------------------------------------------
// Case 2: a flow given a new class after its flush
// -----------------------------------------------------------------------------
// Flow F of class 1 waits in its list while class 1 is paused and is
// DISCARD-flushed. Once the flush is done F moves to class 3, class 3 is
// paused and class 1 released, and F sends a class 3 packet. Flush done
// means that F has left the scheduler, so no stale class 1 entry may carry
// the packet past the pause of class 3. Each of four flows waits a different
// time between the flush and its new packets, none, a few cycles, tens of
// cycles and hundreds. Class 1 is lossy for the same scoreboard reason as in
// case 1.
//
// Seed 1 runs flows 300 to 303 with delays of 0, 16, 64 and 256 cycles, two
// flushed packets of 1,500 bytes, new packets of 64 and 1,500 bytes and class
// 3 paused for 3,000 cycles. Other seeds draw the flow ids, and with them the
// sources, the four delays and their order, the number and lengths of the
// flushed packets, the lengths of the new ones and the time class 3 stays
// paused. The first new packet of the flow without a delay is 64 bytes on
// every seed, so that its one beat is merged right after flush done and
// activates the flow there (Interface Specification, Sections 6.1 and 7.7).
class agt_case_flush_reassign extends agt_sched_case;
  int delays[$] = '{0, 16, 64, 256};
  int flows[$]  = '{300, 301, 302, 303};

  function new(string name, agt_tb_sched_env handle, longint unsigned seed = 1);
    super.new(name, handle, seed);
  endfunction

  virtual task run();
    agt_sched_pkg::agt_sched_packet_t record_q[$], packet;
    int                               old_ids[$], new_ids[$];
    int                               id, flow, held;
    bit                               busy, done, early, left;
    longint                           release_at;

    if (seed != 1) begin
      draw_distinct(4, 300, 999, flows);
      delays = '{0, rng.range(1, 32), rng.range(33, 128), rng.range(129, 400)};
      shuffle(delays);
    end

    configure_class(1, 1, agt_sched_pkg::RANK_START_TAG, 0);
    configure_class(3, 3, agt_sched_pkg::RANK_START_TAG);
    configure_tier(1, 0, 64);
    configure_tier(3, 0, 64);
    env.clear_record();

    foreach (delays[k]) begin
      flow = flows[k];
      held = seeded(3000, 2000, 4000);
      old_ids.delete();
      new_ids.delete();
      configure_flow(flow, 1, 0);
      pause(8'h02);
      env.wait_cycles(32);
      repeat (seeded(2, 1, 3)) begin
        send(flow, seeded(1500, 64, 9216), id);
        old_ids.push_back(id);
      end
      wait_ids_arrived(old_ids);
      env.wait_cycles(200);

      // The flush must stay busy while class 1 is paused
      tb.regs.agt_flush(.inst(1), .flow(flow), .mode(DISCARD), .wait_done(0), .paused(1));
      early = 0;
      for (int poll = 0; poll < 8 && !early; poll++) begin
        env.wait_cycles(250);
        flush_status(busy, done);
        early = !busy && done;
      end
      check(!early, $sformatf("flow %0d: DISCARD flush of a paused class done before the pause ended", flow));

      if (early) begin
        tb.regs.flush_wait(flow);
        configure_flow(flow, 3, 0);
        pause(8'h08);
      end else begin
        pause(8'h08);
        tb.regs.flush_wait(flow);
        configure_flow(flow, 3, 0);
      end
      $display("[sched] %-28s flow %0d: %0d packets flushed, new packets %0d cycles after the flush, class 3 held %0d cycles",
               name, flow, old_ids.size(), delays[k], held);
      env.wait_cycles(delays[k]);
      send(flow, (delays[k] == 0) ? 64 : seeded(64, 64, 1518), id);
      new_ids.push_back(id);
      send(flow, seeded(1500, 64, 1518), id);
      new_ids.push_back(id);
      env.wait_cycles(held);
      release_at = env.now();
      pause(8'h00);

      wait_ids_left(new_ids, 20000, left);
      check(left, $sformatf("flow %0d: class 3 packets sent once class 3 is released", flow));
      foreach (new_ids[i])
        if (find(new_ids[i], packet))
          check(packet.first_beat < 0 || packet.first_beat > release_at,
                $sformatf("flow %0d: class 3 packet %0d started at cycle %0d while class 3 was paused (release at %0d)",
                          flow, new_ids[i], packet.first_beat, release_at));
      foreach (old_ids[i])
        if (find(old_ids[i], packet))
          check(packet.first_beat < 0, $sformatf("flow %0d: flushed packet %0d was sent", flow, old_ids[i]));
    end

    wait_drained();
    env.record(record_q);
    replay(record_q);
    check(model.report(name), "tier rules");
    release_class(1);
    release_class(3);
  endtask
endclass

// -----------------------------------------------------------------------------
// Case 3: virtual time never moves backwards
// -----------------------------------------------------------------------------
// Class 0 ranks by start tag. Tier 0 (T) has inverse weight 4,096 and tiers
// 1 (U) and 2 (R) have 16, all with packets of one length L, so a packet moves
// a T flow by 256 packets of a U or R flow. U1 and U2 in U and R1 and R2 in R
// are backlogged first, so that each list keeps a flow while the other is
// between its decision and its continuation. X then sends two packets from
// V0, the V at its activation. X's second packet waits at V0 + 256 x 16 x L
// while the four light flows send 255 or 256 packets each, and Y, which
// activates in T behind X after X's first packet, carries a start tag close
// to V0. Y is sent right after X, and its stale tag must leave V where X
// put it. W1 and W2 then activate in U, once U1 and U2 stop, and start at V,
// sharing the line with R1 and R2 rather than running ahead from V0.
//
// Seed 1 runs X, Y, U1, U2, R1, R2, W1 and W2 as flows 500 to 507, 1,500-byte
// packets and a warm-up of 4,000 cycles. Other seeds draw the flow ids, the
// length (1,400 to 1,518 bytes, so that the lead holds one decided packet as
// at 1,500) and the warm-up. W1 and W2 are kept off the sources of R1 and R2,
// because their 128 packets would otherwise queue ahead of the top-ups of R1
// and R2 and empty list R. U1 and U2 share the sources of W1 and W2, as on
// seed 1. A draw that put U1, U2 and R1 on one source gave 1,018 light
// packets between X's two packets, with every decision within the rule check.
class agt_case_virtual_time extends agt_sched_case;
  int length     = 1500;
  int depth      = 8;
  int warmup     = 4000;
  int late_count = 64;
  int run_limit  = 4;

  int x  = 500;
  int y  = 501;
  int u1 = 502;
  int u2 = 503;
  int r1 = 504;
  int r2 = 505;
  int w1 = 506;
  int w2 = 507;

  function new(string name, agt_tb_sched_env handle, longint unsigned seed = 1);
    super.new(name, handle, seed);
  endfunction

  // Flow ids: R1, R2, W1 and W2 each on their own source, U1 and U2 with W1 and W2
  protected function void draw_flows();
    int sources[$], slots[$];
    sources = '{0, 1, 2, 3};
    shuffle(sources);
    draw_distinct(8, 100, 240, slots);
    r1 = 4 * slots[0] + sources[0];
    r2 = 4 * slots[1] + sources[1];
    w1 = 4 * slots[2] + sources[2];
    w2 = 4 * slots[3] + sources[3];
    u1 = 4 * slots[4] + sources[2];
    u2 = 4 * slots[5] + sources[3];
    x  = 4 * slots[6] + rng.range(0, 3);
    y  = 4 * slots[7] + rng.range(0, 3);
  endfunction

  virtual task run();
    agt_sched_pkg::agt_sched_packet_t record_q[$], sent_q[$], packet;
    int                               sent[int], x_ids[$], late_ids[$], topped[$];
    int                               id, x1_id, x2_id, y_id, ahead, between, run, longest;
    int                               x1_place, x2_place, y_place;
    bit                               left;

    if (seed != 1) draw_flows();
    length = seeded(length, 1400, 1518);
    warmup = seeded(warmup, 3000, 5000);
    $display("[sched] %-28s X %0d, Y %0d, U1 %0d, U2 %0d, R1 %0d, R2 %0d, W1 %0d, W2 %0d, %0d bytes, warm-up %0d cycles",
             name, x, y, u1, u2, r1, r2, w1, w2, length, warmup);

    configure_class(0, 4, agt_sched_pkg::RANK_START_TAG);
    configure_tier(0, 0, 4096);
    configure_tier(0, 1, 16);
    configure_tier(0, 2, 16);
    configure_flow(x, 0, 0);
    configure_flow(y, 0, 0);
    configure_flow(u1, 0, 1);
    configure_flow(u2, 0, 1);
    configure_flow(w1, 0, 1);
    configure_flow(w2, 0, 1);
    configure_flow(r1, 0, 2);
    configure_flow(r2, 0, 2);
    env.clear_record();

    // Light flows backlogged until the beat budget is full
    topped = '{u1, u2, r1, r2};
    for (int waited = 0; waited < warmup; waited += 64) begin
      top_up(topped, length, depth, sent);
      env.wait_cycles(64);
    end

    // X activates at V0 with two packets
    send(x, length, x1_id);
    send(x, length, x2_id);
    x_ids = '{x1_id};
    for (int waited = 0; waited < 20000; waited += 64) begin
      if (count_left(x_ids) == 1) break;
      top_up(topped, length, depth, sent);
      env.wait_cycles(64);
    end
    check(count_left(x_ids) == 1, "X's first packet sent");

    // Y joins T behind X, and the light flows stay backlogged until Y leaves
    send(y, length, y_id);
    for (int waited = 0; waited < 200000; waited += 64) begin
      if (find(y_id, packet) && packet.first_beat >= 0) break;
      top_up(topped, length, depth, sent);
      env.wait_cycles(64);
    end

    // W1 and W2 join U behind what U1 and U2 have left
    for (int p = 0; p < late_count; p++) begin
      send(w1, length, id);
      late_ids.push_back(id);
      send(w2, length, id);
      late_ids.push_back(id);
    end
    topped = '{r1, r2};
    for (int waited = 0; waited < 200000; waited += 64) begin
      if (count_left(late_ids) == late_ids.size()) break;
      top_up(topped, length, depth, sent);
      env.wait_cycles(64);
    end
    wait_drained();

    env.record(record_q);
    departures(record_q, sent_q);
    check(count_left(late_ids) == late_ids.size(),
          $sformatf("%0d of %0d packets of W1 and W2 sent", count_left(late_ids), late_ids.size()));

    // X's second packet waits for 255 or 256 packets of each light flow
    x1_place = -1;
    x2_place = -1;
    y_place  = -1;
    foreach (sent_q[i]) begin
      if (sent_q[i].id == x1_id) x1_place = i;
      if (sent_q[i].id == x2_id) x2_place = i;
      if (sent_q[i].id == y_id) y_place = i;
    end
    ahead = 0;
    if (x1_place >= 0 && x2_place > x1_place)
      for (int i = x1_place + 1; i < x2_place; i++)
        if (sent_q[i].flow inside {u1, u2, r1, r2}) ahead++;
    $display("[sched] %-28s %0d light packets between X's two packets, 1,020 to 1,024 expected", name, ahead);
    check(x2_place > x1_place && ahead >= 1020 && ahead <= 1024,
          $sformatf("X's second packet sent once V reaches its tag (%0d light packets between, 1,020 to 1,024 allowed)",
                    ahead));
    between = y_place - x2_place - 1;
    check(x2_place >= 0 && y_place > x2_place && between == 0,
          $sformatf("Y follows X (%0d packets between them)", between));

    // W1 and W2 share the line with R1 and R2
    run     = 0;
    longest = 0;
    foreach (sent_q[i]) begin
      run = (sent_q[i].flow inside {w1, w2}) ? run + 1 : 0;
      if (run > longest) longest = run;
    end
    $display("[sched] %-28s longest run of W1 and W2 %0d packets, %0d allowed", name, longest, run_limit);
    check(longest <= run_limit, $sformatf("W1 and W2 send %0d packets in a row while R1 and R2 wait", longest));

    replay(record_q);
    check(model.report(name), "tier rules");
    release_class(0);
  endtask
endclass

// -----------------------------------------------------------------------------
// Case 4: minimum rate against a higher priority
// -----------------------------------------------------------------------------
// H (class 2, PRIO 6) and M (class 1, PRIO 2, minimum 50 Gb/s) are both
// backlogged with 64-byte packets. M must get its minimum over the window,
// less the bucket burst, one frame and the decided work that has not reached
// the MAC by the window end (the lead and two more 64-byte frames).
//
// The rule check cannot judge a choice on rank while a class may be under a
// minimum rate, because the under-minimum class goes first. A second phase
// therefore clears M's minimum and offers 90% of the line to 24 flows of H
// in tiers 1 to 3 (inverse weights 64, 128 and 256) and 10% to M. Tier 3
// stays backlogged after the first few hundred cycles, so M must not start
// from settle cycles on, and the rule check judges every choice of the phase
// on priority and rank. Eight flows a tier keep each list listed through the
// continuation delay of its flows. The run fails when fewer than judged_min
// choices were judged.
class agt_case_min_rate extends agt_sched_case;
  int  warmup      = 4000;
  int  measure     = 40000;
  int  preload     = 200;
  int  min_rate    = 64000;
  int  strict      = 30000;
  int  settle      = 2000;
  int  judged_min  = 10000;

  function new(string name, agt_tb_sched_env handle, longint unsigned seed = 1);
    super.new(name, handle, seed);
  endfunction

  virtual task run();
    agt_sched_pkg::agt_sched_packet_t record_q[$];
    int                               flow_q[$], load_ids[$], strict_q[$];
    real                              weight_q[$], strict_weight_q[$];
    int                               id, m_strict, h_strict;
    longint                           start, from, till, m_bytes, h_bytes, allowed;
    real                              rate_bytes, share;

    configure_class(2, 6, agt_sched_pkg::RANK_START_TAG);
    configure_class(1, 2, agt_sched_pkg::RANK_START_TAG, 1, 0, min_rate);
    configure_tier(2, 0, 64);
    configure_tier(1, 0, 64);
    for (int f = 0; f < 8; f++) begin
      configure_flow(600 + f, 2, 0);
      configure_flow(610 + f, 1, 0);
      flow_q.push_back(600 + f);
      flow_q.push_back(610 + f);
      weight_q.push_back(1.0);
      weight_q.push_back(1.0);
    end
    env.clear_record();

    // Both backlogged from the release on, each offered 60% of the line
    pause(8'h06);
    for (int p = 0; p < preload; p++) begin
      send(600 + p % 8, 64, id);
      load_ids.push_back(id);
      send(610 + p % 8, 64, id);
      load_ids.push_back(id);
    end
    wait_ids_arrived(load_ids);
    pause(8'h00);
    start = env.now();
    offer(flow_q, weight_q, 1.2 * agt_sched_pkg::LINE_BYTES, warmup + measure, 64);
    wait_drained();

    env.record(record_q);
    from    = start + warmup;
    till    = from + measure;
    m_bytes = 0;
    h_bytes = 0;
    foreach (record_q[i])
      if (record_q[i].last_beat > from && record_q[i].last_beat <= till) begin
        if (record_q[i].cls == 1) m_bytes += record_q[i].length + agt_sched_pkg::FRAME_OVERHEAD;
        else h_bytes += record_q[i].length + agt_sched_pkg::FRAME_OVERHEAD;
      end
    rate_bytes = real'(min_rate) / 4096.0 * real'(measure);
    allowed    = agt_tb_sched_env::MIN_BURST_BYTES + 84 + (agt_sched_pkg::BUDGET_BEATS + 2) * 84;
    share      = real'(m_bytes) / (agt_sched_pkg::LINE_BYTES * real'(measure));
    $display("[sched] %-28s M %0d bytes (%0.2f%% of the line, %0.2f Gb/s), H %0d bytes, minimum %0.0f less %0d allowed: %s",
             name, m_bytes, 100.0 * share, real'(m_bytes) * 3.2 / real'(measure), h_bytes, rate_bytes, allowed,
             agt_sched_pkg::agt_sched_verdict(real'(m_bytes) >= rate_bytes - real'(allowed)));
    check(real'(m_bytes) >= rate_bytes - real'(allowed), "class 1 gets its minimum rate");
    check(h_bytes > 0, "class 2 is served beside the minimum");

    // Second phase: no minimum, H over three tiers at 90% and M at 10%
    configure_class(1, 2, agt_sched_pkg::RANK_START_TAG);
    for (int t = 1; t <= 3; t++) begin
      configure_tier(2, t, 64 << (t - 1));
      for (int m = 0; m < 8; m++) begin
        configure_flow(612 + 8 * t + m, 2, t);
        strict_q.push_back(612 + 8 * t + m);
        strict_weight_q.push_back(0.0375);
      end
    end
    for (int f = 0; f < 8; f++) begin
      strict_q.push_back(610 + f);
      strict_weight_q.push_back(0.0125);
    end
    start = env.now();
    offer(strict_q, strict_weight_q, agt_sched_pkg::LINE_BYTES, strict, 64);
    wait_drained();

    // Nothing of M starts while H is backlogged
    env.record(record_q);
    from     = start + settle;
    till     = start + strict;
    m_strict = 0;
    h_strict = 0;
    foreach (record_q[i])
      if (record_q[i].first_beat > from && record_q[i].first_beat <= till) begin
        if (record_q[i].cls == 1) m_strict++;
        else h_strict++;
      end
    $display("[sched] %-28s without the minimum, cycles %0d to %0d: %0d packets of H, %0d of M", name, from, till,
             h_strict, m_strict);
    check(h_strict > 0 && m_strict == 0, $sformatf("class 1 waits while class 2 is backlogged (%0d packets sent)",
                                                   m_strict));

    replay(record_q);
    check(model.report(name), "tier rules");
    $display("[sched] %-28s %0d of %0d decisions judged on rank, at least %0d required", name, model.judged,
             model.decisions, judged_min);
    check(model.judged >= judged_min, $sformatf("%0d decisions judged on rank, at least %0d required", model.judged,
                                                judged_min));
    release_class(1);
    release_class(2);
  endtask
endclass
