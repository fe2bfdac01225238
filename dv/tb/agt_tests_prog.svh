// =============================================================================
// agt_tests_prog.svh : rank program changes under load
// =============================================================================

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
// Class 3 (PRIO 4) changes program. Class 5 (PRIO 6, START_TAG, at most
// 25 Gb/s) and class 1 (PRIO 1, FINISH_TAG) are kept backlogged with 64 to
// 1,518 bytes from flows off source 3, so the wire never runs dry. Class 3
// sends 20 beats or more a packet, so each of its decisions fills the lead
// and the next comes a packet time later, when a continuation is listed
// again. A class 3 backlog loaded behind a pause then leaves in the ideal
// tiered order of its program.
class agt_test_prog extends agt_test_sched2;
  localparam int  CHANGED      = 3;
  localparam int  CHANGED_PRIO = 4;
  localparam int  ABOVE        = 5;
  localparam int  ABOVE_PRIO   = 6;
  localparam real ABOVE_GBPS   = 25.0;
  localparam int  BELOW        = 1;
  localparam int  BELOW_PRIO   = 1;
  localparam int  ALPHA        = 1;
  localparam int  DEPTH        = 4;
  localparam int  SETTLE       = 1000;
  localparam int  DRAIN_LIMIT  = 100000;
  localparam int  MIN_LEN      = 64;
  localparam int  MAX_LEN      = 1518;

  localparam int  EVENT_RANK   = 0;
  localparam int  EVENT_RATE   = 1;

  typedef struct {
    longint cycle;
    int     kind;
    int     value;
  } class_event_t;

  agt_sched_pkg::agt_sched_tier rules;
  agt_sched_pkg::agt_sched_tier ideal;
  class_event_t                 events [$];
  int                           first_rank;

  // Changed class as written
  bit          enabled;
  int          rank_now;
  int unsigned const_value = 32'h0001_2345;

  int          above_flows [$] = '{20, 21};
  int          below_flows [$] = '{24, 25, 26, 28};
  int          background_flows [$];
  bit          background_on;
  int          changed_flows [$];

  // Outcome counts
  int          refusals;
  int          changes;
  int          orders_checked;
  int          error_packets;

  function new(agt_env env);
    super.new(env);
    rules = new();
    ideal = new();
  endfunction

  function bit is_tag(int rank);
    return rank == START_TAG || rank == FINISH_TAG;
  endfunction

  function int unsigned class_base();
    return CLASS_BASE + BLOCK_STRIDE * CHANGED;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  task add_flow(int flow, int cls, int tier);
    env.regs.agt_flow(.inst(1), .flow(flow), .cls(cls), .tier(tier));
    rules.set_flow(flow, cls, tier);
    ideal.set_flow(flow, cls, tier);
    if (cls == CHANGED) changed_flows.push_back(flow);
  endtask

  task add_tier(int cls, int tier, int inv);
    env.regs.agt_tier(.inst(1), .cls(cls), .tier(tier), .inv_weight(inv));
    rules.set_tier(cls, tier, inv);
    ideal.set_tier(cls, tier, inv);
  endtask

  // Reserves hold every backlog of the test, so a lossy class drops nothing
  task setup(int rank);
    int cells = env.cfg.cells;
    env.regs.agt_class(.inst(1), .cls(ABOVE), .prio(ABOVE_PRIO), .rank(START_TAG), .min_cells(cells / 16),
                       .alpha_shift(ALPHA), .max_gbps(ABOVE_GBPS));
    env.regs.agt_class(.inst(1), .cls(BELOW), .prio(BELOW_PRIO), .rank(FINISH_TAG), .min_cells(cells / 8),
                       .alpha_shift(ALPHA));
    env.regs.agt_class(.inst(1), .cls(CHANGED), .prio(CHANGED_PRIO), .rank(agt_rank_e'(rank)),
                       .min_cells(3 * cells / 8), .alpha_shift(ALPHA), .const_value(const_value));
    rules.set_class(ABOVE, 1, ABOVE_PRIO, START_TAG, 0, 0, gbps_to_rate(ABOVE_GBPS));
    rules.set_class(BELOW, 1, BELOW_PRIO, FINISH_TAG);
    rules.set_class(CHANGED, 1, CHANGED_PRIO, rank, const_value);
    ideal.set_class(CHANGED, 1, CHANGED_PRIO, rank, const_value);
    enabled      = 1;
    rank_now     = rank;
    first_rank   = rank;

    add_tier(ABOVE, 0, 64);
    add_tier(BELOW, 0, 64);
    add_tier(BELOW, 1, 128);
    foreach (above_flows[i]) add_flow(above_flows[i], ABOVE, 0);
    foreach (below_flows[i]) add_flow(below_flows[i], BELOW, i % 2);
    background_flows = above_flows;
    foreach (below_flows[i]) background_flows.push_back(below_flows[i]);
  endtask

  // ---------------------------------------------------------------------------
  // Background load
  // ---------------------------------------------------------------------------
  task start_background();
    background_on = 1;
    fork
      while (background_on) begin
        foreach (background_flows[i])
          while (waiting(background_flows[i]) < DEPTH)
            void'(send_flow(background_flows[i], env.rng.range(MIN_LEN, MAX_LEN)));
        env.wait_cycles(64);
      end
    join_none
  endtask

  task pause_changed(bit on);
    logic [7:0] mask = on ? (8'h01 << CHANGED) : 8'h00;
    env.mac.set_pause(mask);
    rules.pause(env.sys.cycle, mask);
  endtask

  // ---------------------------------------------------------------------------
  // CLASS_CFG of the changed class
  // ---------------------------------------------------------------------------
  function logic [31:0] cfg_word(bit enable, int rank);
    return {20'h0, 4'(ALPHA), 3'(rank), 1'b0, 3'(CHANGED_PRIO), enable};
  endfunction

  // One write, with the mirrors updated when it is accepted. done is the
  // cycle in which PREADY was seen.
  task cfg_write(bit enable, int rank, output bit slverr, output longint done);
    logic [31:0] rdata;
    env.apb.access(1, class_base() + CLS_CFG, cfg_word(enable, rank), 4'hF, rdata, slverr);
    done = env.sys.cycle;
    if (slverr) return;
    env.cfg.cls_enable[CHANGED] = enable;
    env.cfg.rank[CHANGED]       = rank;
    enabled                     = enable;
    if (rank != rank_now) begin
      events.push_back('{done, EVENT_RANK, rank});
      changes++;
    end
    rank_now = rank;
  endtask

  // A clear is replayed once every decision judged after it was made after
  // the write, because the rule check keeps no cycles of a maximum rate.
  task set_max_rate(real gbps);
    int rate = gbps_to_rate(gbps);
    env.regs.write(class_base() + CLS_MAX_RATE, rate);
    events.push_back('{(rate == 0) ? env.sys.cycle + rules.lead_max + rules.rate_lag : env.sys.cycle,
                       EVENT_RATE, rate});
  endtask

  // A new program while a flow of the class surely waits in a list
  task refused_change(int rank, bit enable, string when);
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] want;
    bit          slverr;
    longint      done;
    want = cfg_word(enabled, rank_now);
    env.regs.read(class_base() + CLS_CFG, old_value);
    cfg_write(enable, rank, slverr, done);
    env.regs.read(class_base() + CLS_CFG, new_value);
    tb_check(old_value[11:0] == want[11:0] && old_value[16],
             $sformatf("%s: CLASS_CFG reads 0x%05h before the write, expected 0x%03h with BUSY", when,
                       old_value[16:0], want[11:0]));
    tb_check(slverr, $sformatf("%s: CLASS_CFG with ENABLE %0b and program %0d accepted at cycle %0d while busy",
                               when, enable, rank, done));
    tb_check(new_value[16:0] == old_value[16:0],
             $sformatf("%s: CLASS_CFG reads 0x%05h after a refused write, 0x%05h before", when, new_value[16:0],
                       old_value[16:0]));
    refusals += slverr;
  endtask

  task wait_idle(string when);
    logic [31:0] occ;
    logic [31:0] cfg;
    longint      start = env.sys.cycle;
    forever begin
      env.regs.read(class_base() + CLS_OCC_CELLS, occ);
      env.regs.read(class_base() + CLS_CFG, cfg);
      if (occ[13:0] == 0 && !cfg[16]) break;
      if (env.sys.cycle - start > DRAIN_LIMIT) begin
        tb_error($sformatf("%s: OCC_CELLS %0d and BUSY %0b after %0d cycles", when, occ[13:0], cfg[16],
                           DRAIN_LIMIT));
        break;
      end
      env.wait_cycles(50);
    end
  endtask

  // Write of a new program to the idle class, which must be taken
  task idle_change(int rank, string when);
    logic [31:0] cfg;
    logic [31:0] want;
    bit          slverr;
    longint      done;
    wait_idle(when);
    cfg_write(1, rank, slverr, done);
    want = cfg_word(1, rank);
    tb_check(!slverr, $sformatf("%s: program %0d refused at cycle %0d with OCC_CELLS and BUSY at zero", when, rank,
                                done));
    env.regs.read(class_base() + CLS_CFG, cfg);
    tb_check(cfg[16:0] == {5'h0, want[11:0]},
             $sformatf("%s: CLASS_CFG reads 0x%05h after the write, expected 0x%03h", when, cfg[16:0], want[11:0]));
  endtask

  // The firmware sequence: ENABLE cleared with PRIO and RANK kept, a packet
  // dropped with error 3, OCC_CELLS and BUSY at zero, then the new program
  // with ENABLE
  task change_program(int rank, int error_flow, string when);
    bit     slverr;
    longint done;
    agt_pkt p;
    if (enabled) begin
      cfg_write(0, rank_now, slverr, done);
      tb_check(!slverr, $sformatf("%s: clearing ENABLE refused at cycle %0d", when, done));
    end
    p = env.send(error_flow % NUM_SRC, error_flow, CHANGED, 1024, 0);
    wait_accepted(p);
    error_packets++;
    idle_change(rank, when);
  endtask

  // ---------------------------------------------------------------------------
  // Loads of the changed class
  // ---------------------------------------------------------------------------
  function int merge_gap();
    return (env.seed == 1) ? 100 : env.rng.range(64, 192);
  endfunction

  // The first packets one flow at a time, each merged before the next is
  // sent, so that a list holds its flows in the order sent. Then the rest.
  task load(int flows [$], int counts [$], int lengths [$], ref agt_pkt phase [$]);
    agt_pkt p;
    int     most = 0;
    foreach (flows[i]) begin
      if (counts[i] == 0) continue;
      p = send_flow(flows[i], lengths[i]);
      phase.push_back(p);
      wait_accepted(p);
      env.wait_cycles(merge_gap());
      if (counts[i] > most) most = counts[i];
    end
    for (int k = 1; k < most; k++)
      foreach (flows[i])
        if (k < counts[i]) phase.push_back(send_flow(flows[i], lengths[i]));
    foreach (phase[i]) wait_accepted(phase[i]);
  endtask

  function int sent_count(agt_pkt phase [$]);
    int n = 0;
    foreach (phase[i]) if (phase[i].fate == FATE_SENT) n++;
    return n;
  endfunction

  task wait_phase_sent(agt_pkt phase [$], string when);
    longint start = env.sys.cycle;
    while (sent_count(phase) < phase.size()) begin
      if (env.sys.cycle - start > DRAIN_LIMIT) begin
        tb_error($sformatf("%s: %0d of %0d packets sent after %0d cycles", when, sent_count(phase), phase.size(),
                           DRAIN_LIMIT));
        break;
      end
      env.wait_cycles(64);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Order of a phase
  // ---------------------------------------------------------------------------
  // The ideal order starts from the V and F_prev that the earlier phases left.
  // Under ARRIVAL and PACING the block ranks by the merge cycle, which the
  // ports show only to within merge_max, so such a phase only carries the
  // state, and the rule check judges its order.
  function void check_order(string when, int rank, agt_pkt phase [$], bit compare);
    agt_sched_pkg::agt_sched_packet_t packets [$];
    agt_sched_pkg::agt_sched_packet_t entry;
    int                               ids [$];
    int                               sent [$];
    int                               sorted [$];
    longint                           key_q [$];
    int                               difference;

    foreach (phase[i]) begin
      entry.id         = phase[i].uid;
      entry.flow       = phase[i].flow;
      entry.cls        = phase[i].cls;
      entry.length     = phase[i].len;
      entry.arrival    = phase[i].t_last;
      entry.first_beat = (phase[i].fate == FATE_SENT) ? phase[i].t_out_first : -1;
      entry.last_beat  = (phase[i].fate == FATE_SENT) ? phase[i].t_out_last : -1;
      packets.push_back(entry);
      if (phase[i].fate == FATE_SENT) begin
        key_q.push_back(phase[i].t_out_first);
        sent.push_back(phase[i].uid);
      end
    end
    ideal.set_class(CHANGED, 1, CHANGED_PRIO, rank, const_value);
    ideal.ideal_order(packets, ids, 1);
    if (!compare) return;

    agt_sched_pkg::agt_sched_sort_index(key_q, sorted);
    difference = -1;
    foreach (ids[i])
      if (i >= sorted.size() || sent[sorted[i]] != ids[i]) begin
        difference = i;
        break;
      end
    tb_info($sformatf("%s: program %0d, %0d of %0d packets in the ideal order, first start tag %0d, V left at %0d",
                      when, rank, (difference < 0) ? ids.size() : difference, ids.size(),
                      (ideal.ideal_start.size() > 0) ? ideal.ideal_start[0] : 0, ideal.ideal_v_of(CHANGED)));
    if (difference >= 0)
      for (int i = difference; i < difference + 4 && i < ids.size(); i++)
        tb_info($sformatf("%s: place %0d, ideal packet %0d of flow %0d at start tag %0d, sent packet %0d", when, i,
                          ids[i], flow_of_uid(phase, ids[i]), ideal.ideal_start[i],
                          (i < sorted.size()) ? sent[sorted[i]] : -1));
    tb_check(ideal.ideal_v_binds == 0,
             $sformatf("%s: premise of the ideal order: V ahead of F_prev in %0d continuations", when,
                       ideal.ideal_v_binds));
    tb_check(sorted.size() == ids.size() && difference < 0,
             $sformatf("%s: departure order of program %0d differs from the ideal order at place %0d of %0d", when,
                       rank, difference, ids.size()));
    orders_checked++;
  endfunction

  function int flow_of_uid(agt_pkt phase [$], int uid);
    foreach (phase[i]) if (phase[i].uid == uid) return phase[i].flow;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Rule check over the whole record
  // ---------------------------------------------------------------------------
  // Configuration events go ahead of the first beats of their cycle, and
  // first beats ahead of arrivals.
  function void replay_all(int flows [$]);
    agt_sched_pkg::agt_sched_packet_t packets [$];
    longint                           key_q [$];
    int                               event_q [$];
    int                               sorted [$];
    int                               index;
    int                               rank;
    int                               rate;
    class_event_t                     change;

    record(flows, packets);
    foreach (packets[i]) begin
      if (packets[i].first_beat < 0) continue;
      key_q.push_back(packets[i].arrival * 4 + 2);
      event_q.push_back(i);
      key_q.push_back(packets[i].first_beat * 4 + 1);
      event_q.push_back(-1 - i);
    end
    foreach (events[e]) begin
      key_q.push_back(events[e].cycle * 4);
      event_q.push_back(packets.size() + e);
    end
    agt_sched_pkg::agt_sched_sort_index(key_q, sorted);

    rank = first_rank;
    rate = 0;
    foreach (sorted[n]) begin
      index = event_q[sorted[n]];
      if (index >= packets.size()) begin
        change = events[index - packets.size()];
        if (change.kind == EVENT_RANK) rank = change.value;
        else rate = change.value;
        rules.set_class(CHANGED, 1, CHANGED_PRIO, rank, const_value, 0, rate);
      end else if (index >= 0) rules.arrive(packets[index]);
      else rules.depart(packets[-1 - index].id, packets[-1 - index].first_beat);
    end
  endfunction

  task finish(string name);
    int flows [$];
    background_on = 0;
    env.drain();
    flows = changed_flows;
    foreach (background_flows[i]) flows.push_back(background_flows[i]);
    check_delivery(flows);
    replay_all(flows);
    tb_check(rules.report(name), "tier rules of the scheduling model broken");
    tb_info($sformatf("%s: %0d program changes, %0d writes refused while busy, %0d orders against the ideal, %0d packets sent to the disabled class",
                      name, changes, refusals, orders_checked, error_packets));
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// sched3_prog_round and sched3_prog_finish: a program per phase
// -----------------------------------------------------------------------------
// Class 3 holds four lists of two flows each, the fourth list joining from the
// second phase with no record. Each phase loads the lists behind a pause,
// with one length per list and one count per flow of a list, so that the two
// flows of a list keep equal records. A write of another program is refused
// while the backlog waits, the pause is released, and the departure order
// under START_TAG, FINISH_TAG and CONSTANT is compared with the ideal order
// from the records that the earlier phases left. The firmware sequence then
// changes the program, and the next load follows the write at once.
//
// sched3_prog_round runs START_TAG, a phase of each other program and
// START_TAG again after each. sched3_prog_finish alternates FINISH_TAG
// and START_TAG over lists of inverse weights 16 to 256. Seed 1 runs the
// other programs as FINISH_TAG, ARRIVAL, CONSTANT, PACING, flows 40 to 47,
// tiers 0 to 3, lengths 1,024, 1,536, 2,048 and 1,280 bytes and counts of
// 2 + (3 x phase + 2 x list) mod 5. Other seeds draw the order of the other
// programs, the flows, the tier of each list, inverse weights of 16 to 256
// and per phase a length of 1,024 to 2,048 bytes and a count of 2 to 6 for
// each list.
class agt_test_sched3_prog_phases extends agt_test_prog;
  localparam int LISTS = 4;

  string name;
  int    programs [$];
  int    flows [$];
  int    tiers [$] = '{0, 1, 2, 3};
  int    invs [$];
  int    lengths [$] = '{1344, 1536, 2048, 1280};

  function new(agt_env env, string test_name);
    super.new(env);
    name = test_name;
    if (name == "sched3_prog_finish") begin
      programs = '{FINISH_TAG, START_TAG, FINISH_TAG, START_TAG};
      invs     = '{16, 64, 256, 64};
    end else begin
      programs = '{START_TAG, FINISH_TAG, START_TAG, ARRIVAL, START_TAG, CONSTANT, START_TAG, PACING, START_TAG};
      invs     = '{64, 128, 256, 64};
    end
    for (int i = 0; i < 2 * LISTS; i++) flows.push_back(40 + i);
  endfunction

  function void draw();
    int others [$];
    int used [int];
    for (int i = 1; i < programs.size(); i += 2) others.push_back(programs[i]);
    for (int i = others.size() - 1; i > 0; i--) begin
      int j     = env.rng.range(0, i);
      int value = others[i];
      others[i] = others[j];
      others[j] = value;
    end
    if (programs[0] == START_TAG)
      foreach (others[i]) programs[2 * i + 1] = others[i];
    foreach (flows[i]) begin
      int f;
      do f = env.rng.range(100, env.cfg.flows - 1);
      while (used.exists(f) || f == 20 || f == 21 || f == 24 || f == 25 || f == 26 || f == 28);
      used[f] = 1;
      flows[i] = f;
    end
    for (int i = LISTS - 1; i > 0; i--) begin
      int j     = env.rng.range(0, i);
      int value = tiers[i];
      tiers[i] = tiers[j];
      tiers[j] = value;
    end
    foreach (invs[i]) invs[i] = env.rng.range(16, 256);
  endfunction

  function int count_of(int phase, int list);
    if (list == LISTS - 1 && phase == 0) return 0;
    if (env.seed == 1) return 2 + (3 * phase + 2 * list) % 5;
    return env.rng.range(2, 6);
  endfunction

  function int other_program();
    int rank;
    do rank = env.rng.range(START_TAG, CONSTANT);
    while (rank == rank_now);
    return rank;
  endfunction

  task body();
    agt_pkt phase_pkts [$];
    int     counts [$];
    int     phase_lengths [$];
    string  when;

    if (env.seed != 1) draw();
    tb_info($sformatf("programs%s, flows %0d to %0d in pairs, tiers %0d %0d %0d %0d, inverse weights %0d %0d %0d %0d",
                      programs_text(), flows[0], flows[flows.size() - 1], tiers[0], tiers[1], tiers[2], tiers[3],
                      invs[0], invs[1], invs[2], invs[3]));

    env.power_on();
    env.sb.no_drop = 1;
    setup(programs[0]);
    for (int l = 0; l < LISTS; l++) begin
      add_tier(CHANGED, tiers[l], invs[l]);
      add_flow(flows[2 * l], CHANGED, tiers[l]);
      add_flow(flows[2 * l + 1], CHANGED, tiers[l]);
    end
    start_background();
    env.wait_cycles(2000);

    foreach (programs[phase]) begin
      when = $sformatf("phase %0d", phase);
      phase_pkts.delete();
      counts.delete();
      phase_lengths.delete();
      pause_changed(1);
      if (phase > 0) change_program(programs[phase], flows[0], when);

      // Backlog behind the pause
      for (int l = 0; l < LISTS; l++) begin
        int count  = count_of(phase, l);
        int length = (env.seed == 1) ? lengths[l] : env.rng.range(1280, 2048);
        counts.push_back(count);
        counts.push_back(count);
        phase_lengths.push_back(length);
        phase_lengths.push_back(length);
      end
      load(flows, counts, phase_lengths, phase_pkts);
      env.wait_cycles(SETTLE);
      refused_change(other_program(), 1, when);
      refused_change(other_program(), 0, when);

      // Released
      pause_changed(0);
      wait_phase_sent(phase_pkts, when);
      check_order(when, programs[phase], phase_pkts, programs[phase] != ARRIVAL && programs[phase] != PACING);
    end
    finish(name);
  endtask

  function string programs_text();
    string text = "";
    foreach (programs[i]) text = {text, $sformatf(" %0d", programs[i])};
    return text;
  endfunction
endclass

// -----------------------------------------------------------------------------
// sched3_prog_stalled: long backlogs while V stands still
// -----------------------------------------------------------------------------
// Class 3 runs ARRIVAL with a maximum rate of 10 Gb/s, so its backlog of
// 9,216-byte packets leaves slowly, and V stands still as the specification
// gives for a time-based program. Four flows X in two lists of inverse weight
// 8,191, the largest the block accepts, hold 3 to 6 packets each. A block
// that appended them at F_prev would leave each X record a span further ahead
// of V for every packet, three spans or more, and the first X packets would
// go after every Y packet of the tag phase below. Once two packets have
// left, or five are left, the class is paused, writes of the new program are
// refused with ENABLE set and clear, ENABLE is cleared under the backlog,
// and a write of the new program with ENABLE is refused again. The pause and
// the shaper are then lifted, and the program is written once the class is
// idle.
//
// The tag phase loads X with two packets a flow and two fresh flows Y of
// 4,096 bytes with six, behind a pause. Each X record is V plus one span, so
// the first X packets go after the Y packets whose tags are lower, and the
// order is compared with the ideal order. The test then runs CONSTANT in the
// same way and changes to FINISH_TAG.
//
// Seed 1 runs X as flows 60 to 63 in tiers 0 and 1 with 3, 5, 4 and 6
// packets, Y as flows 64 and 65 in tier 2. Other seeds draw the flows, the
// three tiers, X lengths of 8,192 to 9,216 bytes, Y lengths of 2,048 to 4,096
// bytes, 3 to 7 packets per X flow and a rate of 10 to 15 Gb/s.
class agt_test_sched3_prog_stalled extends agt_test_prog;
  localparam int X_INV    = INV_WEIGHT_MAX;
  localparam int X_TAG    = 2;
  localparam int Y_TAG    = 6;
  localparam int FEW      = 2;
  localparam int HELD     = 5;

  int  x_flows [$]   = '{60, 61, 62, 63};
  int  y_flows [$]   = '{64, 65};
  int  tiers [$]     = '{0, 1, 2};
  int  x_length      = 9216;
  int  y_length      = 4096;
  int  x_stalled [$] = '{3, 5, 4, 6};
  real shaped_gbps   = 10.0;
  int  y_inv;

  function new(agt_env env);
    super.new(env);
  endfunction

  function void draw();
    int used [int];
    int all [$];
    for (int i = 0; i < 6; i++) begin
      int f;
      do f = env.rng.range(100, env.cfg.flows - 1);
      while (used.exists(f));
      used[f] = 1;
      all.push_back(f);
    end
    foreach (x_flows[i]) x_flows[i] = all[i];
    foreach (y_flows[i]) y_flows[i] = all[4 + i];
    used.delete();
    foreach (tiers[i]) begin
      int t;
      do t = env.rng.range(0, env.cfg.tiers - 1);
      while (used.exists(t));
      used[t] = 1;
      tiers[i] = t;
    end
    x_length    = env.rng.range(8192, 9216);
    y_length    = env.rng.range(2048, 4096);
    foreach (x_stalled[i]) x_stalled[i] = env.rng.range(3, 7);
    shaped_gbps = real'(env.rng.range(10, 15));
  endfunction

  // A time-based program with a long backlog, ended by the write of rank
  task stalled_phase(int rank, string when);
    agt_pkt phase [$];
    int     lengths [$];
    longint start;
    bit     slverr;
    longint done;

    set_max_rate(shaped_gbps);
    foreach (x_flows[i]) lengths.push_back(x_length);
    load(x_flows, x_stalled, lengths, phase);

    // Few leave. After the pause at most the packet in flight, the lead and
    // two more can start, so five unsent packets leave one listed.
    start = env.sys.cycle;
    while (sent_count(phase) < FEW && phase.size() - sent_count(phase) > HELD &&
           env.sys.cycle - start < DRAIN_LIMIT)
      env.wait_cycles(64);
    tb_info($sformatf("%s: %0d of %0d packets sent %0d cycles after the load at %0.0f Gb/s", when,
                      sent_count(phase), phase.size(), env.sys.cycle - start, shaped_gbps));
    tb_check(phase.size() - sent_count(phase) >= HELD,
             $sformatf("stimulus: %0d of %0d packets unsent at the pause, %0d needed", phase.size() - sent_count(phase),
                       phase.size(), HELD));

    // Refusals with the backlog held
    pause_changed(1);
    env.wait_cycles(SETTLE);
    refused_change(rank, 1, {when, ", backlog"});
    refused_change(rank, 0, {when, ", backlog"});
    cfg_write(0, rank_now, slverr, done);
    tb_check(!slverr, $sformatf("%s: clearing ENABLE with the backlog refused at cycle %0d", when, done));
    refused_change(rank, 1, {when, ", ENABLE clear"});
    tb_info($sformatf("%s: %0d of %0d packets still queued at the refusals", when,
                      phase.size() - sent_count(phase), phase.size()));

    // Drained at the line rate, then the new program
    pause_changed(0);
    set_max_rate(0.0);
    wait_phase_sent(phase, when);
    check_order(when, rank_now, phase, 0);
    change_program(rank, x_flows[0], when);
  endtask

  // A tag program from the records the stalled phase left
  task tag_phase(string when);
    agt_pkt phase [$];
    int     flows [$];
    int     counts [$];
    int     lengths [$];
    int     other;
    foreach (y_flows[i]) begin
      flows.push_back(y_flows[i]);
      counts.push_back(Y_TAG);
      lengths.push_back(y_length);
    end
    foreach (x_flows[i]) begin
      flows.push_back(x_flows[i]);
      counts.push_back(X_TAG);
      lengths.push_back(x_length);
    end
    load(flows, counts, lengths, phase);
    env.wait_cycles(SETTLE);
    other = (rank_now == START_TAG) ? FINISH_TAG : START_TAG;
    refused_change(other, 1, when);
    pause_changed(0);
    wait_phase_sent(phase, when);
    check_order(when, rank_now, phase, 1);
    report_x(when, phase);
  endtask

  // Place of the first X departure in the phase
  function void report_x(string when, agt_pkt phase [$]);
    int first_x   = -1;
    int y_before  = 0;
    foreach (phase[i]) begin
      bit is_x = 0;
      foreach (x_flows[k]) if (phase[i].flow == x_flows[k]) is_x = 1;
      if (is_x && (first_x < 0 || phase[i].t_out_first < phase[first_x].t_out_first)) first_x = i;
    end
    if (first_x < 0) return;
    foreach (phase[i])
      if (phase[i].t_out_first < phase[first_x].t_out_first) y_before++;
    tb_info($sformatf("%s: first X packet left after %0d Y packets, X record one span (%0d) ahead of V", when, y_before,
                      longint'(x_length) * X_INV));
  endfunction

  task body();
    if (env.seed != 1) draw();
    y_inv = int'((longint'(x_length) * X_INV * 2) / (5 * y_length));
    if (y_inv > X_INV) y_inv = X_INV;
    tb_info($sformatf("X flows %0d %0d in tier %0d and %0d %0d in tier %0d with %0d %0d %0d %0d packets of %0d bytes, Y flows %0d %0d in tier %0d (inverse weight %0d) of %0d bytes, %0.0f Gb/s",
                      x_flows[0], x_flows[1], tiers[0], x_flows[2], x_flows[3], tiers[1], x_stalled[0],
                      x_stalled[1], x_stalled[2], x_stalled[3], x_length, y_flows[0], y_flows[1], tiers[2], y_inv,
                      y_length, shaped_gbps));

    env.power_on();
    env.sb.no_drop = 1;
    setup(ARRIVAL);
    add_tier(CHANGED, tiers[0], X_INV);
    add_tier(CHANGED, tiers[1], X_INV);
    add_tier(CHANGED, tiers[2], y_inv);
    foreach (x_flows[i]) add_flow(x_flows[i], CHANGED, tiers[i / 2]);
    foreach (y_flows[i]) add_flow(y_flows[i], CHANGED, tiers[2]);
    start_background();
    env.wait_cycles(2000);

    stalled_phase(START_TAG, "ARRIVAL to START_TAG");
    pause_changed(1);
    tag_phase("START_TAG after ARRIVAL");
    change_program(CONSTANT, x_flows[0], "START_TAG to CONSTANT");
    stalled_phase(FINISH_TAG, "CONSTANT to FINISH_TAG");
    pause_changed(1);
    tag_phase("FINISH_TAG after CONSTANT");
    finish("sched3_prog_stalled");
  endtask
endclass

// -----------------------------------------------------------------------------
// sched3_prog_race: a program write against the ranking of a flow
// -----------------------------------------------------------------------------
// Class 3 runs ARRIVAL and is paused. In each round a 1,024-byte packet of
// flow P arrives around a write of START_TAG with ENABLE set. The write is
// accepted exactly when P has not had its class read, and then P is ranked
// under START_TAG, and it is refused when P is already ranked under ARRIVAL.
// A write done before P's last beat must be accepted. Flows Q1 and Q2 of
// another list then load four packets each and P two more. Under START_TAG
// P's record is one span of its lower weight ahead of V and its first packet
// goes after the Q packets with lower tags, in the ideal order. Under
// ARRIVAL P's first packet goes first. The class goes back to ARRIVAL while
// idle after each accepted round.
//
// Seed 1 runs P as flow 103 in tier 1 (inverse weight 160), Q as flows 40 and
// 41 in tier 0 (64), and the write started 80 cycles before P's packet, 600
// cycles after it, and from 30 before to 102 after in steps of 12. Other
// seeds draw Q, P on source 3, the two tiers, Q's inverse weight of 16 to 128
// and P's of more than two and less than five times it, and move the steps by
// 0 to 11 cycles.
class agt_test_sched3_prog_race extends agt_test_prog;
  localparam int LENGTH   = 1024;
  localparam int Q_COUNT  = 4;
  localparam int P_COUNT  = 3;

  int p_flow      = 103;
  int q_flows [$] = '{40, 41};
  int p_tier      = 1;
  int q_tier      = 0;
  int p_inv       = 160;
  int q_inv       = 64;
  int offsets [$];

  function new(agt_env env);
    super.new(env);
    offsets.push_back(-80);
    for (int w = -30; w <= 102; w += 12) offsets.push_back(w);
    offsets.push_back(600);
  endfunction

  function void draw();
    int shift = env.rng.range(0, 11);
    p_flow = 4 * env.rng.range(30, env.cfg.flows / 4 - 1) + 3;
    do begin
      q_flows[0] = env.rng.range(100, env.cfg.flows - 1);
      q_flows[1] = env.rng.range(100, env.cfg.flows - 1);
    end while (q_flows[0] == q_flows[1] || q_flows[0] == p_flow || q_flows[1] == p_flow);
    p_tier = env.rng.range(0, env.cfg.tiers - 1);
    do q_tier = env.rng.range(0, env.cfg.tiers - 1);
    while (q_tier == p_tier);
    q_inv = env.rng.range(16, 128);
    p_inv = q_inv * env.rng.range(2, 4) + env.rng.range(1, q_inv - 1);
    for (int i = 1; i < offsets.size() - 1; i++) offsets[i] += shift;
  endfunction

  task body();
    agt_pkt warm [$];
    agt_pkt phase [$];
    agt_pkt first;
    bit     slverr;
    longint done;
    bit     accepted;
    bit     first_out;
    string  when;
    int     accepted_rounds = 0;
    int     refused_rounds  = 0;
    int     racing          = 0;
    int     counts [$];
    int     lengths [$];

    if (env.seed != 1) draw();
    tb_info($sformatf("P flow %0d in tier %0d (inverse weight %0d), Q flows %0d %0d in tier %0d (%0d), %0d rounds",
                      p_flow, p_tier, p_inv, q_flows[0], q_flows[1], q_tier, q_inv, offsets.size()));

    env.power_on();
    env.sb.no_drop = 1;
    setup(ARRIVAL);
    add_tier(CHANGED, p_tier, p_inv);
    add_tier(CHANGED, q_tier, q_inv);
    add_flow(p_flow, CHANGED, p_tier);
    foreach (q_flows[i]) add_flow(q_flows[i], CHANGED, q_tier);
    start_background();
    env.wait_cycles(2000);

    // Records one span ahead of V under ARRIVAL
    warm.push_back(send_flow(p_flow, LENGTH));
    foreach (q_flows[i]) warm.push_back(send_flow(q_flows[i], LENGTH));
    foreach (warm[i]) wait_accepted(warm[i]);
    wait_phase_sent(warm, "warm-up");
    check_order("warm-up", ARRIVAL, warm, 0);
    counts  = '{Q_COUNT, Q_COUNT};
    lengths = '{LENGTH, LENGTH};

    foreach (offsets[r]) begin
      when = $sformatf("round %0d", r);
      phase.delete();

      // P's packet and the write, offsets[r] cycles apart
      pause_changed(1);
      env.wait_cycles(64);
      fork
        begin
          if (offsets[r] > 0) env.wait_cycles(offsets[r]);
          cfg_write(1, START_TAG, slverr, done);
        end
        begin
          if (offsets[r] < 0) env.wait_cycles(-offsets[r]);
          first = send_flow(p_flow, LENGTH);
          wait_accepted(first);
        end
      join
      phase.push_back(first);
      accepted = !slverr;
      if (accepted) accepted_rounds++;
      else refused_rounds++;
      if (accepted && done >= first.t_first) racing++;
      tb_info($sformatf("%s: write done at cycle %0d, P's first beat %0d and last beat %0d: %s", when, done,
                        first.t_first, first.t_last, accepted ? "accepted" : "refused"));
      if (done + 2 <= first.t_last)
        tb_check(accepted, $sformatf("%s: START_TAG refused at cycle %0d, before P's last beat at %0d", when, done,
                                     first.t_last));

      // The rest behind the pause
      load(q_flows, counts, lengths, phase);
      for (int k = 1; k < P_COUNT; k++) phase.push_back(send_flow(p_flow, LENGTH));
      foreach (phase[i]) wait_accepted(phase[i]);
      env.wait_cycles(SETTLE);
      refused_change(accepted ? ARRIVAL : START_TAG, 1, when);
      pause_changed(0);
      wait_phase_sent(phase, when);

      // Program of P's rank
      check_order(when, rank_now, phase, accepted);
      if (!accepted) begin
        first_out = 1;
        foreach (phase[i]) if (phase[i] != first && phase[i].t_out_first < first.t_out_first) first_out = 0;
        tb_check(first_out, $sformatf("%s: write refused, but P's packet ranked under ARRIVAL did not leave first",
                                      when));
      end
      if (accepted) idle_change(ARRIVAL, {when, ", back to ARRIVAL"});
    end

    tb_info($sformatf("%0d rounds accepted, %0d of them with the write after P's first beat, %0d refused",
                      accepted_rounds, racing, refused_rounds));
    tb_check(accepted_rounds > 0 && refused_rounds > 0 && racing > 0,
             "stimulus: a write accepted during P's arrival and a write refused were not both reached");
    finish("sched3_prog_race");
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_prog_test(string name, agt_env env, output bit found);
  agt_test test;
  found = 1'b1;
  case (name)
    "sched3_prog_round",
    "sched3_prog_finish":  begin agt_test_sched3_prog_phases  t = new(env, name); test = t; end
    "sched3_prog_stalled": begin agt_test_sched3_prog_stalled t = new(env);       test = t; end
    "sched3_prog_race":    begin agt_test_sched3_prog_race    t = new(env);       test = t; end
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test.body();
endtask
