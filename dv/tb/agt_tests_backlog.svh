// =============================================================================
// agt_tests_backlog.svh : queued backlogs sent whole and back to back
// =============================================================================

// -----------------------------------------------------------------------------
// const_share_*: CONSTANT classes of one priority with values far apart
// -----------------------------------------------------------------------------
// Class 0 runs START_TAG at PRIO 0 and the CONSTANT classes share PRIO 2. A
// CONST_VALUE with bit 31 set is refused, so the values the block holds lie
// in 0 to 2^31 - 1 and are ordered as unsigned numbers (Interface
// Specification, Section 6.3). const_share_3 writes 0, 0x60000000 and
// 0xC0000000, each of which would precede the next in serial order, the last
// the first. const_share_2 writes 0 and 0x80000000, which would precede each
// other. const_share_max writes 0 and 0x7FFFFFFF, both accepted.
//
// Every class takes random traffic for 15,000 cycles from its eight flows,
// under random pauses and a MAC at 100 GbE. Each class receives at most its
// reserve in cells over the whole test, so nothing can be dropped. Every class
// is then paused and given one more packet on each of its flows, so that each
// has a backlog. Then every class is released with the MAC ready in every
// cycle, and every packet still queued must be sent within the bound below.
class agt_test_const_share extends agt_test_sched2;
  localparam int TRAFFIC_CYCLES  = 15000;
  localparam int FLOWS_PER_CLASS = 8;
  localparam int TIERS_USED      = 4;
  localparam int RESERVE         = 1900;
  localparam int QUEUE_DEPTH     = 4;

  // Release to the last beat of the backlog: the 48-cycle latency target for
  // the first packet, then for every packet its beats and one decision slot
  localparam int FIRST_LATENCY   = 48;
  localparam int DECISION_SLOT   = 2;

  int          const_classes [$];
  int unsigned const_values [$];
  int          classes [$];
  int          flows [$];
  int          cells_sent [int];
  longint      pause_cycle [$];
  bit [7:0]    pause_value [$];

  function new(agt_env env, int unsigned values [$]);
    super.new(env);
    const_values = values;
    classes.push_back(0);
    foreach (values[i]) begin
      const_classes.push_back(2 * i + 1);
      classes.push_back(2 * i + 1);
    end
  endfunction

  function bit [7:0] class_mask();
    bit [7:0] mask = '0;
    foreach (classes[i]) mask[classes[i]] = 1'b1;
    return mask;
  endfunction

  // The refused value is written again over one with bits 30:0 inverted,
  // because the 0 held from reset would not show a write of 0x80000000 that
  // kept bits 30:0. The class then goes back to 0.
  task check_refusal(int c, int unsigned value);
    int unsigned held = ~value & 32'h7FFF_FFFF;
    env.regs.const_value_write(c, held);
    env.regs.const_value_write(c, value);
    env.regs.check_reg(CLASS_BASE + BLOCK_STRIDE * c + CLS_CONST_VALUE, '1, held,
                       $sformatf("class %0d CONST_VALUE after a refused write of 0x%08h over 0x%08h", c, value,
                                 held));
    env.regs.const_value_write(c, 0);
  endtask

  task configure();
    env.regs.agt_class(.inst(1), .cls(0), .prio(0), .rank(START_TAG), .min_cells(RESERVE));
    foreach (const_classes[i]) begin
      int c = const_classes[i];
      bit refused = env.cfg.const_value_refused(const_values[i]);
      env.regs.agt_class(.inst(1), .cls(c), .prio(2), .rank(CONSTANT), .min_cells(RESERVE),
                         .const_value(const_values[i]));
      env.regs.check_reg(CLASS_BASE + BLOCK_STRIDE * c + CLS_CONST_VALUE, '1, env.cfg.const_value[c],
                         $sformatf("class %0d CONST_VALUE after a write of 0x%08h", c, const_values[i]));
      if (refused) check_refusal(c, const_values[i]);
      tb_info($sformatf("class %0d: CONST_VALUE 0x%08h written, %s, 0x%08h held", c, const_values[i],
                        refused ? string'("refused") : string'("accepted"), env.cfg.const_value[c]));
    end
    foreach (classes[i]) begin
      cells_sent[classes[i]] = 0;
      for (int k = 0; k < FLOWS_PER_CLASS; k++) begin
        int f = 300 + FLOWS_PER_CLASS * classes[i] + k;
        env.regs.agt_flow(.inst(1), .flow(f), .cls(classes[i]), .tier(k % TIERS_USED));
        flows.push_back(f);
      end
    end
  endtask

  function void pause_classes(bit [7:0] mask);
    env.mac.set_pause(mask);
    pause_cycle.push_back(env.sys.cycle);
    pause_value.push_back(mask);
  endfunction

  // Each source kept a few packets deep from the flows it carries, while the
  // class of the drawn flow has reserve left for the whole packet
  task traffic();
    longint start      = env.sys.cycle;
    longint next_pause = start + env.rng.range(500, 3000);
    while (env.sys.cycle - start < TRAFFIC_CYCLES) begin
      for (int s = 0; s < NUM_SRC; s++)
        for (int n = env.src[s].queue.size(); n < QUEUE_DEPTH; n++) begin
          int f   = flows[NUM_SRC * env.rng.range(0, flows.size() / NUM_SRC - 1) + s];
          int c   = env.cfg.flow_cls[f];
          int len = env.pick_len(LEN_MIXED);
          if (cells_sent[c] + cells_of(len) > RESERVE) continue;
          cells_sent[c] += cells_of(len);
          void'(send_flow(f, len));
        end
      if (env.sys.cycle >= next_pause) begin
        pause_classes(8'(env.rng.next()) & class_mask());
        next_pause = env.sys.cycle + env.rng.range(500, 3000);
      end
      env.wait_cycles(16);
    end
  endtask

  // Every class paused, and one packet on each flow while its class has
  // reserve left for it
  task load_backlog();
    pause_classes(class_mask());
    foreach (flows[i]) begin
      int c   = env.cfg.flow_cls[flows[i]];
      int len = env.pick_len(LEN_MIXED);
      if (cells_sent[c] + cells_of(len) > RESERVE) continue;
      cells_sent[c] += cells_of(len);
      void'(send_flow(flows[i], len));
    end
  endtask

  task body();
    agt_sched_pkg::agt_sched_packet_t packets [$];
    agt_sched_pkg::agt_sched_tier     model;
    agt_pkt                           queued [$];
    longint                           released, bound, last_beat;
    int                               late = 0;
    int                               beats = 0;
    int                               backlog [int];
    string                            text = "classes by CONST_VALUE written:";

    foreach (const_classes[i]) text = {text, $sformatf(" %0d (0x%08h)", const_classes[i], const_values[i])};
    tb_info(text);

    env.power_on();
    env.sb.no_drop = 1;
    configure();
    for (int s = 0; s < NUM_SRC; s++) env.src[s].load_pct = env.rng.range(10, 14);

    traffic();
    load_backlog();
    env.wait_sources();
    wait_all_accepted(flows);
    foreach (classes[i]) tb_info($sformatf("class %0d: %0d cells sent", classes[i], cells_sent[classes[i]]));

    // Every class released with the MAC ready in every cycle
    foreach (flows[i])
      foreach (flow_pkts[flows[i]][k])
        if (flow_pkts[flows[i]][k].fate == FATE_PENDING) queued.push_back(flow_pkts[flows[i]][k]);
    bound = FIRST_LATENCY;
    foreach (classes[i]) backlog[classes[i]] = 0;
    foreach (queued[i]) begin
      bound += beats_of(queued[i].len) + DECISION_SLOT;
      beats += beats_of(queued[i].len);
      backlog[queued[i].cls]++;
    end
    foreach (backlog[c])
      tb_check(backlog[c] > 0, $sformatf("stimulus: class %0d has no packet queued at the release", c));
    env.mac.line_rate = 0;
    pause_classes(8'h00);
    released = env.sys.cycle;
    tb_info($sformatf("released at cycle %0d: %0d packets of %0d beats queued, bound %0d cycles", released,
                      queued.size(), beats, bound));

    while (env.sys.cycle - released <= bound) begin
      int left = 0;
      foreach (queued[i]) if (queued[i].fate == FATE_PENDING) left++;
      if (left == 0) break;
      env.wait_cycles(16);
    end
    last_beat = released;
    foreach (queued[i]) begin
      if (queued[i].fate != FATE_SENT || queued[i].t_out_last - released > bound) late++;
      else if (queued[i].t_out_last > last_beat) last_beat = queued[i].t_out_last;
    end
    tb_info($sformatf("backlog: %0d of %0d packets sent within %0d cycles of the release, last beat after %0d cycles",
                      queued.size() - late, queued.size(), bound, last_beat - released));
    tb_check(late == 0, $sformatf("%0d of %0d queued packets not sent within %0d cycles of the release", late,
                                  queued.size(), bound));

    env.drain();
    check_delivery(flows);

    // Tier rules with the values the block holds
    model       = new();
    model.lists = NUM_CLASS * env.cfg.tiers;
    model.set_class(0, 1, 0, agt_sched_pkg::RANK_START_TAG);
    foreach (const_classes[i])
      model.set_class(const_classes[i], 1, 2, agt_sched_pkg::RANK_CONSTANT,
                      longint'(env.cfg.const_value[const_classes[i]]));
    foreach (flows[i]) model.set_flow(flows[i], env.cfg.flow_cls[flows[i]], env.cfg.flow_tier[flows[i]]);
    foreach (pause_cycle[i]) model.pause(pause_cycle[i], pause_value[i]);
    record(flows, packets);
    replay(model, packets);
    tb_check(model.report(tb_test), "tier rules of the scheduling model broken");
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// back_to_back_<length>: no idle cycle on the MAC port while work is queued
// -----------------------------------------------------------------------------
// One class with 32 flows on two lists is loaded behind a pause with packets
// of one length, up to 2,000 packets and 4,000 cells, which is at least
// 2,000 beats at every length run. The pause is then released with
// i_mac_tready high in every cycle. From the first beat of the first packet
// to the last beat of the last, o_mac_tvalid must be high in every cycle
// (Interface Specification, Section 5.4). back_to_back_one_flow_<length>
// queues the same packets on a single flow.
class agt_test_back_to_back extends agt_test;
  localparam int FIRST_FLOW  = 500;
  localparam int MAX_PACKETS = 2000;
  localparam int CELL_BUDGET = 4000;
  localparam int DRAIN_LIMIT = 200000;
  localparam int SHOWN_GAPS  = 8;

  int length;
  int flows;

  function new(agt_env env, int length, int flows = 32);
    super.new(env);
    this.length = length;
    this.flows  = flows;
  endfunction

  task body();
    agt_pkt packets [$];
    longint idle_cycles [$];
    longint released, first, last, frames;
    int     count = CELL_BUDGET / cells_of(length);
    int     beats;
    int     gaps = 0;
    int     not_ready = 0;
    int     unsent;
    string  text = "";

    if (count > MAX_PACKETS) count = MAX_PACKETS;
    beats = count * beats_of(length);
    tb_info($sformatf("%0d packets of %0d bytes on %0d flow%s, %0d beats", count, length, flows,
                      (flows == 1) ? string'("") : string'("s"), beats));

    env.power_on();
    env.sb.no_drop = 1;
    env.mac.line_rate         = 0;
    env.mac.backpressure_pct  = 0;
    env.mac.stall_per_million = 0;
    env.regs.agt_class(.inst(1), .cls(0), .prio(0), .rank(START_TAG), .min_cells(CELL_BUDGET));
    for (int i = 0; i < flows; i++)
      env.regs.agt_flow(.inst(1), .flow(FIRST_FLOW + i), .cls(0), .tier(i % 2));

    // Backlog behind the pause
    env.mac.set_pause(8'h01);
    for (int n = 0; n < count; n++) begin
      int f = FIRST_FLOW + n % flows;
      packets.push_back(env.send(f % NUM_SRC, f, 0, length, 0));
    end
    foreach (packets[i]) wait_accepted(packets[i]);
    env.wait_cycles(1000);

    // Port watched from the release until the last packet is through
    released = env.sys.cycle;
    frames   = env.mac.frames;
    unsent   = count;
    env.mac.set_pause(8'h00);
    while (unsent > 0) begin
      @(posedge env.sys.clk);
      if (env.mac_vif.tvalid !== 1'b1) idle_cycles.push_back(env.sys.cycle);
      if (env.mac_vif.tready !== 1'b1) not_ready++;
      unsent = count - int'(env.mac.frames - frames);
      if (env.sys.cycle - released > DRAIN_LIMIT) begin
        tb_error($sformatf("%0d packets still queued %0d cycles after the release", unsent, DRAIN_LIMIT));
        break;
      end
    end

    first = -1;
    last  = -1;
    foreach (packets[i]) begin
      if (packets[i].fate != FATE_SENT) continue;
      if (first < 0 || packets[i].t_out_first < first) first = packets[i].t_out_first;
      if (packets[i].t_out_last > last) last = packets[i].t_out_last;
    end
    foreach (idle_cycles[i])
      if (idle_cycles[i] > first && idle_cycles[i] < last) begin
        if (gaps < SHOWN_GAPS) text = {text, $sformatf(" %0d", idle_cycles[i] - first)};
        gaps++;
      end
    tb_info($sformatf("%0d bytes: first beat %0d cycles after the release, %0d cycles to the last beat for %0d beats, %0d idle cycles%s%s",
                      length, first - released, last - first + 1, beats, gaps,
                      (gaps > 0) ? string'(", the first at offsets") : string'(""), text));
    tb_check(not_ready == 0, $sformatf("i_mac_tready low in %0d cycles after the release", not_ready));
    tb_check(last - first + 1 == beats && gaps == 0,
             $sformatf("%0d-byte packets on %0d flow%s: %0d beats in %0d cycles, %0d idle cycles on the MAC port while work was queued, not back-to-back",
                       length, flows, (flows == 1) ? string'("") : string'("s"), beats, last - first + 1, gaps));
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_backlog_test(string name, agt_env env, output bit found);
  agt_test     test;
  int          lengths [6] = '{65, 257, 512, 1024, 1518, 9216};
  int unsigned values [$];
  found = 1'b1;
  case (name)
    "const_share_3":   values = '{32'h0, 32'h6000_0000, 32'hC000_0000};
    "const_share_2":   values = '{32'h0, 32'h8000_0000};
    "const_share_max": values = '{32'h0, 32'h7FFF_FFFF};
    default: begin
      found = 1'b0;
      foreach (lengths[i])
        if (name == $sformatf("back_to_back_%0d", lengths[i])) begin
          agt_test_back_to_back t = new(env, lengths[i]);
          test  = t;
          found = 1'b1;
        end else if (name == $sformatf("back_to_back_one_flow_%0d", lengths[i])) begin
          agt_test_back_to_back t = new(env, lengths[i], 1);
          test  = t;
          found = 1'b1;
        end
      if (!found) return;
    end
  endcase
  if (values.size() > 0) begin
    agt_test_const_share t = new(env, values);
    test = t;
  end
  test.body();
endtask
