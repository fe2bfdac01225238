// =============================================================================
// agt_tests_ras.svh : flush mid-dequeue and memory error tests
// =============================================================================

// -----------------------------------------------------------------------------
// Common steps of the flush and memory error tests
// -----------------------------------------------------------------------------
class agt_test_ras extends agt_test;
  localparam int HOLD_CYCLES   = 1 << 30;
  localparam int BUDGET_BEATS  = 256;
  localparam int JUMBO         = 9216;

  function new(agt_env env);
    super.new(env);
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
  // sent after it, less its largest packet, fits in the beat budget. With
  // held set no decision could follow the flush, so those sent must also be
  // a head of the queue.
  function void check_discard(agt_pkt queued [$], int on_wire, string what, bit held = 1);
    int  beats   = 0;
    int  largest = 0;
    bit  gap     = 0;
    int  sent    = 0;
    foreach (queued[i]) begin
      if (queued[i].fate == FATE_SENT) begin
        sent++;
        if (gap && held) tb_error($sformatf("%s: %s sent after an earlier packet of its flow was discarded",
                                    what, queued[i].image()));
        if (i > on_wire) begin
          int b = beats_of(queued[i].len);
          beats += b;
          if (b > largest) largest = b;
        end
      end else
        gap = 1;
    end
    tb_info($sformatf("%s: %0d of %0d queued packets sent, %0d beats after the one on the wire",
                      what, sent, queued.size(), beats));
    tb_check(beats - largest <= BUDGET_BEATS,
             $sformatf("%s: %0d beats sent after the packet on the wire, less %0d, exceed the %0d-beat budget",
                       what, beats, largest, BUDGET_BEATS));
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

    for (int i = 0; i < 6; i++) queued.push_back(env.send(1, FLOW, 0, (i == 0) ? JUMBO : env.rng.range(64, 1500), 0));
    env.random_traffic(60, others, 'b1100, LEN_MIXED, 0);
    wait_on_mac(queued[0], 1);
    foreach (queued[i]) wait_accepted(queued[i]);
    env.wait_cycles(env.rng.range(0, 100));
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
    env.sb.no_drop = 1;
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
// A jumbo packet of a higher class is held on the MAC after 20 beats. Its
// undelivered beats leave room in the 256-beat budget for one more jumbo
// decision, which goes to the flow's head packet, and the budget is then
// spent, so the head waits in the egress fetch with the rest of its flow
// queued behind it when the flush comes.
class agt_test_flush_in_fetch extends agt_test_ras;
  localparam int FLOW  = 400;
  localparam int AHEAD = 401;

  function new(agt_env env);
    super.new(env);
  endfunction

  task round(agt_flush_e mode);
    agt_pkt ahead;
    agt_pkt queued [$];
    string  what = $sformatf("%s with the head in the egress fetch", mode.name());

    ahead = env.send(2, AHEAD, 1, JUMBO, 0);
    hold_on_mac(ahead, 20);
    for (int i = 0; i < 6; i++) queued.push_back(env.send(0, FLOW, 0, JUMBO - 64 * i, 0));
    foreach (queued[i]) wait_accepted(queued[i]);
    env.wait_cycles(600);
    tb_check(beats_on_mac() == 20, $sformatf("stimulus: %s, MAC took beats while held", what));
    env.regs.agt_flush(.inst(1), .flow(FLOW), .mode(mode), .wait_done(0));
    env.wait_cycles(1000);
    release_mac();
    env.regs.flush_wait(FLOW);
    check_flush_irq(what);
    env.drain(3000);

    tb_check(ahead.fate == FATE_SENT, $sformatf("%s: packet held on the MAC not sent: %s", what, ahead.image()));
    tb_check(queued[0].fate == FATE_SENT,
             $sformatf("%s: head packet decided while the MAC was held was not sent: %s", what, queued[0].image()));
    if (queued[0].fate == FATE_SENT)
      tb_info($sformatf("%s: head packet started %0d cycles after the held packet ended", what,
                        queued[0].t_out_first - ahead.t_out_last));
    if (mode == DISCARD) check_discard(queued, -1, what);
    else check_all_sent(queued, what);
    env.check_empty();
  endtask

  task body();
    agt_pkt after [$];
    env.power_on();
    env.sb.no_drop = 1;
    env.regs.agt_class(.inst(1), .cls(0), .prio(1), .rank(START_TAG), .min_cells(1024));
    env.regs.agt_class(.inst(1), .cls(1), .prio(6), .rank(START_TAG), .min_cells(1024));
    env.regs.agt_flow(.inst(1), .flow(FLOW), .cls(0), .tier(2));
    env.regs.agt_flow(.inst(1), .flow(AHEAD), .cls(1), .tier(0));
    env.regs.write(REG_IRQ_ENABLE, 'h4);

    round(DISCARD);
    round(DRAIN);
    round(DISCARD);

    for (int i = 0; i < 4; i++) after.push_back(env.send(i, FLOW, 0, 64 + 500 * i, 0));
    foreach (after[i]) wait_sent(after[i]);
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_ras_test(string name, agt_env env, output bit found);
  agt_test test;
  found = 1'b1;
  case (name)
    "flush_on_mac":   begin agt_test_flush_on_mac   t = new(env); test = t; end
    "flush_in_fetch": begin agt_test_flush_in_fetch t = new(env); test = t; end
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test.body();
endtask
