// =============================================================================
// agt_tests_ras.svh : flush mid-dequeue and memory error tests
// =============================================================================

// -----------------------------------------------------------------------------
// Common steps of the flush and memory error tests
// -----------------------------------------------------------------------------
class agt_test_ras extends agt_test;
  localparam int HOLD_CYCLES   = 1 << 30;
  localparam int JUMBO         = 9216;

  function new(agt_env env);
    super.new(env);
  endfunction

  // Seed 1 runs the hand-written stimulus of a directed test, so it takes the
  // written value and draws nothing. Any other seed draws from lo to hi.
  function int seeded(int written, int lo, int hi);
    return (env.seed == 1) ? written : env.rng.range(lo, hi);
  endfunction

  // Waits until the MAC has taken `beats` beats of packet p
  task wait_on_mac(agt_pkt p, int beats, int timeout = 400000);
    longint start = env.sys.cycle;
    forever begin
      @(posedge env.sys.clk);
      if (env.mac.data_q.size() >= beats && env.mac.data_q[0][31:0] == p.uid) break;
      if (p.fate != FATE_PENDING || env.sys.cycle - start > timeout) begin
        tb_abort($sformatf("stimulus: %s never held on the MAC port after %0d beats", p.image(), beats));
        return;
      end
    end
  endtask

  // The same, and the MAC then holds TREADY low
  task hold_on_mac(agt_pkt p, int beats);
    wait_on_mac(p, beats);
    env.mac.stall = HOLD_CYCLES;
  endtask

  function void release_mac();
    env.mac.stall = 0;
  endfunction

  // Beats that the MAC took of the frame it is receiving
  function int beats_on_mac();
    return env.mac.data_q.size();
  endfunction

  // FLUSH_DONE is set in STATUS and IRQ_STATUS, o_irq follows, W1C clears it
  task check_flush_irq(string what);
    env.regs.check_reg(REG_STATUS, 'hC, 'h8, {"STATUS after ", what});
    env.regs.check_reg(REG_IRQ_STATUS, 'h4, 'h4, {"IRQ_STATUS.FLUSH_DONE after ", what});
    tb_check(env.apb_vif.irq === 1'b1, {"o_irq low with FLUSH_DONE pending after ", what});
    env.regs.write(REG_IRQ_STATUS, 'h4);
    env.wait_cycles(2);
    tb_check(env.apb_vif.irq === 1'b0, {"o_irq high after FLUSH_DONE was cleared, ", what});
  endtask

  // Packets of a DISCARD flush: the packet on the wire is sent, and the work
  // sent after it, less its two largest packets, fits in the lead. With
  // held set no decision could follow the flush, so those sent must also be
  // a head of the queue.
  function void check_discard(agt_pkt queued [$], int on_wire, string what, bit held = 1);
    int  beats   = 0;
    int  largest = 0;
    int  next    = 0;
    bit  gap     = 0;
    int  sent    = 0;
    int  lead    = agt_mac_model::pause_lead_beats();
    foreach (queued[i]) begin
      if (queued[i].fate == FATE_SENT) begin
        sent++;
        if (gap && held) tb_error($sformatf("%s: %s sent after an earlier packet of its flow was discarded",
                                    what, queued[i].image()));
        if (i > on_wire) begin
          int b = beats_of(queued[i].len);
          beats += b;
          if (b > largest) begin
            next    = largest;
            largest = b;
          end else if (b > next) next = b;
        end
      end else
        gap = 1;
    end
    tb_info($sformatf("%s: %0d of %0d queued packets sent, %0d beats after the one on the wire",
                      what, sent, queued.size(), beats));
    tb_check(beats - largest - next <= lead,
             $sformatf("%s: %0d beats sent after the packet on the wire, less %0d and %0d, exceed the %0d-beat lead",
                       what, beats, largest, next, lead));
    if (on_wire >= 0)
      tb_check(queued[on_wire].fate == FATE_SENT,
               $sformatf("%s: packet on the MAC port when the flush came was not sent: %s", what,
                         queued[on_wire].image()));
  endfunction

  function void check_all_sent(agt_pkt queued [$], string what);
    foreach (queued[i])
      tb_check(queued[i].fate == FATE_SENT, $sformatf("%s: DRAIN did not send %s", what, queued[i].image()));
  endfunction
endclass

// -----------------------------------------------------------------------------
// flush_on_mac: DRAIN and DISCARD while the flow's head packet is on the MAC
// -----------------------------------------------------------------------------
// The MAC holds TREADY low in the middle of the head packet, so the decided
// work is fixed before the flush and no decision can follow it until the MAC
// takes beats again. Live rounds then flush at random points of a head
// packet with the MAC running.
class agt_test_flush_on_mac extends agt_test_ras;
  localparam int FLOW = 300;

  function new(agt_env env);
    super.new(env);
  endfunction

  task held_round(agt_flush_e mode);
    agt_pkt queued [$];
    int     beats;
    string  what = $sformatf("%s with the head on the held MAC", mode.name());

    for (int i = 0; i < 8; i++) queued.push_back(env.send(0, FLOW, 0, (i == 0) ? JUMBO : 1518 * (1 + i % 3), 0));
    hold_on_mac(queued[0], 40);
    env.wait_cycles(600);
    beats = beats_on_mac();
    tb_check(beats >= 40 && env.mac.data_q[0][31:0] == queued[0].uid,
             $sformatf("stimulus: %s, %0d beats of the head on the MAC", what, beats));
    env.regs.agt_flush(.inst(1), .flow(FLOW), .mode(mode), .wait_done(0));
    env.wait_cycles(1000);
    tb_check(beats_on_mac() == beats, $sformatf("stimulus: %s, MAC took beats while held", what));
    release_mac();
    env.regs.flush_wait(FLOW);
    check_flush_irq(what);
    env.drain(3000);
    if (mode == DISCARD) check_discard(queued, 0, what);
    else check_all_sent(queued, what);
    env.check_empty();
  endtask

  // Flush at a random point of a jumbo head packet, the MAC at line rate with
  // random backpressure and other flows running. The rest of the flow is in
  // the buffer before the flush, so that none of it meets the flushing check.
  task live_round(agt_flush_e mode, int others [$]);
    agt_pkt queued [$];
    string  what = $sformatf("%s with the head on the running MAC", mode.name());

    for (int i = 0; i < 6; i++) queued.push_back(env.send(1, FLOW, 0, (i == 0) ? JUMBO : env.rng.range(64, 600), 0));
    env.random_traffic(60, others, 'b1100, LEN_MIXED, 0);
    wait_on_mac(queued[0], 1);
    foreach (queued[i]) wait_accepted(queued[i]);
    env.wait_cycles(env.rng.range(0, 40));
    tb_check(queued[0].fate == FATE_PENDING && beats_on_mac() > 0 && env.mac.data_q[0][31:0] == queued[0].uid,
             $sformatf("stimulus: %s, head packet left the MAC port before the flush", what));
    env.regs.agt_flush(.inst(1), .flow(FLOW), .mode(mode), .wait_done(1));
    check_flush_irq(what);
    env.drain(3000);
    if (mode == DISCARD) check_discard(queued, 0, what, 0);
    else check_all_sent(queued, what);
    env.check_empty();
  endtask

  task body();
    int     others [$];
    agt_pkt after [$];
    env.power_on();
    env.sb.no_drop       = 1;
    env.sb.prove_no_drop = 1;
    env.regs.agt_class(.inst(1), .cls(0), .prio(1), .rank(START_TAG), .min_cells(1024));
    env.regs.agt_class(.inst(1), .cls(1), .prio(3), .rank(FINISH_TAG), .min_cells(1024));
    env.regs.agt_flow(.inst(1), .flow(FLOW), .cls(0), .tier(1));
    for (int f = 0; f < 6; f++) begin
      env.regs.agt_flow(.inst(1), .flow(310 + f), .cls(f % 2), .tier(f % 3));
      others.push_back(310 + f);
    end
    env.regs.write(REG_IRQ_ENABLE, 'h4);

    held_round(DRAIN);
    held_round(DISCARD);
    env.mac.backpressure_pct = 20;
    for (int round = 0; round < 8; round++) live_round((round % 2) ? DISCARD : DRAIN, others);

    // The flow takes traffic again
    for (int i = 0; i < 4; i++) after.push_back(env.send(i, FLOW, 0, 100 + 300 * i, 0));
    foreach (after[i]) wait_sent(after[i]);
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// flush_in_fetch: a flush while the flow's head packet is decided but not sent
// -----------------------------------------------------------------------------
// A long packet of a higher class is held on the MAC 2 to 8 beats before its
// end. Those beats leave the lead open for one more decision, which goes to
// the flow's head packet of 20 beats or more, and the lead is then spent, so
// the head waits in the egress fetch with the rest of its flow queued behind
// it when the flush comes. Seed 1 runs flow 400 in tier 2 on source 0 behind
// flow 401 in tier 0 on source 2, a 9,216-byte packet held 4 beats before its
// end and a queue of 9,216 down to 8,896 bytes in steps of 64. Other seeds
// draw the two flows, their tiers and sources, the beats left on the MAC and
// every length.
class agt_test_flush_in_fetch extends agt_test_ras;
  int flow;
  int ahead_flow;

  function new(agt_env env);
    super.new(env);
  endfunction

  task round(agt_flush_e mode);
    agt_pkt ahead;
    agt_pkt queued [$];
    int     ahead_len = seeded(JUMBO, 2048, JUMBO);
    int     left      = seeded(4, 2, 8);
    int     source    = seeded(0, 0, NUM_SRC - 1);
    string  what      = $sformatf("%s with the head in the egress fetch", mode.name());

    ahead = env.send(seeded(2, 0, NUM_SRC - 1), ahead_flow, 1, ahead_len, 0);
    hold_on_mac(ahead, beats_of(ahead_len) - left);
    queued.push_back(env.send(source, flow, 0, seeded(JUMBO, 1280, JUMBO), 0));
    for (int i = 1; i < 6; i++) queued.push_back(env.send(source, flow, 0, seeded(JUMBO - 64 * i, 64, JUMBO), 0));
    foreach (queued[i]) wait_accepted(queued[i]);
    env.wait_cycles(600);
    tb_check(beats_on_mac() == beats_of(ahead_len) - left,
             $sformatf("stimulus: %s, MAC took beats while held", what));
    env.regs.agt_flush(.inst(1), .flow(flow), .mode(mode), .wait_done(0));
    env.wait_cycles(1000);
    release_mac();
    env.regs.flush_wait(flow);
    check_flush_irq(what);
    env.drain(3000);

    tb_check(ahead.fate == FATE_SENT, $sformatf("%s: packet held on the MAC not sent: %s", what, ahead.image()));
    tb_check(queued[0].fate == FATE_SENT,
             $sformatf("%s: head packet decided while the MAC was held was not sent: %s", what, queued[0].image()));
    if (queued[0].fate == FATE_SENT)
      tb_info($sformatf("%s: %0d beats left on the MAC, head packet of %0d bytes started %0d cycles after the held packet ended",
                        what, left, queued[0].len, queued[0].t_out_first - ahead.t_out_last));
    if (mode == DISCARD) check_discard(queued, -1, what);
    else check_all_sent(queued, what);
    env.check_empty();
  endtask

  task body();
    agt_pkt after [$];
    env.power_on();
    env.sb.no_drop       = 1;
    env.sb.prove_no_drop = 1;
    flow       = seeded(400, 1, env.cfg.flows - 1);
    ahead_flow = (flow + seeded(1, 1, env.cfg.flows - 1)) % env.cfg.flows;
    env.regs.agt_class(.inst(1), .cls(0), .prio(1), .rank(START_TAG), .min_cells(1024));
    env.regs.agt_class(.inst(1), .cls(1), .prio(6), .rank(START_TAG), .min_cells(1024));
    env.regs.agt_flow(.inst(1), .flow(flow), .cls(0), .tier(seeded(2, 0, env.cfg.tiers - 1)));
    env.regs.agt_flow(.inst(1), .flow(ahead_flow), .cls(1), .tier(seeded(0, 0, env.cfg.tiers - 1)));
    env.regs.write(REG_IRQ_ENABLE, 'h4);
    tb_info($sformatf("flow %0d, flow %0d of class 1 ahead of it", flow, ahead_flow));

    round(DISCARD);
    round(DRAIN);
    round(DISCARD);

    for (int i = 0; i < 4; i++) after.push_back(env.send(i, flow, 0, 64 + 500 * i, 0));
    foreach (after[i]) wait_sent(after[i]);
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// pause_budget: the chosen work at its largest when a pause rises
// -----------------------------------------------------------------------------
// The MAC is held 2 to 8 beats before the end of a long head packet while a
// backlog of the flow waits, so the scheduler chooses ahead until the lead is
// spent. The class is then paused and the MAC released. Everything sent after
// the head, less its two largest packets, must fit in the lead. One-beat
// packets fill the lead beat for beat, jumbo packets test the packets allowed
// beyond it, and a third round uses a mid-size length. Seed 1 runs flow 700
// in tier 0 on source 0, a 9,216-byte head held 4 beats before its end, the
// rounds of 64, 9,216 and 1,518 bytes in that order with backlogs of 300, 20
// and 60, and waits of 600 cycles before the pause and 200 after it. Other
// seeds draw the flow, its tier, the source and head length of each round,
// the beats left on the MAC, the backlogs, the mid-size length (65 to 4,096
// bytes), the order of the rounds and the waits around the pause.
class agt_test_pause_budget extends agt_test_ras;
  int flow;

  function new(agt_env env);
    super.new(env);
  endfunction

  task round(int len, int backlog);
    agt_pkt head;
    agt_pkt queued [$];
    longint paused_at;
    int     beats    = 0;
    int     largest  = 0;
    int     next     = 0;
    int     lead     = agt_mac_model::pause_lead_beats();
    int     source   = seeded(0, 0, NUM_SRC - 1);
    int     head_len = seeded(JUMBO, 2048, JUMBO);
    int     left     = seeded(4, 2, 8);
    string  what     = $sformatf("pause with %0d-byte packets chosen", len);

    head = env.send(source, flow, 0, head_len, 0);
    for (int i = 0; i < backlog; i++) queued.push_back(env.send(source, flow, 0, len, 0));
    hold_on_mac(head, beats_of(head_len) - left);
    foreach (queued[i]) wait_accepted(queued[i]);
    env.wait_cycles(seeded(600, 300, 1000));
    tb_check(beats_on_mac() < beats_of(head_len) && env.mac.data_q[0][31:0] == head.uid,
             $sformatf("stimulus: %s, head packet left the MAC port while held", what));

    env.mac.set_pause(8'h01);
    paused_at = env.sys.cycle;
    env.wait_cycles(seeded(200, 50, 400));
    release_mac();
    env.wait_cycles(20000);

    foreach (queued[i])
      if (queued[i].t_out_first > paused_at) begin
        int b = beats_of(queued[i].len);
        beats += b;
        if (b > largest) begin
          next    = largest;
          largest = b;
        end else if (b > next) next = b;
      end
    tb_info($sformatf("%s: %0d beats sent after the pause behind a %0d-byte head held %0d beats before its end, largest packets %0d and %0d, lead %0d",
                      what, beats, head_len, left, largest, next, lead));
    tb_check(head.fate == FATE_SENT, $sformatf("%s: head packet on the MAC port not sent: %s", what, head.image()));
    tb_check(beats - largest - next <= lead,
             $sformatf("%s: %0d beats sent after the pause, less %0d and %0d, exceed the %0d-beat lead", what,
                       beats, largest, next, lead));
    tb_check(beats > 0, $sformatf("stimulus: %s, no work was chosen ahead of the pause", what));

    env.mac.set_pause(8'h00);
    foreach (queued[i]) wait_sent(queued[i]);
    env.drain(3000);
    env.check_empty();
  endtask

  task body();
    int lengths [3];
    int backlogs [3];
    int order [$] = '{0, 1, 2};
    env.power_on();
    env.sb.no_drop       = 1;
    env.sb.prove_no_drop = 1;
    flow = seeded(700, 0, env.cfg.flows - 1);
    env.regs.agt_class(.inst(1), .cls(0), .prio(1), .rank(START_TAG), .min_cells(env.cfg.cells / 2));
    env.regs.agt_flow(.inst(1), .flow(flow), .cls(0), .tier(seeded(0, 0, env.cfg.tiers - 1)));
    lengths  = '{64, JUMBO, seeded(1518, 65, 4096)};
    backlogs = '{seeded(300, 100, 300), seeded(20, 8, 20), seeded(60, 30, 60)};
    if (env.seed != 1)
      for (int i = 2; i > 0; i--) begin
        int other = env.rng.range(0, i);
        int value = order[i];
        order[i]     = order[other];
        order[other] = value;
      end
    tb_info($sformatf("flow %0d, rounds of %0d, %0d and %0d bytes", flow, lengths[order[0]], lengths[order[1]],
                      lengths[order[2]]));
    foreach (order[i]) round(lengths[order[i]], backlogs[order[i]]);
    tb_check(env.mac.pause_violations == 0, "pause bound exceeded");
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// Memory error tests: common steps
// -----------------------------------------------------------------------------
// Classes 0 and 1 carry the background flows, class 2 the paced flows. The
// trigger flows of class 0 share tier 5 (tier 3 at the reduced size), which
// no other flow uses. Reserves scale with CELLS.
class agt_test_ecc extends agt_test_ras;
  localparam int TRIGGER     = 600;
  localparam int TRIGGER_TWO = 601;
  localparam int PACED       = 610;
  localparam int NUM_PACED   = 8;
  localparam int NEVER       = 32'h7FFF_FFFF;

  int       mem;
  bit       fatal;
  int       bit1;
  int       bit2;
  int       flows [$];
  longint   fatal_seen;

  // Capture address the trigger makes known: exactly, one of a set, or any
  // address below the limit
  int       want_addr [$];
  int       addr_limit;

  function new(agt_env env, int mem, bit fatal);
    super.new(env);
    this.mem   = mem;
    this.fatal = fatal;
  endfunction

  // Tiers of the trigger flows and of the background flows
  function int trigger_tier();
    return (env.cfg.tiers > 5) ? 5 : env.cfg.tiers - 1;
  endfunction

  function int background_tier(int index);
    return index % ((env.cfg.tiers > 5) ? 4 : env.cfg.tiers - 1);
  endfunction

  task setup();
    env.power_on();
    env.sb.no_drop       = 1;
    env.sb.prove_no_drop = 1;
    env.regs.agt_class(.inst(1), .cls(0), .prio(1), .rank(START_TAG), .min_cells(env.cfg.cells / 4));
    env.regs.agt_class(.inst(1), .cls(1), .prio(2), .rank(FINISH_TAG), .min_cells(env.cfg.cells / 4));
    env.regs.agt_class(.inst(1), .cls(2), .prio(4), .rank(PACING), .min_cells(env.cfg.cells / 16));
    for (int f = 0; f < 16; f++) begin
      env.regs.agt_flow(.inst(1), .flow(500 + f), .cls(f % 2), .tier(background_tier(f)));
      flows.push_back(500 + f);
    end
    env.regs.agt_flow(.inst(1), .flow(TRIGGER), .cls(0), .tier(trigger_tier()));
    env.regs.agt_flow(.inst(1), .flow(TRIGGER_TWO), .cls(0), .tier(trigger_tier()));
    for (int f = 0; f < NUM_PACED; f++)
      env.regs.agt_flow(.inst(1), .flow(PACED + f), .cls(2), .tier(0), .pace_mbps(100.0));
    for (int s = 0; s < NUM_SRC; s++) env.src[s].load_pct = 10;
    env.regs.write(REG_IRQ_ENABLE, (1 << IRQ_ECC_CORR) | (1 << IRQ_ECC_FATAL));

    // Warm-up, so that the free list has turned over part of the way
    env.random_traffic(200, flows, 'hF, LEN_MIXED, 0);
    env.drain(3000);
    check_clean("before the injection");
  endtask

  // No error counted or captured beyond `corrected` and no interrupt
  task check_clean(string when, int corrected = 0);
    agt_ecc_capture_t capture;
    env.regs.check_reg(REG_ECC_CORR_COUNT, '1, corrected, {"ECC_CORR_COUNT ", when});
    env.regs.check_reg(REG_ECC_FATAL_COUNT, '1, 0, {"ECC_FATAL_COUNT ", when});
    env.regs.ecc_capture_read(0, capture);
    tb_check(!capture.valid, {"ECC_CORR_CAPT.VALID set ", when});
    env.regs.ecc_capture_read(1, capture);
    tb_check(!capture.valid, {"ECC_FATAL_CAPT.VALID set ", when});
    env.regs.check_reg(REG_IRQ_STATUS, 'h3, 0, {"IRQ_STATUS ECC bits ", when});
    env.regs.check_reg(REG_STATUS, 'h3, 'h1, {"STATUS ", when});
    tb_check(env.apb_vif.irq === 1'b0, {"o_irq high ", when});
  endtask

  function void pick_bits();
    int width = env.cfg.code_bits(mem);
    if (width < 0) tb_abort("no code widths for this build size");
    bit1 = env.rng.range(0, width - 1);
    bit2 = -1;
    if (fatal) begin
      bit2 = env.rng.range(0, width - 2);
      if (bit2 >= bit1) bit2++;
    end
    tb_info($sformatf("memory %0d (%s), code width %0d, flips at bit %0d%s", mem, agt_mem_e'(mem),
                      width, bit1, (bit2 < 0) ? "" : $sformatf(" and bit %0d", bit2)));
  endfunction

  function int cells_returned();
    int n = 0;
    foreach (env.sb.all[i])
      if (env.sb.all[i].fate inside {FATE_SENT, FATE_DISCARDED}) n += cells_of(env.sb.all[i].len);
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Arm the injection and make its memory write once
  // ---------------------------------------------------------------------------
  longint   trigger_start;

  task trigger();
    agt_pkt first;
    agt_pkt second;
    logic [31:0] data;
    want_addr.delete();
    addr_limit = env.cfg.cells;
    pick_bits();
    trigger_start = env.sys.cycle;

    case (mem)
      // The first cell returned goes to slot k, k counting from INIT_DONE
      MEM_FREE_LIST: begin
        want_addr.push_back(cells_returned() % env.cfg.cells);
        env.regs.ecc_inject(mem, bit1, bit2);
      end

      // The first link written is that of the trigger packet's first cell
      MEM_CELL_LINK: begin
        env.regs.ecc_inject(mem, bit1, bit2);
        void'(env.send(0, TRIGGER, 0, 2000, 0));
      end

      // The enqueue writes the trigger flow's record and its dequeue reads
      // it. The pause keeps the two apart, because an operation within three
      // cycles of the last takes the record forwarded.
      MEM_FLOW_RECORD: begin
        want_addr.push_back(TRIGGER);
        env.mac.set_pause(8'h01);
        env.wait_cycles(50);
        env.regs.ecc_inject(mem, bit1, bit2);
        first = env.send(0, TRIGGER, 0, 700, 0);
        wait_accepted(first);
        env.wait_cycles(100);
        env.mac.set_pause(8'h00);
      end

      // The second enqueue writes the link at the first packet, whose
      // dequeue reads it
      MEM_PACKET_NEXT: begin
        env.mac.set_pause(8'h01);
        env.wait_cycles(50);
        env.regs.ecc_inject(mem, bit1, bit2);
        first  = env.send(0, TRIGGER, 0, 700, 0);
        second = env.send(0, TRIGGER, 0, 300, 0);
        wait_accepted(second);
        env.wait_cycles(100);
        env.mac.set_pause(8'h00);
      end

      // The second flow is appended behind the first in the trigger tier's list
      MEM_TIER_NODE: begin
        want_addr.push_back(TRIGGER);
        env.mac.set_pause(8'h01);
        env.wait_cycles(50);
        env.regs.ecc_inject(mem, bit1, bit2);
        first = env.send(0, TRIGGER, 0, 700, 0);
        wait_accepted(first);
        env.wait_cycles(100);
        second = env.send(1, TRIGGER_TWO, 0, 300, 0);
        wait_accepted(second);
        env.wait_cycles(100);
        env.mac.set_pause(8'h00);
      end

      // Eight paced flows send one packet each within a few cycles and are
      // filed about 2,048 cycles ahead, so some wait behind another in one slot
      MEM_WHEEL_NODE: begin
        for (int f = 0; f < NUM_PACED; f++) want_addr.push_back(PACED + f);
        env.regs.ecc_inject(mem, bit1, bit2);
        paced_traffic();
      end

      // The next slot cleared as the wheel turns, read again one turn later
      default: begin
        addr_limit = WHEEL_SLOTS_RESET;
        env.regs.ecc_inject(mem, bit1, bit2);
      end
    endcase

    // ARM reads 0 once the write has been changed
    if (mem == MEM_FREE_LIST) begin
      env.random_traffic(40, flows, 'hF, LEN_MIXED, 0);
      env.wait_sources();
    end
    env.wait_cycles((mem == MEM_WHEEL_SLOT) ? SLOT_CYCLES_RESET + 10 : 200);
    env.regs.read(REG_ECC_INJECT, data);
    tb_check(data[31] == 0, $sformatf("ECC_INJECT.ARM still set after the write of memory %0d", mem));
  endtask

  // Traffic enough for the report: the free list is read back only after
  // every cell ahead of the slot has been allocated
  task background();
    if (mem == MEM_FREE_LIST) begin
      int cells = 0;
      while (cells < env.cfg.cells + 512) begin
        int f   = flows[env.rng.range(0, flows.size() - 1)];
        int len = env.pick_len(LEN_MIXED);
        void'(env.send(env.rng.range(0, NUM_SRC - 1), f, env.cfg.flow_cls[f], len, 0));
        cells += cells_of(len);
      end
    end else if (mem == MEM_WHEEL_SLOT) begin
      env.random_traffic(300, flows, 'hF, LEN_MIXED, 0);
      paced_traffic();
      env.wait_sources();
      while (env.sys.cycle < trigger_start + WHEEL_SLOTS_RESET * SLOT_CYCLES_RESET - 8000) env.wait_cycles(1000);
      env.random_traffic(300, flows, 'hF, LEN_MIXED, 0);
      paced_traffic();
    end else
      env.random_traffic(300, flows, 'hF, LEN_MIXED, 0);
  endtask

  // Two 64-byte packets on each paced flow, so that the second waits in the
  // wheel, spread over the sources or from one
  task paced_traffic(int src = -1);
    for (int k = 0; k < 2; k++)
      for (int f = 0; f < NUM_PACED; f++) void'(env.send((src < 0) ? f % NUM_SRC : src, PACED + f, 2, 64, 0));
  endtask

  // Polls a count until it passes `above`. Where the specification lets the
  // error go unreported, a time-out is only logged.
  task wait_report(int unsigned addr, string what, int above = 0, bit optional = 0, int timeout = 400000);
    logic [31:0] data;
    longint      start = env.sys.cycle;
    if (mem == MEM_WHEEL_SLOT) timeout = WHEEL_SLOTS_RESET * SLOT_CYCLES_RESET + 100000;
    forever begin
      env.regs.read(addr, data);
      if (data > above) break;
      if (env.sys.cycle - start > timeout) begin
        if (optional) tb_info($sformatf("%s: not reported in %0d cycles, which the specification allows", what, timeout));
        else tb_error($sformatf("%s: no error reported in %0d cycles", what, timeout));
        return;
      end
      env.wait_cycles(2000);
    end
    tb_info($sformatf("%s: count read %0d, %0d cycles after the injection was armed", what, data,
                      env.sys.cycle - trigger_start));
  endtask

  function void check_capture(agt_ecc_capture_t capture, string what);
    int want = ecc_syndrome(bit1, bit2);
    bit addr_ok;
    tb_check(capture.valid && capture.mem == mem && capture.syndrome == want,
             $sformatf("%s: capture valid %0b memory %0d syndrome 0x%02h, expected 1, %0d, 0x%02h", what,
                       capture.valid, capture.mem, capture.syndrome, mem, want));
    if (want_addr.size() > 0) begin
      addr_ok = 0;
      foreach (want_addr[i]) if (capture.addr == want_addr[i]) addr_ok = 1;
      tb_check(addr_ok, $sformatf("%s: capture address %0d, expected %p", what, capture.addr, want_addr));
    end else
      tb_check(capture.addr < addr_limit,
               $sformatf("%s: capture address %0d at or above %0d", what, capture.addr, addr_limit));
  endfunction
endclass

// -----------------------------------------------------------------------------
// ecc_corr_<mem>: a single-bit error in one memory under traffic
// -----------------------------------------------------------------------------
class agt_test_ecc_corr extends agt_test_ecc;
  function new(agt_env env, int mem);
    super.new(env, mem, 0);
  endfunction

  // Count, capture, interrupt and their W1C clears after a report
  task check_report(int low, int high, string what);
    agt_ecc_capture_t capture;
    logic [31:0]      count;
    logic [31:0]      capture_count;
    env.regs.read(REG_ECC_CORR_COUNT, count);
    tb_check(count >= low && count <= high, $sformatf("%s: ECC_CORR_COUNT %0d, expected %0d to %0d", what,
                                                      count, low, high));
    env.regs.check_reg(REG_ECC_FATAL_COUNT, '1, 0, {what, ": ECC_FATAL_COUNT"});
    env.regs.ecc_capture_read(0, capture);
    check_capture(capture, what);
    env.regs.ecc_capture_read(1, capture);
    tb_check(!capture.valid, {what, ": ECC_FATAL_CAPT.VALID set"});
    env.regs.check_reg(REG_IRQ_STATUS, 'h3, 'h1, {what, ": IRQ_STATUS"});
    env.regs.check_reg(REG_STATUS, 'h3, 'h1, {what, ": STATUS"});
    tb_check(env.apb_vif.irq === 1'b1, {what, ": o_irq low with ECC_CORR pending and enabled"});

    env.regs.ecc_capture_clear(0);
    env.regs.ecc_capture_read(0, capture);
    tb_check(!capture.valid, {what, ": ECC_CORR_CAPT.VALID after W1C"});
    env.regs.write(REG_IRQ_STATUS, 1 << IRQ_ECC_CORR);
    env.wait_cycles(2);
    tb_check(env.apb_vif.irq === 1'b0, {what, ": o_irq high after IRQ_STATUS was cleared"});
    env.regs.read(REG_ECC_CORR_COUNT, capture_count);
    tb_check(capture_count >= count, {what, ": ECC_CORR_COUNT fell after the W1C of the capture"});
  endtask

  // A second injection armed while traffic runs on sources 0 to 2. The first
  // write is then one of any flow, so the address is checked against the
  // flows in use. The paced flows send from source 3, clear of that queue.
  task trigger_under_traffic(string what);
    logic [31:0] data;
    want_addr.delete();
    addr_limit = env.cfg.cells;
    pick_bits();
    env.random_traffic(400, flows, 'b0111, LEN_MIXED, 0);
    env.wait_cycles(3000);
    trigger_start = env.sys.cycle;
    env.regs.ecc_inject(mem, bit1, bit2);
    case (mem)
      MEM_FLOW_RECORD, MEM_TIER_NODE: foreach (flows[i]) want_addr.push_back(flows[i]);
      MEM_WHEEL_NODE: begin
        for (int f = 0; f < NUM_PACED; f++) want_addr.push_back(PACED + f);
        paced_traffic(3);
      end
      default: ;
    endcase

    // The write comes when the traffic makes it
    do begin
      env.wait_cycles(20);
      env.regs.read(REG_ECC_INJECT, data);
    end while (data[31] && env.sys.cycle - trigger_start < 100000);
    tb_check(data[31] == 0, $sformatf("%s: ECC_INJECT.ARM still set after 100,000 cycles", what));
    tb_info($sformatf("%s: ECC_INJECT.ARM read 0 %0d cycles after arming", what, env.sys.cycle - trigger_start));
  endtask

  // Four flows of the trigger tier's list appended in turn with class 0
  // paused. The head and two next flows are held in the list record, so the
  // fourth is linked only in the node of the third, and the refill reads that
  // node when the first flow is popped.
  task trigger_refill(string what);
    agt_pkt      pkts [4];
    logic [31:0] data;
    want_addr.delete();
    want_addr.push_back(TRIGGER + 2);
    pick_bits();
    for (int k = 2; k < 4; k++) env.regs.agt_flow(.inst(1), .flow(TRIGGER + k), .cls(0), .tier(trigger_tier()));
    env.mac.set_pause(8'h01);
    env.wait_cycles(50);
    for (int k = 0; k < 4; k++) begin
      if (k == 3) begin
        trigger_start = env.sys.cycle;
        env.regs.ecc_inject(mem, bit1, bit2);
      end
      pkts[k] = env.send(k, TRIGGER + k, 0, 300, 0);
      wait_accepted(pkts[k]);
      env.wait_cycles(100);
    end
    env.regs.read(REG_ECC_INJECT, data);
    tb_check(data[31] == 0, $sformatf("%s: ECC_INJECT.ARM still set after the fourth append", what));
    env.mac.set_pause(8'h00);
  endtask

  task body();
    logic [31:0] count;
    logic [31:0] count_after;
    bit          optional;
    string       what = $sformatf("single-bit error in memory %0d", mem);
    setup();

    // Armed on the quiet block, so the word is known
    trigger();
    background();
    wait_report(REG_ECC_CORR_COUNT, what);
    env.drain(3000);
    check_report(1, (mem == MEM_TIER_NODE) ? 2 : 1, what);

    // Armed under traffic. The free list is already read under traffic,
    // and a second wheel turn would double the run.
    if (!(mem inside {MEM_FREE_LIST, MEM_WHEEL_SLOT})) begin
      env.regs.read(REG_ECC_CORR_COUNT, count);
      what = {what, " under traffic"};
      trigger_under_traffic(what);

      // A flow record read soon after its write, and a link read in the cycle
      // of its write, take the written value forwarded, and a tier node can
      // be written again by the next append behind its flow before the
      // scrubber comes by. The error is then not reported. The wait is past
      // the scrubber bound of 4 x FLOWS cycles, so a node still in error has
      // been read by then.
      optional = mem inside {MEM_FLOW_RECORD, MEM_PACKET_NEXT, MEM_TIER_NODE};
      wait_report(REG_ECC_CORR_COUNT, what, count, optional, 100000);
      env.drain(3000);
      env.regs.read(REG_ECC_CORR_COUNT, count_after);
      if (!optional || count_after > count)
        check_report(count + 1, count + ((mem == MEM_TIER_NODE) ? 2 : 1), what);
      else
        check_clean({what, " with the error overwritten"}, count);
    end

    // A tier node that the refill reads. The refill does not write the node
    // back, so the node of the second injection can still be read by the
    // scrubber. The scrubber bound is waited out first and a late report of
    // it cleared, so that it is not taken for this one.
    if (mem == MEM_TIER_NODE) begin
      what = $sformatf("single-bit error in memory %0d, refill", mem);
      env.wait_cycles(4 * env.cfg.flows);
      env.regs.ecc_capture_clear(0);
      env.regs.write(REG_IRQ_STATUS, 1 << IRQ_ECC_CORR);
      env.regs.read(REG_ECC_CORR_COUNT, count);
      trigger_refill(what);
      wait_report(REG_ECC_CORR_COUNT, what, count);
      env.drain(3000);
      check_report(count + 1, count + 2, what);
    end

    env.random_traffic(200, flows, 'hF, LEN_MIXED, 0);
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// ecc_fatal_<mem>: a double-bit error, the fatal state and recovery by reset
// -----------------------------------------------------------------------------
class agt_test_ecc_fatal extends agt_test_ecc;
  localparam int MAC_QUIET = 160;

  // An uncorrectable free-list entry loses its cell from the free list and
  // the owned cells alike. The cells behind an uncorrectable link stay owned.
  int lost_entries;
  int orphans;

  function new(agt_env env, int mem);
    super.new(env, mem, 1);
    lost_entries = (mem == MEM_FREE_LIST) ? 1 : 0;
    orphans      = 0;
  endfunction

  // The MAC is always ready from here on, so the 160-cycle rule applies
  task mac_ready();
    env.mac.line_rate        = 0;
    env.mac.backpressure_pct = 0;
    env.mac.stall            = 0;
  endtask

  task wait_fatal(string what, int timeout);
    logic [31:0] status;
    longint      start = env.sys.cycle;
    fatal_seen = -1;
    forever begin
      env.regs.read(REG_STATUS, status);
      if (status[STATUS_FATAL]) break;
      if (env.sys.cycle - start > timeout) begin
        tb_abort($sformatf("%s: STATUS.FATAL not set %0d cycles after the trigger", what, timeout));
        return;
      end
      env.wait_cycles(20);
    end
    fatal_seen = env.sys.cycle;
    tb_info($sformatf("%s: STATUS.FATAL read %0d cycles after the injection was armed", what,
                      fatal_seen - trigger_start));
  endtask

  // Sources held and XOFF all ones; MAC quiet from 160 cycles after FATAL
  task watch_ports(int cycles, string what);
    longint accepted [NUM_SRC];
    agt_pkt probe [$];
    for (int s = 0; s < NUM_SRC; s++) probe.push_back(env.send(s, flows[s], env.cfg.flow_cls[flows[s]], 64, 0));
    for (int s = 0; s < NUM_SRC; s++) accepted[s] = env.src[s].accepted_beats;
    repeat (cycles) begin
      @(posedge env.sys.clk);
      for (int s = 0; s < NUM_SRC; s++) begin
        if (env.src_vif[s].tready !== 1'b0 || env.src_vif[s].xoff !== 8'hFF)
          tb_error($sformatf("%s: source %0d TREADY %b XOFF 0x%02h in the fatal state at cycle %0d", what, s,
                             env.src_vif[s].tready, env.src_vif[s].xoff, env.sys.cycle));
      end
      if (env.mac_vif.tvalid === 1'b1 && env.sys.cycle > fatal_seen + MAC_QUIET)
        tb_error($sformatf("%s: o_mac_tvalid high at cycle %0d, FATAL was set by cycle %0d", what,
                           env.sys.cycle, fatal_seen));
    end
    for (int s = 0; s < NUM_SRC; s++)
      tb_check(env.src[s].accepted_beats == accepted[s],
               $sformatf("%s: source %0d took beats in the fatal state", what, s));
    foreach (probe[i]) tb_check(probe[i].t_first < 0, $sformatf("%s: packet accepted in the fatal state: %s", what, probe[i].image()));
  endtask

  // Counters of the packets the MAC took; those still queued are lost
  task check_fatal_counters(string what);
    agt_class_stats_t got;
    longint           value;
    for (int c = 0; c < 3; c++) begin
      longint pkts_out = 0;
      longint bytes_out = 0;
      longint in_lo = 0;
      longint in_hi = 0;
      foreach (env.sb.all[i]) begin
        agt_pkt p = env.sb.all[i];
        if (p.cls != c || p.exp_err != ERR_NONE) continue;
        if (p.fate == FATE_SENT) begin
          pkts_out++;
          bytes_out += p.len;
        end
        if (p.fate inside {FATE_SENT, FATE_ABORTED}) in_lo++;
        if (p.fate inside {FATE_SENT, FATE_ABORTED} || (p.fate == FATE_PENDING && p.t_last >= 0)) in_hi++;
      end
      env.regs.agt_stats(.inst(1), .cls(c), .st(got));
      tb_check(got.pkts_out == pkts_out && got.bytes_out == bytes_out,
               $sformatf("%s: class %0d out %0d packets %0d bytes, model %0d %0d", what, c, got.pkts_out,
                         got.bytes_out, pkts_out, bytes_out));
      tb_check(got.pkts_in >= in_lo && got.pkts_in <= in_hi,
               $sformatf("%s: class %0d PKTS_IN %0d, model %0d to %0d", what, c, got.pkts_in, in_lo, in_hi));
    end
    foreach (env.used_flows[f]) begin
      longint bytes = 0;
      foreach (env.sb.all[i]) if (env.sb.all[i].flow == f && env.sb.all[i].fate == FATE_SENT) bytes += env.sb.all[i].len;
      env.regs.read48(FLOW_BYTES_BASE + 8 * f, value);
      tb_check(value == bytes, $sformatf("%s: flow %0d bytes sent %0d, model %0d", what, f, value, bytes));
    end
  endtask

  task check_fatal_state(string what);
    agt_ecc_capture_t capture;
    agt_audit_t       audit;
    logic [31:0]      count;
    logic [31:0]      free_cells;

    env.regs.check_reg(REG_STATUS, 'h3, 'h3, {what, ": STATUS INIT_DONE and FATAL"});
    env.regs.check_reg(REG_IRQ_STATUS, 'h2, 'h2, {what, ": IRQ_STATUS.ECC_FATAL"});
    tb_check(env.apb_vif.irq === 1'b1, {what, ": o_irq low with ECC_FATAL pending and enabled"});
    env.regs.read(REG_ECC_FATAL_COUNT, count);
    tb_check(count >= 1 && (mem != MEM_CELL_LINK || count == 1), $sformatf("%s: ECC_FATAL_COUNT %0d", what, count));
    env.regs.ecc_capture_read(1, capture);
    check_capture(capture, what);

    check_no_corrected(what);
    tb_check(env.sb.aborted_pkts.size() == ((mem == MEM_CELL_LINK) ? 1 : 0),
             $sformatf("%s: %0d aborted frames", what, env.sb.aborted_pkts.size()));

    // Free list and owned cells add up to the cells not lost, at any time
    env.regs.audit_check(0, audit);
    env.regs.read(REG_FREE_CELLS, free_cells);
    tb_check(audit.status[AUDIT_CHECK_DONE], {what, ": AUDIT_STATUS.CHECK_DONE clear"});
    tb_check(audit.free_cells + audit.owned == env.cfg.cells - lost_entries,
             $sformatf("%s: audit free %0d + owned %0d, expected %0d", what, audit.free_cells, audit.owned,
                       env.cfg.cells - lost_entries));
    tb_check(audit.status[AUDIT_LOST] == (lost_entries != 0),
             $sformatf("%s: AUDIT_STATUS.LOST %0b with %0d free-list entries lost", what,
                       audit.status[AUDIT_LOST], lost_entries));
    tb_check(audit.status[1:0] == 0 && audit.count == 0,
             $sformatf("%s: audit status 0x%03h count 0x%08h", what, audit.status, audit.count));
    tb_check(free_cells[13:0] == audit.free_cells,
             $sformatf("%s: FREE_CELLS %0d, audit free %0d", what, free_cells[13:0], audit.free_cells));
    check_fatal_counters(what);
    check_fatal_capture_stays(what);
  endtask

  // The only flipped word holds two flips, so no corrected error comes
  // before the fatal state, and none in it may count, capture or interrupt
  task check_no_corrected(string what);
    agt_ecc_capture_t capture;
    logic [31:0]      data;
    env.regs.read(REG_ECC_CORR_COUNT, data);
    tb_check(data == 0, $sformatf("%s: ECC_CORR_COUNT %0d in the fatal state", what, data));
    env.regs.ecc_capture_read(0, capture);
    tb_check(!capture.valid, $sformatf("%s: ECC_CORR_CAPT valid in the fatal state, memory %0d address %0d syndrome 0x%02h",
                                       what, capture.mem, capture.addr, capture.syndrome));
    env.regs.read(REG_IRQ_STATUS, data);
    tb_check(!data[IRQ_ECC_CORR], {what, ": IRQ_STATUS.ECC_CORR set in the fatal state"});
  endtask

  // The first uncorrectable capture holds while VALID is set, whatever is
  // reported after it. The wait covers a whole scrubber pass of the tier
  // nodes, which reads the failing word of memory 4 again.
  task check_fatal_capture_stays(string what);
    logic [31:0] first;
    logic [31:0] later;
    logic [31:0] count_first;
    logic [31:0] count_later;
    env.regs.read(REG_ECC_FATAL_CAPT, first);
    env.regs.read(REG_ECC_FATAL_COUNT, count_first);
    env.wait_cycles(4 * env.cfg.flows + 2000);
    env.regs.read(REG_ECC_FATAL_CAPT, later);
    env.regs.read(REG_ECC_FATAL_COUNT, count_later);
    tb_check(later == first, $sformatf("%s: ECC_FATAL_CAPT 0x%08h, 0x%08h when first read %0d cycles earlier", what,
                                       later, first, 4 * env.cfg.flows + 2000));
    tb_check(count_later >= count_first, $sformatf("%s: ECC_FATAL_COUNT fell from %0d to %0d", what, count_first,
                                                   count_later));
    tb_info($sformatf("%s: ECC_FATAL_COUNT %0d, then %0d after %0d cycles in the fatal state", what, count_first,
                      count_later, 4 * env.cfg.flows + 2000));
    check_no_corrected({what, ", later"});
  endtask

  // Reset clears the fatal state, the counts, the captures and the audit
  task recover(string what);
    agt_ecc_capture_t capture;
    agt_audit_t       audit;
    env.reset_dut();
    env.wait_init();
    check_clean({"after the reset that ends ", what});
    env.regs.check_reg(REG_FREE_CELLS, 'h3FFF, env.cfg.cells, {"FREE_CELLS after the reset that ends ", what});
    env.regs.check_reg(REG_AUDIT_STATUS, '1, 0, {"AUDIT_STATUS after the reset that ends ", what});
    env.regs.check_reg(REG_AUDIT_COUNT, '1, 0, {"AUDIT_COUNT after the reset that ends ", what});
    env.regs.check_reg(REG_ECC_INJECT, '1, 0, {"ECC_INJECT after the reset that ends ", what});
    setup_again();
    env.end_of_test();
  endtask

  task setup_again();
    env.sb.no_drop       = 1;
    env.sb.prove_no_drop = 1;
    env.regs.agt_class(.inst(1), .cls(0), .prio(1), .rank(START_TAG), .min_cells(env.cfg.cells / 4));
    env.regs.agt_class(.inst(1), .cls(1), .prio(2), .rank(FINISH_TAG), .min_cells(env.cfg.cells / 4));
    foreach (flows[i]) env.regs.agt_flow(.inst(1), .flow(flows[i]), .cls(i % 2), .tier(background_tier(i)));
    env.random_traffic(300, flows, 'hF, LEN_MIXED, 0);
  endtask

  task body();
    string what = $sformatf("double-bit error in memory %0d", mem);
    setup();
    mac_ready();
    env.fatal_expected = 1;
    trigger();
    background();
    wait_fatal(what, (mem == MEM_WHEEL_SLOT) ? WHEEL_SLOTS_RESET * SLOT_CYCLES_RESET + 100000 : 400000);
    watch_ports(3000, what);
    check_fatal_state(what);
    recover(what);
  endtask
endclass

// -----------------------------------------------------------------------------
// ecc_link_abort: a double-bit error in a cell link in the middle of a packet
// -----------------------------------------------------------------------------
// A 9,216-byte packet arrives alone, and the injection is armed 40 cycles
// after its first beat, so it lands on a link near its tenth cell. The frame
// must end on a beat of the failing cell, which names that cell, and the
// cells behind it are lost.
class agt_test_ecc_link_abort extends agt_test_ecc_fatal;
  function new(agt_env env);
    super.new(env, MEM_CELL_LINK);
  endfunction

  task body();
    agt_pkt      victim;
    agt_audit_t  audit;
    int          failed_cell;
    int          behind;
    string       what = "double-bit error in a cell link mid-packet";
    setup();
    mac_ready();
    pick_bits();
    addr_limit = env.cfg.cells;

    victim = env.send(0, TRIGGER, 0, JUMBO, 0);
    while (victim.t_first < 0) @(posedge env.sys.clk);
    env.wait_cycles(40);
    env.sb.aborts_allowed = 1;
    env.fatal_expected    = 1;
    trigger_start         = env.sys.cycle;
    env.regs.ecc_inject(MEM_CELL_LINK, bit1, bit2);
    wait_fatal(what, 100000);
    watch_ports(3000, what);

    tb_check(victim.fate == FATE_ABORTED, $sformatf("%s: packet not aborted (fate %s): %s", what,
                                                    victim.fate.name(), victim.image()));
    if (victim.fate == FATE_ABORTED) begin
      failed_cell = (victim.abort_beats - 1) / 4;
      behind      = cells_of(victim.len) - 1 - failed_cell;
      tb_info($sformatf("%s: frame ended on beat %0d, in cell %0d of %0d, %0d cells behind it", what,
                        victim.abort_beats, failed_cell, cells_of(victim.len), behind));
      tb_check(failed_cell > 0, $sformatf("stimulus: %s, the link that failed is the first cell's", what));
      orphans = behind;
    end
    check_fatal_state(what);

    // The owned cells that no charge covers are those behind the link
    env.wait_cycles(1100);
    env.regs.audit_check(1, audit);
    tb_check(audit.owned == orphans && audit.charged == 0 && audit.status[AUDIT_LOST] == (orphans != 0),
             $sformatf("%s: idle audit owned %0d charged %0d LOST %0b, expected %0d, 0, %0b", what, audit.owned,
                       audit.charged, audit.status[AUDIT_LOST], orphans, orphans != 0));
    env.regs.check_reg(REG_FREE_CELLS, 'h3FFF, env.cfg.cells - orphans, {what, ": FREE_CELLS"});
    env.regs.check_reg(CLASS_BASE + CLS_OCC_CELLS, 'h3FFF, 0, {what, ": class 0 OCC_CELLS"});
    env.regs.check_reg(REG_IRQ_STATUS, 1 << IRQ_AUDIT, (orphans != 0) << IRQ_AUDIT, {what, ": IRQ_STATUS.AUDIT"});
    recover(what);
  endtask
endclass

// -----------------------------------------------------------------------------
// ecc_after_fatal: error registers when errors follow the fatal state
// -----------------------------------------------------------------------------
// A single-bit error in the flow record of flow 600 is reported and captured
// first. A single-bit and then a double-bit error are written into two wheel
// slots as they are cleared, and no paced flow files into them, so they are
// read only when the slots are released again one wheel turn later. A
// double-bit error in the link of a 2,000-byte packet then enters the fatal
// state within a few hundred cycles. The corrected capture is cleared in
// the fatal state, and the registers are read again after the wheel turn.
class agt_test_ecc_after_fatal extends agt_test_ecc_fatal;
  int record_bit;
  int slot_bit;
  int slot_bits [2];
  int link_bits [2];

  function new(agt_env env);
    super.new(env, MEM_CELL_LINK);
  endfunction

  task wait_applied(string what);
    logic [31:0] data;
    longint      start = env.sys.cycle;
    do begin
      env.wait_cycles(20);
      env.regs.read(REG_ECC_INJECT, data);
    end while (data[31] && env.sys.cycle - start < 20000);
    if (data[31]) tb_abort($sformatf("stimulus: %s, ECC_INJECT.ARM still set after 20,000 cycles", what));
  endtask

  function void pick(int memory, bit double_flip, output int bits [2]);
    mem   = memory;
    fatal = double_flip;
    pick_bits();
    bits[0] = bit1;
    bits[1] = bit2;
  endfunction

  task check_corrected(int count, bit valid, bit irq, string when);
    agt_ecc_capture_t capture;
    logic [31:0]      data;
    env.regs.check_reg(REG_ECC_CORR_COUNT, '1, count, {"ECC_CORR_COUNT ", when});
    env.regs.ecc_capture_read(0, capture);
    tb_check(capture.valid == valid, $sformatf("ECC_CORR_CAPT.VALID %0b, expected %0b, %s", capture.valid, valid, when));
    if (valid)
      tb_check(capture.mem == MEM_FLOW_RECORD && capture.addr == TRIGGER && capture.syndrome == record_bit,
               $sformatf("ECC_CORR_CAPT memory %0d address %0d syndrome 0x%02h, expected %0d, %0d, 0x%02h, %s",
                         capture.mem, capture.addr, capture.syndrome, MEM_FLOW_RECORD, TRIGGER, record_bit, when));
    env.regs.read(REG_IRQ_STATUS, data);
    tb_check(data[IRQ_ECC_CORR] == irq, $sformatf("IRQ_STATUS.ECC_CORR %0b, expected %0b, %s", data[IRQ_ECC_CORR],
                                                  irq, when));
  endtask

  task body();
    agt_ecc_capture_t capture;
    agt_pkt           p;
    logic [31:0]      first;
    logic [31:0]      later;
    logic [31:0]      count;
    longint           slot_written;
    string            what = "errors after the fatal state";

    setup();
    mac_ready();
    pick(MEM_FLOW_RECORD, 0, slot_bits);
    record_bit = slot_bits[0];
    pick(MEM_WHEEL_SLOT, 0, slot_bits);
    slot_bit = slot_bits[0];
    pick(MEM_WHEEL_SLOT, 1, slot_bits);
    pick(MEM_CELL_LINK, 1, link_bits);

    // Corrected error reported and captured before the fatal state
    env.mac.set_pause(8'h01);
    env.wait_cycles(50);
    env.regs.ecc_inject(MEM_FLOW_RECORD, record_bit);
    p = env.send(0, TRIGGER, 0, 700, 0);
    wait_accepted(p);
    env.wait_cycles(100);
    env.mac.set_pause(8'h00);
    wait_sent(p);
    env.wait_cycles(100);
    check_corrected(1, 1, 1, "after the flow record error");

    // Two wheel slot words, read again one turn later
    env.regs.ecc_inject(MEM_WHEEL_SLOT, slot_bit);
    wait_applied("single-bit wheel slot injection");
    slot_written = env.sys.cycle;
    env.regs.ecc_inject(MEM_WHEEL_SLOT, slot_bits[0], slot_bits[1]);
    wait_applied("double-bit wheel slot injection");
    env.regs.check_reg(REG_ECC_FATAL_COUNT, '1, 0, "ECC_FATAL_COUNT before the cell link injection");
    check_corrected(1, 1, 1, "before the cell link injection");

    // The cell link error, which the egress read reports at once
    env.sb.aborts_allowed = 1;
    env.fatal_expected    = 1;
    trigger_start         = env.sys.cycle;
    env.regs.ecc_inject(MEM_CELL_LINK, link_bits[0], link_bits[1]);
    void'(env.send(2, flows[1], 1, 2000, 0));
    wait_fatal(what, 100000);
    env.regs.read(REG_ECC_FATAL_CAPT, first);
    capture = ecc_capture(first);
    tb_check(capture.valid && capture.mem == MEM_CELL_LINK &&
             capture.syndrome == ecc_syndrome(link_bits[0], link_bits[1]) && capture.addr < env.cfg.cells,
             $sformatf("%s: ECC_FATAL_CAPT valid %0b memory %0d address %0d syndrome 0x%02h, expected the cell link",
                       what, capture.valid, capture.mem, capture.addr, capture.syndrome));
    watch_ports(3000, what);
    env.regs.check_reg(REG_STATUS, 'h3, 'h3, {what, ": STATUS INIT_DONE and FATAL"});
    env.regs.check_reg(REG_IRQ_STATUS, 'h2, 'h2, {what, ": IRQ_STATUS.ECC_FATAL"});
    env.regs.check_reg(REG_ECC_FATAL_COUNT, '1, 1, {what, ": ECC_FATAL_COUNT"});
    tb_check(env.sb.aborted_pkts.size() == 1, $sformatf("%s: %0d aborted frames", what, env.sb.aborted_pkts.size()));

    // The capture made before the fatal state is kept, and a W1C clear in
    // the fatal state holds until reset
    check_corrected(1, 1, 1, "in the fatal state");
    env.regs.ecc_capture_clear(0);
    check_corrected(1, 0, 1, "after the W1C of ECC_CORR_CAPT in the fatal state");

    // The wheel turn brings both slot words back
    while (env.sys.cycle < slot_written + WHEEL_SLOTS_RESET * SLOT_CYCLES_RESET + 20000) env.wait_cycles(10000);
    check_corrected(1, 0, 1, "a wheel turn into the fatal state");
    env.regs.read(REG_ECC_FATAL_CAPT, later);
    tb_check(later == first, $sformatf("%s: ECC_FATAL_CAPT 0x%08h a wheel turn later, 0x%08h at first", what, later,
                                       first));
    env.regs.read(REG_ECC_FATAL_COUNT, count);
    tb_info($sformatf("%s: ECC_FATAL_COUNT %0d a wheel turn later, so the slot with two flips was %s", what, count,
                      (count > 1) ? "reported in the fatal state" : "not reported"));
    check_fatal_counters(what);

    mem = MEM_CELL_LINK;
    recover(what);
  endtask
endclass

// -----------------------------------------------------------------------------
// ecc_regs: injection and audit registers, audit under traffic
// -----------------------------------------------------------------------------
class agt_test_ecc_regs extends agt_test_ecc;
  function new(agt_env env);
    super.new(env, MEM_CELL_LINK, 0);
  endfunction

  task body();
    int unsigned read_only [$] = '{REG_ECC_FATAL_COUNT, REG_AUDIT_COUNT, REG_AUDIT_FREE, REG_AUDIT_OWNED,
                                   REG_AUDIT_CHARGED};
    int unsigned zero_reset [$] = '{REG_ECC_FATAL_COUNT, REG_ECC_INJECT, REG_ECC_CORR_CAPT, REG_ECC_FATAL_CAPT,
                                    REG_AUDIT_CTRL, REG_AUDIT_STATUS, REG_AUDIT_CELL, REG_AUDIT_COUNT,
                                    REG_AUDIT_FREE, REG_AUDIT_OWNED, REG_AUDIT_CHARGED};
    agt_audit_t  audit;
    agt_pkt      p;
    logic [31:0] data;
    env.power_on();
    foreach (zero_reset[i]) env.regs.check_reg(zero_reset[i], '1, 0, $sformatf("reset value of 0x%05h", zero_reset[i]));
    foreach (read_only[i]) env.regs.write(read_only[i], 'h1234, 1);
    env.regs.write(REG_IRQ_ENABLE, '1);
    env.regs.check_reg(REG_IRQ_ENABLE, '1, IRQ_ALL, "IRQ_ENABLE");
    env.regs.write(REG_IRQ_ENABLE, 0);

    // Refused arming writes change nothing
    for (int m = 0; m < NUM_MEMS; m++) begin
      int width = env.cfg.code_bits(m);
      env.regs.ecc_inject(m, width, -1, 1);
      env.regs.ecc_inject(m, 127, -1, 1);
      env.regs.ecc_inject(m, 0, width, 1);
      env.regs.ecc_inject(m, width - 1, width - 1, 1);
    end
    env.regs.ecc_inject(7, 0, -1, 1);
    env.regs.check_reg(REG_ECC_INJECT, '1, 0, "ECC_INJECT after refused writes");

    // Armed, refused again while armed, then disarmed with its fields kept
    env.regs.ecc_inject(MEM_CELL_LINK, 18, 3);
    env.regs.check_reg(REG_ECC_INJECT, '1, ecc_inject_word(MEM_CELL_LINK, 1, 18, 3, 1), "ECC_INJECT armed");
    env.regs.ecc_inject(MEM_FREE_LIST, 2, -1, 1);
    env.regs.check_reg(REG_ECC_INJECT, '1, ecc_inject_word(MEM_CELL_LINK, 1, 18, 3, 1), "ECC_INJECT after a refused rearm");
    env.regs.write(REG_ECC_INJECT, ecc_inject_word(7, 0, 100, 5, 0));
    env.regs.check_reg(REG_ECC_INJECT, '1, ecc_inject_word(7, 0, 100, 5, 0), "ECC_INJECT disarmed");

    // A disarmed injection flips nothing
    env.regs.agt_class(.inst(1), .cls(0), .prio(1), .rank(START_TAG), .min_cells(env.cfg.cells / 4));
    env.regs.agt_flow(.inst(1), .flow(TRIGGER), .cls(0), .tier(trigger_tier()));
    p = env.send(0, TRIGGER, 0, 3000, 0);
    wait_sent(p);
    env.wait_cycles(100);
    env.regs.check_reg(REG_ECC_CORR_COUNT, '1, 0, "ECC_CORR_COUNT after a disarmed injection");
    env.regs.check_reg(REG_ECC_FATAL_COUNT, '1, 0, "ECC_FATAL_COUNT after a disarmed injection");

    // Idle audit, AUDIT_DONE and its interrupt
    env.regs.write(REG_IRQ_ENABLE, 1 << IRQ_AUDIT_DONE);
    env.wait_cycles(1100);
    env.regs.audit_check(1, audit);
    tb_check(audit.status == (1 << AUDIT_CHECK_DONE) && audit.free_cells == env.cfg.cells && audit.owned == 0 &&
             audit.charged == 0, $sformatf("idle audit: status 0x%03h free %0d owned %0d charged %0d",
                                           audit.status, audit.free_cells, audit.owned, audit.charged));
    env.regs.check_reg(REG_AUDIT_CTRL, '1, 1 << AUDIT_IDLE, "AUDIT_CTRL after a check");
    env.regs.write(REG_AUDIT_STATUS, 1 << AUDIT_CHECK_DONE);
    env.regs.check_reg(REG_AUDIT_STATUS, '1, 0, "AUDIT_STATUS after the W1C of CHECK_DONE");
    env.regs.check_reg(REG_IRQ_STATUS, IRQ_ALL, 1 << IRQ_AUDIT_DONE, "IRQ_STATUS after a check");
    tb_check(env.apb_vif.irq === 1'b1, "o_irq low with AUDIT_DONE pending and enabled");
    env.regs.write(REG_IRQ_STATUS, 1 << IRQ_AUDIT_DONE);
    env.wait_cycles(2);
    tb_check(env.apb_vif.irq === 1'b0, "o_irq high after AUDIT_DONE was cleared");
    env.regs.write(REG_IRQ_ENABLE, 0);

    // Under traffic the free and owned cells always add up to CELLS
    setup_flows_only();
    env.mac.backpressure_pct = 30;
    env.random_traffic(1500, flows, 'hF, LEN_MIXED, 0);
    while (!env.sources_idle()) begin
      env.wait_cycles(env.rng.range(200, 3000));
      env.regs.audit_check(0, audit);
      tb_check(audit.status[2:0] == 0 && audit.free_cells + audit.owned == env.cfg.cells,
               $sformatf("audit under traffic: status 0x%03h free %0d owned %0d", audit.status, audit.free_cells,
                         audit.owned));
    end
    env.mac.backpressure_pct = 0;
    env.end_of_test();
  endtask

  task setup_flows_only();
    env.sb.no_drop       = 1;
    env.sb.prove_no_drop = 1;
    env.regs.agt_class(.inst(1), .cls(1), .prio(2), .rank(FINISH_TAG), .min_cells(env.cfg.cells / 4));
    for (int f = 0; f < 16; f++) begin
      env.regs.agt_flow(.inst(1), .flow(500 + f), .cls(f % 2), .tier(background_tier(f)));
      flows.push_back(500 + f);
    end
    for (int s = 0; s < NUM_SRC; s++) env.src[s].load_pct = 10;
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_ras_test(string name, agt_env env, output bit found);
  agt_test test;
  string   base    = name;
  bit      reduced = 1'b0;

  // The memory error tests also run at the reduced size, where the code
  // widths differ, under the name <test>_reduced
  if (name.len() > 8 && name.substr(name.len() - 8, name.len() - 1) == "_reduced") begin
    base    = name.substr(0, name.len() - 9);
    reduced = 1'b1;
  end

  found = 1'b1;
  case (base)
    "flush_on_mac":   begin agt_test_flush_on_mac   t = new(env); test = t; end
    "flush_in_fetch": begin agt_test_flush_in_fetch t = new(env); test = t; end
    "pause_budget":   begin agt_test_pause_budget   t = new(env); test = t; end
    "ecc_link_abort": begin agt_test_ecc_link_abort t = new(env); test = t; end
    "ecc_regs":       begin agt_test_ecc_regs       t = new(env); test = t; end
    "ecc_after_fatal": begin agt_test_ecc_after_fatal t = new(env); test = t; end
    default: begin
      found = 1'b0;
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (base == $sformatf("ecc_corr_%0d", m)) begin
          agt_test_ecc_corr t = new(env, m);
          test  = t;
          found = 1'b1;
        end
        if (m != MEM_CELL_LINK && base == $sformatf("ecc_fatal_%0d", m)) begin
          agt_test_ecc_fatal t = new(env, m);
          test  = t;
          found = 1'b1;
        end
      end
      if (!found) return;
    end
  endcase
  if (reduced && env.cfg.flows == MAX_FLOWS) begin
    tb_error($sformatf("%s runs on the reduced build", name));
    return;
  end
  test.body();
endtask
