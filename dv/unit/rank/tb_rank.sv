// =============================================================================
// tb_rank.sv : agt_rank unit testbench
// =============================================================================

module tb_rank;
  import agt_pkg::*;

  localparam int unsigned FLOWS = 64;
  localparam int unsigned TIERS = 32;
  localparam int unsigned SCRUB_W = 10;
  localparam int unsigned VISIT_GAP = (2 ** SCRUB_W) / FLOWS - 1;
  localparam int unsigned RAND_FLOWS = 48;
  localparam int unsigned RAND_CLASS = 6;
  localparam int unsigned ROUNDS = 250;
  localparam longint LAP = 64'd1 << 30;
  localparam longint WATCHDOG = 400000;
  localparam int unsigned HIST_DEPTH = agt_rank_pkg::HIST_DEPTH;
  localparam int unsigned HIST_KEEP = 512;
  localparam longint START_LEAD = longint'(agt_rank_pkg::START_LEAD);

  // Directed flows and lists
  localparam int unsigned FLOW_X = 48;
  localparam int unsigned FLOW_Y = 49;
  localparam int unsigned FLOW_Z = 50;
  localparam int unsigned FLOW_HAZ_A = 51;
  localparam int unsigned FLOW_HAZ_B = 52;
  localparam int unsigned FLOW_MOVE = 53;
  localparam int unsigned FLOW_REACT = 54;
  localparam int unsigned FLOW_PUSHER = 55;
  localparam int unsigned FLOW_HIST = 56;
  localparam int unsigned HIST_FLOWS = 8;

  typedef struct {
    int unsigned flow;
    int unsigned       list;
    longint            value;
    int unsigned       len;
  } entry_t;

  // A request from its accept to its lookup. The alternative is the start
  // tag the request would get with V of cycle look - alt_back, to show that
  // a directed case can tell the two apart.
  typedef struct {
    rank_req_t   req;
    int unsigned cls;
    int unsigned list;
    int unsigned weight;
    longint      accept;
    longint      look;
    longint      seq;
    bit          has_alt;
    int unsigned alt_back;
  } look_t;

  // Outcome of the last lookup in the model
  typedef struct {
    longint      look;
    longint      accept;
    longint      age;
    bit          used_hist;
    longint      v_used;
    longint      v_look;
    bit          had_prev;
    longint      f_prev;
    longint      start;
    longint      alt_start;
    bit          capped;
  } outcome_t;

  // A decision's start tag, from its pop event to its packet start
  typedef struct {
    bit          has_tag;
    int unsigned cls;
    longint      start;
    longint      cycle;
  } start_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and device under test
  // ---------------------------------------------------------------------------
  logic                                     clk;
  logic                                     rst_n;
  logic                                     init_done;
  logic                                     req_valid;
  rank_req_t                                req;
  logic                                     req_ready;
  logic                                     app_valid;
  tier_app_t                                app;
  logic                                     app_ready;
  logic                                     pop_valid;
  pop_ev_t                                  pop;
  logic                                     refund_valid;
  logic                                     refund_empty;
  logic                                     pkt_start;
  class_cfg_t [NUM_CLASS-1:0]               class_cfg;
  logic       [MAX_LISTS-1:0][WEIGHT_W-1:0] inv_weight;
  logic                                     weight_wr_valid;
  logic       [   LIST_W-1:0]               weight_wr_list;
  logic       [ WEIGHT_W-1:0]               weight_wr_value;
  logic       [   LIST_W-1:0]               weight_rd_list;
  logic       [ WEIGHT_W-1:0]               weight_rd_value;
  logic                                     cfg_valid;
  cfg_req_t                                 cfg;
  logic                                     cfg_ack;
  flow_cfg_t                                cfg_rdata;
  logic       [NUM_CLASS-1:0]               class_busy;
  logic       [NUM_CLASS-1:0][ VALUE_W-1:0] vtime;
  logic       [   TIME_W-1:0]               now;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  agt_rank #(
      .FLOWS  (FLOWS),
      .TIERS  (TIERS),
      .SCRUB_W(SCRUB_W)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_now         (now),
      .o_init_done   (init_done),
      .i_req_valid   (req_valid),
      .i_req         (req),
      .o_req_ready   (req_ready),
      .o_app_valid   (app_valid),
      .o_app         (app),
      .i_app_ready   (app_ready),
      .i_pop_ev_valid(pop_valid),
      .i_pop_ev      (pop),
      .i_refund_valid(refund_valid),
      .i_refund_empty(refund_empty),
      .i_pkt_start   (pkt_start),
      .o_vtime       (vtime),
      .i_class_cfg   (class_cfg),
      .i_cfg_valid   (cfg_valid),
      .i_cfg         (cfg),
      .o_cfg_ack     (cfg_ack),
      .o_cfg_rdata   (cfg_rdata),
      .o_class_busy  (class_busy),
      .i_weight_wr_valid(weight_wr_valid),
      .i_weight_wr_list (weight_wr_list),
      .i_weight_wr_value(weight_wr_value),
      .i_weight_rd_list (weight_rd_list),
      .o_weight_rd_value(weight_rd_value)
  );

  // ---------------------------------------------------------------------------
  // One-cycle resets
  // ---------------------------------------------------------------------------
  // Idle units after a single reset edge from random power-up state, with the
  // assertions on. Nothing moves V, so no lap change, wrap or append may be
  // seen through the initialization sweep and the history fill.
  localparam int unsigned RESET_UNITS = 8;
  localparam int unsigned RESET_CYCLES = FLOWS + HIST_DEPTH + 64;

  logic                                         quick_rst_n;
  logic        [RESET_UNITS-1:0]                quick_app_valid;
  logic        [RESET_UNITS-1:0]                quick_cfg_ack;
  logic        [RESET_UNITS-1:0]                quick_init_done;
  logic        [RESET_UNITS-1:0]                quick_lap_change;
  logic        [RESET_UNITS-1:0]                quick_vtime_wrap;
  logic        [RESET_UNITS-1:0][NUM_CLASS-1:0] quick_class_busy;
  logic        [RESET_UNITS-1:0]                quick_busy;
  int unsigned                                  quick_errors;
  int unsigned                                  quick_cover_errors;
  logic                                         quick_done;

  for (genvar unit = 0; unit < RESET_UNITS; unit++) begin : g_quick
    /* verilator lint_off PINCONNECTEMPTY */
    agt_rank #(
        .FLOWS  (FLOWS),
        .TIERS  (TIERS),
        .SCRUB_W(SCRUB_W)
    ) u_quick (
        .i_clk            (clk),
        .i_rst_n          (quick_rst_n),
        .i_now            (now),
        .o_init_done      (quick_init_done[unit]),
        .i_req_valid      (1'b0),
        .i_req            ('0),
        .o_req_ready      (),
        .o_app_valid      (quick_app_valid[unit]),
        .o_app            (),
        .i_app_ready      (1'b1),
        .i_pop_ev_valid   (1'b0),
        .i_pop_ev         ('0),
        .i_refund_valid   (1'b0),
        .i_refund_empty   (1'b0),
        .i_pkt_start      (1'b0),
        .o_vtime          (),
        .i_class_cfg      (class_cfg),
        .i_cfg_valid      (1'b0),
        .i_cfg            ('0),
        .o_cfg_ack        (quick_cfg_ack[unit]),
        .o_cfg_rdata      (),
        .o_class_busy     (quick_class_busy[unit]),
        .i_weight_wr_valid(1'b0),
        .i_weight_wr_list ('0),
        .i_weight_wr_value('0),
        .i_weight_rd_list ('0),
        .o_weight_rd_value()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign quick_busy[unit] = quick_app_valid[unit] || quick_cfg_ack[unit]
                              || (quick_class_busy[unit] != '0);
    assign quick_lap_change[unit] = u_quick.u_cover.lap_change;
    assign quick_vtime_wrap[unit] = u_quick.u_cover.vtime_wrap;
  end

  tb_reset_watch #(
      .NAME  ("tb_rank"),
      .UNITS (RESET_UNITS),
      .CYCLES(RESET_CYCLES)
  ) u_quick_watch (
      .i_clk      (clk),
      .i_busy     (quick_busy),
      .i_init_done(quick_init_done),
      .o_rst_n    (quick_rst_n),
      .o_errors   (quick_errors),
      .o_done     (quick_done)
  );

  // Cover points in the cycles the watch samples
  initial begin
    quick_cover_errors = 0;
    @(posedge clk);
    @(negedge clk);
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      if (quick_lap_change != '0 || quick_vtime_wrap != '0) begin
        quick_cover_errors++;
        $display("FAIL tb_rank: lap change %b, V wrap %b seen after a one-cycle reset",
                 quick_lap_change, quick_vtime_wrap);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------
  longint unsigned rng_state;

  function automatic int unsigned rnd32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int unsigned rnd(input int unsigned n);
    return rnd32() % n;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model: exact 64-bit virtual times and tags
  // ---------------------------------------------------------------------------
  longint      vext        [NUM_CLASS];
  longint      fext        [    FLOWS];
  bit          fvalid      [    FLOWS];
  int unsigned m_cls       [    FLOWS];
  int unsigned m_tier      [    FLOWS];
  bit          busy        [    FLOWS];
  entry_t      inflight    [        $];
  tier_app_t   expq        [        $];
  time         exp_time_q  [        $];
  longint      exp_ext_q   [        $];
  look_t       look_q      [        $];
  longint      exp_pushed;
  longint      exp_popped;
  longint      last_look;
  int unsigned last_look_flow;
  outcome_t    outcome;
  outcome_t    outcome_q   [        $];
  int unsigned hist_lookups;
  int unsigned hist_moved;
  start_t      decided_q   [        $];
  start_t      sent_q      [        $];
  int unsigned wraps_seen;
  int unsigned checks;
  int unsigned stalls_seen;
  int unsigned caps_seen;
  int unsigned dut_caps;

  function automatic bit tag_prog(input int unsigned cls);
    return (class_cfg[cls].prog == RANK_START_TAG) || (class_cfg[cls].prog == RANK_FINISH_TAG);
  endfunction

  function automatic longint lmax(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  // A start tag more than START_LEAD ahead of V of the lookup cycle is
  // taken as that V + START_LEAD. Only F_prev can lead V.
  function automatic longint cap_start(input longint start, input longint v_look);
    return (start > v_look + START_LEAD) ? v_look + START_LEAD : start;
  endfunction

  // ---------------------------------------------------------------------------
  // Virtual time history
  // ---------------------------------------------------------------------------
  // V seen in every cycle since reset, as the cycle check below compares it,
  // and the time base. Cycle t has the time now_base + t modulo 2^32.
  longint hist_cycle  [HIST_KEEP];
  longint hist_v      [HIST_KEEP] [NUM_CLASS];
  longint reset_cycle;
  longint lap_move    [NUM_CLASS];
  longint now_base;
  bit     in_reset;

  function automatic logic [TIME_W-1:0] time_of(input longint t);
    return TIME_W'(now_base + t);
  endfunction

  assign now = TIME_W'(now_base + cycle);

  function automatic longint v_at(input longint t, input int unsigned cls);
    if (hist_cycle[t%HIST_KEEP] != t) $fatal(1, "FAIL: testbench has no V of cycle %0d", t);
    return hist_v[t%HIST_KEEP][cls];
  endfunction

  // The start tag takes V of the time cycle a when the lookup r is 1 to 127
  // cycles after it, at least 128 cycles after reset, and V kept its lap
  // count from a to r. Otherwise it takes V of r, which is also V of a for
  // a = r.
  function automatic bit time_cycle_used(input longint look, input longint age,
                                         input int unsigned cls);
    if ((age <= 0) || (age > HIST_DEPTH - 1) || (look - reset_cycle < HIST_DEPTH)) return 1'b0;
    return (v_at(look - age, cls) / LAP) == (v_at(look, cls) / LAP);
  endfunction

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // A request taken in cycle T is looked up in T + 1, or in T + 2 when the
  // request looked up in T was of the same flow. Its append is queued with
  // the class, list and weight of the accept, and its value is filled in at
  // the lookup.
  function automatic void model_req(input rank_req_t r, input bit has_alt = 1'b0,
                                    input int unsigned alt_back = 0);
    look_t     l;
    tier_app_t exp_app;
    l.req      = r;
    l.cls      = m_cls[r.flow];
    l.list     = l.cls * MAX_TIERS + m_tier[r.flow];
    l.weight   = inv_weight[l.list];
    l.accept   = cycle;
    l.look     = cycle + 1;
    if ((last_look == cycle) && (last_look_flow == r.flow)) l.look++;
    l.seq      = exp_pushed++;
    l.has_alt  = has_alt;
    l.alt_back = alt_back;
    look_q.push_back(l);
    last_look        = l.look;
    last_look_flow   = r.flow;
    busy[r.flow]     = 1'b1;
    exp_app.list     = LIST_W'(l.list);
    exp_app.flow     = r.flow;
    exp_app.value    = '0;
    exp_app.len      = r.len;
    expq.push_back(exp_app);
    exp_time_q.push_back($time);
    exp_ext_q.push_back(0);
  endfunction

  // Only a tag program starts at F_prev
  function automatic bit take_prev(int unsigned flow, int unsigned cls, longint v);
    return fvalid[flow] && (fext[flow] > v) && (class_cfg[cls].prog inside {RANK_START_TAG, RANK_FINISH_TAG});
  endfunction

  // Lookup waiting for its tag stage
  typedef struct {
    bit          valid;
    longint      look;
    longint      seq;
    int unsigned flow;
    int unsigned cls;
    rank_req_t   req;
    longint      span;
    bit          had_prev;
    longint      f_prev;
    longint      v_used;
    longint      v_look;
    bit          capped;
    bit          has_alt;
    longint      v_alt;
    longint      start;
    longint      finish;
    longint      value;
  } tag_look_t;

  tag_look_t   tag_look;
  int unsigned tag_refits;

  // One lookup: S = max(F_prev, V) under a tag program, at most V of the
  // lookup + START_LEAD, and V under the others, F = S + L x inv_weight
  function automatic void model_look(input look_t l);
    int unsigned flow;
    int unsigned index;
    longint      v_used;
    longint      start;
    longint      finish;
    longint      value;
    flow              = l.req.flow;
    outcome.look      = l.look;
    outcome.accept    = l.accept;
    outcome.age       = longint'($signed(time_of(l.look) - l.req.eligible));
    outcome.used_hist = time_cycle_used(l.look, outcome.age, l.cls);
    outcome.v_look    = v_at(l.look, l.cls);
    v_used            = outcome.used_hist ? v_at(l.look - outcome.age, l.cls) : outcome.v_look;
    outcome.v_used    = v_used;
    outcome.had_prev  = fvalid[flow];
    outcome.f_prev    = fext[flow];
    start             = take_prev(flow, l.cls, v_used) ? fext[flow] : v_used;
    outcome.capped    = (cap_start(start, outcome.v_look) != start);
    start             = cap_start(start, outcome.v_look);
    outcome.start     = start;
    outcome.alt_start = start;
    if (l.has_alt) begin
      v_used            = v_at(l.look - l.alt_back, l.cls);
      outcome.alt_start = take_prev(flow, l.cls, v_used) ? fext[flow] : v_used;
      outcome.alt_start = cap_start(outcome.alt_start, outcome.v_look);
    end
    if (outcome.capped) caps_seen++;
    outcome_q.push_back(outcome);
    if (outcome_q.size() > 64) void'(outcome_q.pop_front());
    if (outcome.used_hist) begin
      hist_lookups++;
      if (outcome.v_used != outcome.v_look) hist_moved++;
    end

    finish = start + longint'(l.req.len) * longint'(l.weight);
    unique case (class_cfg[l.cls].prog)
      RANK_START_TAG:  value = start;
      RANK_FINISH_TAG: value = finish;
      RANK_ARRIVAL:    value = longint'(l.req.arrival);
      RANK_PACING:     value = longint'(l.req.eligible);
      default:         value = longint'(class_cfg[l.cls].const_value);
    endcase
    fext[flow]   = finish;
    fvalid[flow] = 1'b1;
    index        = int'(l.seq - exp_popped);
    if ((index >= expq.size()) || (expq[index].flow != FLOW_W'(flow))) begin
      $fatal(1, "FAIL: testbench lookup of flow %0d has no queued append", flow);
    end
    expq[index].value = value[31:0];
    exp_ext_q[index]  = value;
    if (tag_prog(l.cls) && (value >= (64'd1 << 32))) begin
      wraps_seen++;
    end

    tag_look.valid    = 1'b1;
    tag_look.look     = l.look;
    tag_look.seq      = l.seq;
    tag_look.flow     = flow;
    tag_look.cls      = l.cls;
    tag_look.req      = l.req;
    tag_look.span     = longint'(l.req.len) * longint'(l.weight);
    tag_look.had_prev = outcome.had_prev;
    tag_look.f_prev   = outcome.f_prev;
    tag_look.v_used   = outcome.v_used;
    tag_look.v_look   = outcome.v_look;
    tag_look.capped   = outcome.capped;
    tag_look.has_alt  = l.has_alt;
    tag_look.v_alt    = l.has_alt ? v_at(l.look - l.alt_back, l.cls) : outcome.v_used;
    tag_look.start    = start;
    tag_look.finish   = finish;
    tag_look.value    = value;
  endfunction

  // Tag stage, one cycle after the lookup. The program and CONST_VALUE are
  // read here, so a class table write that takes effect in this cycle
  // ranks the flow under the new program. The lookup's result is redone
  // with them when they differ.
  function automatic void model_tag();
    tag_look_t   t;
    rank_prog_e  prog;
    bit          use_prev;
    bit          capped;
    longint      start;
    longint      finish;
    longint      value;
    int          index;
    t              = tag_look;
    tag_look.valid = 1'b0;
    prog           = class_cfg[t.cls].prog;
    use_prev       = t.had_prev && (prog inside {RANK_START_TAG, RANK_FINISH_TAG});
    start          = (use_prev && (t.f_prev > t.v_used)) ? t.f_prev : t.v_used;
    capped         = (cap_start(start, t.v_look) != start);
    start          = cap_start(start, t.v_look);
    finish         = start + t.span;
    caps_seen      = caps_seen + int'(capped) - int'(t.capped);
    unique case (prog)
      RANK_START_TAG:  value = start;
      RANK_FINISH_TAG: value = finish;
      RANK_ARRIVAL:    value = longint'(t.req.arrival);
      RANK_PACING:     value = longint'(t.req.eligible);
      default:         value = longint'(class_cfg[t.cls].const_value);
    endcase
    if ((start == t.start) && (finish == t.finish) && (value == t.value)) return;

    tag_refits++;
    if (fvalid[t.flow] && (fext[t.flow] == t.finish)) fext[t.flow] = finish;
    index = int'(t.seq - exp_popped);
    if ((index < 0) || (index >= expq.size()) || (expq[index].flow != FLOW_W'(t.flow))) begin
      $fatal(1, "FAIL: testbench tag stage of flow %0d has no queued append", t.flow);
    end
    expq[index].value = value[31:0];
    exp_ext_q[index]  = value;
    outcome.start     = start;
    outcome.alt_start = (use_prev && (t.f_prev > t.v_alt)) ? t.f_prev : t.v_alt;
    outcome.alt_start = cap_start(outcome.alt_start, t.v_look);
    outcome.capped    = capped;
    if (outcome_q.size() != 0) outcome_q[$] = outcome;
  endfunction

  // Weight writes, kept to find the weight in force at a decision. A write
  // driven in cycle w is used by decisions from w + 1 on, and the pop event
  // of a decision comes two cycles after it.
  typedef struct {
    longint      cycle;
    int unsigned list;
    int unsigned old_value;
  } weight_wr_t;

  weight_wr_t weight_wr_q[$];

  function automatic void model_weight_write(input int unsigned list, input int unsigned value);
    weight_wr_t w;
    w.cycle     = cycle - 1;
    w.list      = list;
    w.old_value = inv_weight[list];
    weight_wr_q.push_back(w);
    if (weight_wr_q.size() > 4) void'(weight_wr_q.pop_front());
    inv_weight[list] = WEIGHT_W'(value);
  endfunction

  // Weight of a list for a pop event driven in the current cycle
  function automatic int unsigned decision_weight(input int unsigned list);
    int unsigned value;
    value = inv_weight[list];
    for (int idx = weight_wr_q.size() - 1; idx >= 0; idx--) begin
      if ((weight_wr_q[idx].list == list) && (weight_wr_q[idx].cycle + 2 >= cycle)) begin
        value = weight_wr_q[idx].old_value;
      end
    end
    return value;
  endfunction

  // One pop: the start tag waits for the dequeue result and the packet start
  function automatic void model_pop(input entry_t e);
    start_t d;
    d.cls     = e.list / MAX_TIERS;
    d.has_tag = tag_prog(d.cls);
    d.start   = e.value;
    if (class_cfg[d.cls].prog == RANK_FINISH_TAG) begin
      d.start = e.value - longint'(e.len) * longint'(decision_weight(e.list));
    end
    d.cycle = cycle;
    decided_q.push_back(d);
  endfunction

  // One dequeue result: an empty dequeue drops its decision
  function automatic void model_refund(input bit empty);
    start_t d;
    if (decided_q.size() == 0) $fatal(1, "FAIL: testbench refund without a decision");
    d = decided_q.pop_front();
    d.cycle = cycle;
    if (!empty) sent_q.push_back(d);
  endfunction

  // One packet start: V = max(V, start tag)
  function automatic void model_start();
    start_t d;
    if (sent_q.size() == 0) $fatal(1, "FAIL: testbench start without a packet");
    d = sent_q.pop_front();
    if (d.has_tag) vext[d.cls] = lmax(vext[d.cls], d.start);
  endfunction

  // ---------------------------------------------------------------------------
  // Output monitor and backpressure
  // ---------------------------------------------------------------------------
  bit     bp_enable;
  bit     bp_hold;
  longint cycle;

  // Class busy, checked at the falling edges: a flow counts from two cycles
  // after its request is taken, when its program is read, through the cycle
  // after its append is taken, and no class counts without a flow
  logic [NUM_CLASS-1:0] taken_class;
  int unsigned          busy_cycles;

  function automatic void check_busy();
    logic [NUM_CLASS-1:0] expect_busy;
    expect_busy = taken_class;
    foreach (expq[idx]) begin
      if ($time >= exp_time_q[idx] + 4) expect_busy[expq[idx].list[LIST_W-1-:CLASS_W]] = 1'b1;
    end
    if (class_busy != expect_busy) begin
      $fatal(1, "FAIL: class busy %b, expected %b", class_busy, expect_busy);
    end
    if (class_busy != '0) busy_cycles++;
  endfunction

  // Ready is set first, then the transfer it allows at the next edge is checked
  always @(negedge clk) begin
    if (rst_n && init_done) check_busy();
    app_ready   = bp_hold ? 1'b0 : bp_enable ? (rnd(10) < 7) : 1'b1;
    taken_class = '0;
    if (rst_n && app_valid && app_ready) begin
      tier_app_t exp_app;
      longint    exp_ext;
      entry_t    e;
      if (expq.size() == 0) begin
        $fatal(1, "FAIL: unexpected append flow %0d", app.flow);
      end
      exp_app = expq.pop_front();
      exp_ext = exp_ext_q.pop_front();
      void'(exp_time_q.pop_front());
      exp_popped++;
      taken_class[exp_app.list[LIST_W-1-:CLASS_W]] = 1'b1;
      if (app !== exp_app) begin
        $fatal(
            1,
            "FAIL: append flow %0d list %0h value %0h len %0d, expected flow %0d list %0h value %0h len %0d",
            app.flow, app.list, app.value, app.len, exp_app.flow, exp_app.list, exp_app.value,
            exp_app.len);
      end
      checks++;
      e.flow  = app.flow;
      e.list  = app.list;
      e.value = exp_ext;
      e.len   = app.len;
      inflight.push_back(e);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
    end
    if (rst_n && dut.stall) begin
      stalls_seen++;
    end
    if (rst_n && dut.tag_valid_r && dut.tag_take_prev && dut.tag_far_r) begin
      dut_caps++;
    end
  end

  // V and its lap count follow the model in every cycle, so V moves only at
  // a packet start, in the cycle after it is signalled
  always @(posedge clk) begin
    if (rst_n && init_done) begin
      for (int unsigned c = 0; c < NUM_CLASS; c++) begin
        if ((dut.vtime[c] !== vext[c][31:0]) || (dut.lap[c] !== 16'(vext[c] / LAP))) begin
          $fatal(1, "FAIL: class %0d V %h lap %0d, expected %h lap %0d", c, dut.vtime[c],
                 dut.lap[c], vext[c][31:0], 16'(vext[c] / LAP));
        end
        if (vtime[c] !== vext[c][31:0]) begin
          $fatal(1, "FAIL: class %0d o_vtime %h, expected %h", c, vtime[c], vext[c][31:0]);
        end
      end
    end
  end

  // V of the ending cycle goes into the history, then the lookups of that
  // cycle are computed. The unit must look up exactly in the cycles the
  // model gives.
  always @(posedge clk) begin
    bit model_look_now;
    bit dut_look_now;
    if (!rst_n) begin
      in_reset       = 1'b1;
      tag_look.valid = 1'b0;
    end else begin
      if (in_reset) reset_cycle = cycle;
      in_reset = 1'b0;
      foreach (vext[c]) begin
        if ((cycle > reset_cycle) && ((vext[c] / LAP) != (v_at(cycle - 1, c) / LAP))) begin
          lap_move[c] = cycle;
        end
        hist_v[cycle%HIST_KEEP][c] = vext[c];
      end
      hist_cycle[cycle%HIST_KEEP] = cycle;
      model_look_now = (look_q.size() != 0) && (look_q[0].look == cycle);
      dut_look_now   = dut.look_valid_r && !dut.stall;
      if (model_look_now !== dut_look_now) begin
        $fatal(1, "FAIL: lookup in cycle %0d is %0b, model %0b (accept %0d, flow %0d)", cycle,
               dut_look_now, model_look_now, (look_q.size() != 0) ? look_q[0].accept : -1,
               (look_q.size() != 0) ? look_q[0].req.flow : 0);
      end
      if ((look_q.size() != 0) && (look_q[0].look < cycle)) begin
        $fatal(1, "FAIL: testbench lookup of cycle %0d missed", look_q[0].look);
      end
      if (tag_look.valid && (tag_look.look == cycle - 1)) model_tag();
      if (model_look_now) model_look(look_q.pop_front());
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic idle(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // One table write; the model takes the value once the write cycle is over.
  task automatic set_weight(input int unsigned list, input int unsigned value);
    weight_wr_valid = 1'b1;
    weight_wr_list  = LIST_W'(list);
    weight_wr_value = WEIGHT_W'(value);
    @(negedge clk);
    weight_wr_valid = 1'b0;
    model_weight_write(list, value);
  endtask

  // Whole table through the register read port, one cycle per entry
  task automatic check_weights();
    for (int unsigned list = 0; list < MAX_LISTS; list++) begin
      weight_rd_list = LIST_W'(list);
      @(negedge clk);
      if (weight_rd_value !== inv_weight[list]) begin
        $fatal(1, "FAIL: weight %0d reads %0d, expected %0d", list, weight_rd_value,
               inv_weight[list]);
      end
    end
    checks++;
  endtask

  task automatic send_req(input rank_req_t r);
    req_valid = 1'b1;
    req       = r;
    forever begin
      if (req_ready) begin
        model_req(r);
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    req_valid = 1'b0;
  endtask

  // Directed requests arrive in the current cycle.
  function automatic rank_req_t make_req(input int unsigned flow, input int unsigned len);
    rank_req_t r;
    r.flow     = FLOW_W'(flow);
    r.len      = LEN_W'(len);
    r.arrival  = time_of(cycle);
    r.eligible = r.arrival;
    return r;
  endfunction

  // Random requests arrived up to 160 cycles ago. Paced ones are due up to
  // 200 cycles after their arrival, and some times are far off.
  function automatic rank_req_t make_rand_req(input int unsigned flow, input int unsigned len);
    rank_req_t   r;
    int unsigned kind;
    r.flow     = FLOW_W'(flow);
    r.len      = LEN_W'(len);
    r.arrival  = time_of(cycle) - TIME_W'(rnd(160));
    r.eligible = r.arrival;
    kind       = rnd(10);
    if (kind < 2) begin
      r.eligible = r.arrival + TIME_W'(rnd(200));
    end else if (kind < 4) begin
      r.arrival  = rnd32();
      r.eligible = rnd32();
    end
    return r;
  endfunction

  task automatic drain_outputs();
    int unsigned guard;
    guard = 0;
    while (expq.size() != 0) begin
      @(negedge clk);
      guard++;
      if (guard > 1000) $fatal(1, "FAIL: outputs stuck, %0d missing", expq.size());
    end
  endtask

  task automatic drive_pop(input entry_t e);
    pop_valid = 1'b1;
    pop.list  = LIST_W'(e.list);
    pop.flow  = FLOW_W'(e.flow);
    pop.value = e.value[31:0];
    pop.len   = LEN_W'(e.len);
    model_pop(e);
  endtask

  task automatic send_refund(input bit empty);
    refund_valid = 1'b1;
    refund_empty = empty;
    @(negedge clk);
    refund_valid = 1'b0;
    refund_empty = 1'b0;
    model_refund(empty);
  endtask

  task automatic send_start();
    pkt_start = 1'b1;
    @(negedge clk);
    pkt_start = 1'b0;
    model_start();
  endtask

  // A pop whose packet is dequeued and starts as early as the unit allows:
  // the dequeue result four cycles after the pop, the start one cycle later
  task automatic send_pop(input entry_t e);
    drive_pop(e);
    @(negedge clk);
    pop_valid = 1'b0;
    idle(3);
    send_refund(1'b0);
    send_start();
  endtask

  // Pop the earliest entry of a class, as the PIFO would
  task automatic pop_class_min(input int unsigned cls);
    int best;
    best = -1;
    foreach (inflight[i]) begin
      if ((inflight[i].list / MAX_TIERS) == cls) begin
        if ((best < 0) || (inflight[i].value < inflight[best].value)) begin
          best = i;
        end
      end
    end
    if (best >= 0) begin
      busy[inflight[best].flow] = 1'b0;
      send_pop(inflight[best]);
      inflight.delete(best);
    end
  endtask

  task automatic pop_all();
    while (inflight.size() != 0) begin
      pop_class_min(inflight[0].list / MAX_TIERS);
    end
    idle(8);
  endtask

  // Pop of a made-up value, to move one class's virtual time
  task automatic push_vtime(input int unsigned cls, input longint value);
    entry_t e;
    e.flow  = FLOW_PUSHER;
    e.list  = cls * MAX_TIERS + 6;
    e.value = value;
    e.len   = 0;
    send_pop(e);
  endtask

  task automatic cfg_op(input cfg_op_e op, input int unsigned flow, input int unsigned cls,
                        input int unsigned tier, output flow_cfg_t rdata);
    int unsigned guard;
    cfg_valid      = 1'b1;
    cfg            = '0;
    cfg.op         = op;
    cfg.flow       = FLOW_W'(flow);
    cfg.data.cls   = CLASS_W'(cls);
    cfg.data.tier  = TIER_W'(tier);
    cfg.data.valid = 1'b1;
    @(negedge clk);
    cfg_valid = 1'b0;
    guard     = 0;
    while (!cfg_ack) begin
      @(negedge clk);
      guard++;
      if (guard > 200) $fatal(1, "FAIL: no configuration ack for op %0d", op);
    end
    if (((op == CFG_FLUSH_SET) || (op == CFG_FLUSH_CLR)) && (guard > 0)) begin
      $fatal(1, "FAIL: flush op acked after %0d cycles", guard);
    end
    rdata = cfg_rdata;
    @(negedge clk);
    if (cfg_ack) $fatal(1, "FAIL: ack longer than one cycle");
  endtask

  task automatic set_flow(input int unsigned flow, input int unsigned cls, input int unsigned tier);
    flow_cfg_t rdata;
    flow_cfg_t expect_rdata;
    cfg_op(CFG_WRITE, flow, cls, tier, rdata);
    // A class change restarts the flow's tags
    if (m_cls[flow] != cls) fvalid[flow] = 1'b0;
    m_cls[flow]  = cls;
    m_tier[flow] = tier;
    cfg_op(CFG_READ, flow, 0, 0, rdata);
    expect_rdata      = '0;
    expect_rdata.cls  = CLASS_W'(cls);
    expect_rdata.tier = TIER_W'(tier);
    if (rdata !== expect_rdata) begin
      $fatal(1, "FAIL: flow %0d reads back %p", flow, rdata);
    end
    checks++;
  endtask

  function automatic int unsigned rand_weight();
    int unsigned kind;
    kind = rnd(10);
    if (kind < 3) return rnd(256);
    if (kind < 7) return 256 + rnd(8192 - 256);
    return 8192 + rnd(65536 - 8192);
  endfunction

  function automatic int unsigned rand_len();
    int unsigned kind;
    kind = rnd(10);
    if (kind < 4) return 64 + rnd(1455);
    if (kind < 7) return 1 + rnd(16383);
    return 9000 + rnd(7384);
  endfunction

  // ---------------------------------------------------------------------------
  // Directed: virtual time never moves back
  // ---------------------------------------------------------------------------
  task automatic test_vtime_forward();
    rank_req_t   r;
    int unsigned z_index;
    set_flow(FLOW_X, 7, 3);
    set_flow(FLOW_Y, 7, 3);
    set_flow(FLOW_Z, 7, 4);
    set_weight(7 * MAX_TIERS + 3, 32768);
    set_weight(7 * MAX_TIERS + 4, 64);
    idle(2);

    // X sent once and requeued behind its own finish tag
    send_req(make_req(FLOW_X, 1500));
    drain_outputs();
    pop_class_min(7);
    idle(8);
    send_req(make_req(FLOW_X, 1500));
    send_req(make_req(FLOW_Y, 1500));
    drain_outputs();
    if (inflight[0].value != 64'd49152000 || inflight[1].value != 0) begin
      $fatal(1, "FAIL: requeue tags %0d %0d", inflight[0].value, inflight[1].value);
    end

    // X then Y sent, then Z activates in U
    send_pop(inflight[0]);
    send_pop(inflight[1]);
    busy[FLOW_X] = 1'b0;
    busy[FLOW_Y] = 1'b0;
    inflight.delete(0);
    inflight.delete(0);
    idle(8);
    send_req(make_req(FLOW_Z, 1500));
    drain_outputs();
    z_index = inflight.size() - 1;
    if (inflight[z_index].value != 64'd49152000) begin
      $fatal(1, "FAIL: activation after a late pop got %0d", inflight[z_index].value);
    end
    checks++;
    pop_all();
  endtask

  // ---------------------------------------------------------------------------
  // Directed: same-flow requests back to back
  // ---------------------------------------------------------------------------
  task automatic test_hazard();
    int unsigned seq[8] = '{
        FLOW_HAZ_A,
        FLOW_HAZ_A,
        FLOW_HAZ_B,
        FLOW_HAZ_A,
        FLOW_HAZ_B,
        FLOW_HAZ_B,
        FLOW_HAZ_B,
        FLOW_HAZ_A
    };
    int unsigned stalls_before;
    set_flow(FLOW_HAZ_A, 6, 1);
    set_flow(FLOW_HAZ_B, 6, 2);
    set_weight(6 * MAX_TIERS + 1, 1000);
    set_weight(6 * MAX_TIERS + 2, 3000);
    stalls_before = stalls_seen;
    foreach (seq[i]) begin
      send_req(make_req(seq[i], 64 + rnd(1400)));
    end
    drain_outputs();
    if (stalls_seen == stalls_before) $fatal(1, "FAIL: hazard sequence never stalled");
    pop_all();
  endtask

  // ---------------------------------------------------------------------------
  // Directed: reactivation after V passed F_prev by more than 2^31
  // ---------------------------------------------------------------------------
  task automatic test_reactivate();
    longint      f_prev;
    longint      target;
    int unsigned last;
    set_flow(FLOW_REACT, 7, 5);
    set_weight(7 * MAX_TIERS + 5, 16'hFFFF);
    send_req(make_req(FLOW_REACT, 16000));
    drain_outputs();
    pop_all();
    f_prev = fext[FLOW_REACT];
    target = f_prev + (64'd1 << 31) + (64'd1 << 29);
    while (vext[7] < target) begin
      push_vtime(7, lmax(vext[7], lmax(target - vext[7], 0) > LAP - 1 ? vext[7] + LAP - 1 : target
                 ));
    end
    idle(8);
    // A plain serial compare would pick F_prev here
    if (!serial_lt(vext[7][31:0], f_prev[31:0])) $fatal(1, "FAIL: reactivation case not sensitive");
    send_req(make_req(FLOW_REACT, 100));
    drain_outputs();
    last = inflight.size() - 1;
    if (inflight[last].value != vext[7]) begin
      $fatal(1, "FAIL: reactivated start %0h, V %0h", inflight[last].value, vext[7]);
    end
    checks++;
    pop_all();
  endtask

  // ---------------------------------------------------------------------------
  // Directed: a weight write is used from the next cycle on
  // ---------------------------------------------------------------------------
  // The write lands between a request and its pop, and the pop event comes
  // three cycles after the write, so its decision follows the write and
  // virtual time takes the new weight. A flow new to the class then starts
  // at that virtual time.
  task automatic test_weight_write();
    int unsigned list;
    int unsigned last;
    longint      v_old;
    list = 6 * MAX_TIERS + 3;
    set_flow(FLOW_X, 6, 3);
    set_flow(FLOW_Z, 6, 3);
    set_weight(list, 40000);
    send_req(make_req(FLOW_X, 1500));
    drain_outputs();
    v_old = vext[6];
    set_weight(list, 10);
    idle(2);
    busy[FLOW_X] = 1'b0;
    send_pop(inflight[inflight.size()-1]);
    inflight.delete(inflight.size() - 1);
    if (vext[6] == v_old) $fatal(1, "FAIL: weight write case did not move virtual time");
    idle(8);
    send_req(make_req(FLOW_Z, 100));
    drain_outputs();
    last = inflight.size() - 1;
    if (inflight[last].value != vext[6] + 100 * 10) begin
      $fatal(1, "FAIL: finish tag %0d after a weight write, expected %0d", inflight[last].value,
             vext[6] + 100 * 10);
    end
    checks++;
    pop_all();
    check_weights();
  endtask

  // ---------------------------------------------------------------------------
  // Directed: start tag with the weight in force at the decision
  // ---------------------------------------------------------------------------
  // A pop event driven one, two and three cycles after a weight write belongs
  // to a decision made before, in and after the write cycle. The first two
  // take the old weight, the third the new one.
  task automatic test_weight_at_decision();
    localparam int unsigned LIST = 6 * MAX_TIERS + 5;
    localparam int unsigned LEN = 1000;
    localparam int unsigned OLD_WEIGHT = 40000;
    localparam int unsigned NEW_WEIGHT = 10;
    entry_t e;
    longint expect_v;
    for (int unsigned lag = 1; lag <= 3; lag++) begin
      set_weight(LIST, OLD_WEIGHT);
      idle(4);
      e.flow  = FLOW_PUSHER;
      e.list  = LIST;
      e.len   = LEN;
      e.value = vext[6] + longint'(LEN) * longint'(OLD_WEIGHT) + 5000;
      expect_v = vext[6] + 5000;
      if (lag == 3) expect_v = e.value - longint'(LEN) * longint'(NEW_WEIGHT);
      set_weight(LIST, NEW_WEIGHT);
      idle(lag - 1);
      send_pop(e);
      idle(2);
      if (vext[6] != expect_v) begin
        $fatal(1, "FAIL: pop %0d cycles after a weight write: model V %0d, expected %0d", lag,
               vext[6], expect_v);
      end
      checks++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  task automatic test_random();
    int unsigned picks [$];
    int unsigned count;
    int unsigned flow;
    int unsigned cls;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      bp_enable = (rnd(3) != 0);

      // Occasional reconfiguration of an idle flow
      if (rnd(8) == 0) begin
        flow = rnd(RAND_FLOWS);
        if (!busy[flow]) begin
          set_flow(flow, rnd(RAND_CLASS), rnd(TIERS));
        end
      end

      // Requests for idle flows
      picks.delete();
      count = 1 + rnd(24);
      for (int unsigned i = 0; i < count; i++) begin
        flow = rnd(RAND_FLOWS);
        if (!busy[flow]) begin
          busy[flow] = 1'b1;
          picks.push_back(flow);
        end
      end
      foreach (picks[i]) begin
        busy[picks[i]] = 1'b0;
      end
      foreach (picks[i]) begin
        send_req(make_rand_req(picks[i], rand_len()));
        if (rnd(3) == 0) idle(1 + rnd(2));
      end
      drain_outputs();
      idle(2);

      // Pops, earliest first within a class
      count = rnd(inflight.size() + 1);
      for (int unsigned i = 0; i < count; i++) begin
        cls = inflight[rnd(inflight.size())].list / MAX_TIERS;
        pop_class_min(cls);
        if (rnd(2) == 0) idle(1);
      end
      idle(8);
    end
    bp_enable = 1'b0;
    pop_all();
  endtask

  // ---------------------------------------------------------------------------
  // Throughput with distinct flows and no backpressure
  // ---------------------------------------------------------------------------
  task automatic test_throughput();
    longint start_cycle;
    longint cycles;
    start_cycle = cycle;
    for (int unsigned flow = 0; flow < RAND_FLOWS; flow ++) begin
      send_req(make_rand_req(flow, rand_len()));
    end
    cycles = cycle - start_cycle;
    if (cycles > RAND_FLOWS + RAND_FLOWS / (VISIT_GAP - 1) + 4) begin
      $fatal(1, "FAIL: %0d requests took %0d cycles", RAND_FLOWS, cycles);
    end
    drain_outputs();
    pop_all();
  endtask

  // ---------------------------------------------------------------------------
  // Scrubber: every record whose lap lag reached two is marked stale
  // ---------------------------------------------------------------------------
  task automatic check_records();
    logic [$bits(agt_rank_pkg::tag_rec_t)-1:0] raw;
    agt_rank_pkg::tag_rec_t rec;
    longint lag;
    int unsigned marked;
    marked = 0;
    for (int unsigned flow = 0; flow < FLOWS; flow ++) begin
      raw = tb_rank.dut.u_tag_ram.g_model.mem_r[flow];
      rec = agt_rank_pkg::tag_rec_t'(raw);
      lag = (vext[m_cls[flow]] / LAP) - (fext[flow] / LAP);
      if (fvalid[flow] && (lag >= 2)) begin
        if (rec.valid) $fatal(1, "FAIL: flow %0d lag %0d laps not scrubbed", flow, lag);
        marked++;
        checks++;
      end else begin
        check_record(flow);
      end
    end
    $display("scrub check: %0d stale records marked", marked);
    if (marked == 0) $fatal(1, "FAIL: scrub check found no stale record to test");
  endtask

  // Lap count aliasing: V runs 2^15 laps past a scrubbed record
  task automatic test_scrub_alias();
    longint      f_prev;
    longint      v_target;
    longint      lag;
    int unsigned last;
    int unsigned pops;
    set_flow(FLOW_REACT, 7, 5);
    send_req(make_req(FLOW_REACT, 16000));
    drain_outputs();
    pop_all();
    f_prev = fext[FLOW_REACT];
    push_vtime(7, vext[7] + LAP - 1);
    push_vtime(7, vext[7] + LAP - 1);
    push_vtime(7, vext[7] + LAP - 1);
    idle(2 ** SCRUB_W + 64);
    check_records();

    // Find a V whose signed lap lag looks small and whose low bits trail F_prev
    v_target = vext[7] + (64'd1 << 45);
    forever begin
      lag = (v_target / LAP) - (f_prev / LAP);
      if ((lag % 65536 >= 32768) && serial_lt(v_target[31:0], f_prev[31:0])) break;
      v_target += 64'd12345679;
    end
    pops = 0;
    while (vext[7] < v_target) begin
      push_vtime(7, (v_target - vext[7] > LAP - 1) ? vext[7] + LAP - 1 : v_target);
      pops++;
    end
    idle(8);
    send_req(make_req(FLOW_REACT, 100));
    drain_outputs();
    last = inflight.size() - 1;
    if (inflight[last].value != vext[7]) begin
      $fatal(1, "FAIL: aliased record used, start %0h, V %0h", inflight[last].value, vext[7]);
    end
    $display("scrub alias: %0d pops, lag %0d laps", pops, lag);
    checks++;
    pop_all();
  endtask

  // ---------------------------------------------------------------------------
  // Virtual time at packet start
  // ---------------------------------------------------------------------------
  // Pops, dequeue results and packet starts at random, each in order, with up
  // to START_DEPTH decisions waiting. Start tags fall behind V and ahead of
  // it, dequeues come back empty, and a class changes program and weights
  // change while decisions wait. The cycle check above compares V with the
  // model throughout.
  localparam int unsigned QUEUE_CYCLES = 20000;
  localparam int unsigned QUEUE_CLASSES[6] = '{0, 1, 2, 5, 6, 7};

  int unsigned queue_pops;
  int unsigned queue_empties;
  int unsigned queue_starts;
  int unsigned queue_moves;
  int unsigned queue_behind;
  int unsigned queue_full;
  int unsigned queue_untagged;

  function automatic entry_t queue_entry();
    entry_t      e;
    int unsigned cls;
    longint      offset;
    cls     = QUEUE_CLASSES[rnd(6)];
    e.flow  = rnd(FLOWS);
    e.list  = cls * MAX_TIERS + rnd(TIERS);
    e.len   = 1 + rnd(16383);
    offset  = longint'(rnd(1 << 24)) - longint'(1 << 20);
    e.value = lmax(vext[cls] + offset, 0);
    if (class_cfg[cls].prog == RANK_FINISH_TAG) begin
      e.value += longint'(e.len) * longint'(inv_weight[e.list]);
    end
    return e;
  endfunction

  task automatic test_vtime_queue();
    bit          hold;
    bit          do_pop;
    bit          do_refund;
    bit          do_start;
    bit          empty;
    bit          weight_change;
    longint      v_before[NUM_CLASS];
    entry_t      e;
    int unsigned pending;
    rank_prog_e  class5_prog;

    class5_prog    = class_cfg[5].prog;
    queue_pops     = 0;
    queue_empties  = 0;
    queue_starts   = 0;
    queue_moves    = 0;
    queue_behind   = 0;
    queue_full     = 0;
    queue_untagged = 0;
    hold           = 1'b0;
    for (int unsigned step = 0; step < QUEUE_CYCLES; step++) begin
      // Phases that hold results and starts back fill both queues
      if (rnd(400) == 0) hold = !hold;

      // Program and weight changes while decisions wait
      if (rnd(50) == 0) begin
        class_cfg[5].prog = (class_cfg[5].prog == RANK_ARRIVAL) ? RANK_START_TAG : RANK_ARRIVAL;
      end
      weight_change = (rnd(20) == 0);
      if (weight_change) begin
        weight_wr_valid = 1'b1;
        weight_wr_list  = LIST_W'(QUEUE_CLASSES[rnd(6)] * MAX_TIERS + rnd(TIERS));
        weight_wr_value = WEIGHT_W'(rand_weight());
      end

      pending   = decided_q.size() + sent_q.size();
      do_pop    = (pending < agt_rank_pkg::START_DEPTH) && (rnd(3) == 0);
      do_refund = !hold && (decided_q.size() != 0) && (decided_q[0].cycle + 4 <= cycle)
                  && (rnd(2) == 0);
      do_start  = !hold && (sent_q.size() != 0) && (sent_q[0].cycle + 1 <= cycle) && (rnd(2) == 0);
      empty     = (rnd(5) == 0);

      // The last pop has left the pipeline four cycles after it
      if ((pending == agt_rank_pkg::START_DEPTH)
          && ((decided_q.size() == 0) || (decided_q[$].cycle + 4 <= cycle))) begin
        if (32'(dut.u_vtime.decided_count) + 32'(dut.u_vtime.sent_count) != pending) begin
          $fatal(1, "FAIL: queues hold %0d + %0d, expected %0d", dut.u_vtime.decided_count,
                 dut.u_vtime.sent_count, pending);
        end
        queue_full++;
      end

      if (do_pop) begin
        e = queue_entry();
        drive_pop(e);
        queue_pops++;
      end
      refund_valid = do_refund;
      refund_empty = do_refund && empty;
      pkt_start    = do_start;
      foreach (vext[c]) v_before[c] = vext[c];
      if (do_start) begin
        if (!sent_q[0].has_tag) begin
          queue_untagged++;
        end else if (sent_q[0].start < vext[sent_q[0].cls]) begin
          queue_behind++;
        end
      end
      @(negedge clk);
      pop_valid    = 1'b0;
      refund_valid = 1'b0;
      refund_empty = 1'b0;
      pkt_start    = 1'b0;
      if (weight_change) begin
        weight_wr_valid = 1'b0;
        model_weight_write(weight_wr_list, weight_wr_value);
      end
      if (do_refund) begin
        model_refund(empty);
        if (empty) queue_empties++;
      end
      if (do_start) begin
        model_start();
        queue_starts++;
        foreach (vext[c]) if (vext[c] != v_before[c]) queue_moves++;
      end
    end

    // Drain in order
    idle(4);
    while (decided_q.size() != 0) send_refund(1'b0);
    while (sent_q.size() != 0) send_start();
    idle(2);
    class_cfg[5].prog = class5_prog;
    $display("vtime queue: %0d pops, %0d empty, %0d starts, %0d moves, %0d behind V, %0d untagged, %0d cycles full",
             queue_pops, queue_empties, queue_starts, queue_moves, queue_behind, queue_untagged,
             queue_full);
    if ((queue_empties < 100) || (queue_moves < 100) || (queue_behind < 20) || (queue_full < 10)
        || (queue_untagged < 100)) begin
      $fatal(1, "FAIL: virtual time queue cases not reached");
    end
    checks += queue_starts;
  endtask

  // Reset with decisions waiting: the queues empty and V restarts at zero
  task automatic test_vtime_reset();
    entry_t e;
    for (int unsigned i = 0; i < 10; i++) begin
      e = queue_entry();
      e.list = 7 * MAX_TIERS + 2;
      drive_pop(e);
      @(negedge clk);
      pop_valid = 1'b0;
    end
    idle(4);
    send_refund(1'b0);
    send_refund(1'b0);
    rst_n = 1'b0;
    idle(2);
    decided_q.delete();
    sent_q.delete();
    foreach (vext[c]) vext[c] = 0;
    rst_n = 1'b1;
    idle(1);
    if ((dut.u_vtime.decided_count != 0) || (dut.u_vtime.sent_count != 0)) begin
      $fatal(1, "FAIL: start tag queues not empty after reset");
    end
    while (!init_done) @(negedge clk);

    // The first start after reset takes the tag of the first pop after it
    e.list  = 7 * MAX_TIERS + 2;
    e.flow  = FLOW_PUSHER;
    e.len   = 0;
    e.value = 1234567;
    send_pop(e);
    idle(2);
    if (vext[7] != 1234567) $fatal(1, "FAIL: model V %0d after reset", vext[7]);
    checks++;
  endtask

  // ---------------------------------------------------------------------------
  // Virtual time of the time cycle
  // ---------------------------------------------------------------------------
  // A background mover pops, dequeues and starts one packet of a class per
  // cycle with rising start tags, so V moves in nearly every cycle while
  // requests are ranked. Each case clears a flow's record, stamps a request
  // with a time cycle relative to its accept and compares the append with
  // the model. A case is repeated until the start tag of the specified cycle
  // differs from the one of the cycle a faulty unit would use.
  localparam int unsigned HIST_TRIES = 8;
  localparam int unsigned HIST_LEN = 64;

  bit          mover_on;
  bit          mover_busy;
  int unsigned mover_cls;
  longint      mover_value;
  int unsigned hist_flow_next;
  int unsigned hist_cases;

  function automatic entry_t mover_entry();
    entry_t e;
    mover_value = lmax(mover_value, vext[mover_cls]) + 500 + rnd(1000);
    e.flow      = FLOW_PUSHER;
    e.list      = mover_cls * MAX_TIERS + 7;
    e.len       = 0;
    e.value     = mover_value;
    return e;
  endfunction

  task automatic run_mover();
    bit do_pop;
    bit do_refund;
    bit do_start;
    mover_busy = 1'b1;
    while (mover_on || (decided_q.size() != 0) || (sent_q.size() != 0)) begin
      do_pop = mover_on && (decided_q.size() + sent_q.size() < agt_rank_pkg::START_DEPTH - 2);
      do_refund = (decided_q.size() != 0) && (decided_q[0].cycle + 4 <= cycle);
      do_start = (sent_q.size() != 0) && (sent_q[0].cycle + 1 <= cycle);
      if (do_pop) drive_pop(mover_entry());
      refund_valid = do_refund;
      refund_empty = 1'b0;
      pkt_start    = do_start;
      @(negedge clk);
      pop_valid    = 1'b0;
      refund_valid = 1'b0;
      pkt_start    = 1'b0;
      if (do_refund) model_refund(1'b0);
      if (do_start) model_start();
    end
    mover_busy = 1'b0;
  endtask

  task automatic start_mover(input int unsigned cls);
    mover_cls   = cls;
    mover_value = vext[cls];
    mover_on    = 1'b1;
    fork
      run_mover();
    join_none
    idle(12);
  endtask

  task automatic stop_mover();
    mover_on = 1'b0;
    while (mover_busy) @(negedge clk);
  endtask

  // Next flow of the pool, its record cleared by a class change
  task automatic fresh_flow(input int unsigned cls, output int unsigned flow);
    flow           = FLOW_HIST + hist_flow_next;
    hist_flow_next = (hist_flow_next + 1) % HIST_FLOWS;
    set_flow(flow, (cls + 1) % NUM_CLASS, 1);
    set_flow(flow, cls, 1);
  endtask

  // One request taken in the current cycle, with its time cycle lag cycles
  // before the accept cycle (after it for a negative lag). The lookup
  // follows one cycle later, or two after a same-flow stall. The request
  // lines then carry other values, so that a late read of them shows.
  task automatic send_req_at(input int unsigned flow, input int lag, input bit has_alt,
                             input int unsigned alt_back, input int due = 0);
    rank_req_t r;
    while (!req_ready) @(negedge clk);
    r.flow     = FLOW_W'(flow);
    r.len      = LEN_W'(HIST_LEN);
    r.arrival  = time_of(cycle) - TIME_W'(lag);
    r.eligible = r.arrival + TIME_W'(due);
    req_valid  = 1'b1;
    req        = r;
    model_req(r, has_alt, alt_back);
    @(negedge clk);
    req_valid = 1'b0;
    req       = make_rand_req(rnd(FLOWS), 64);
  endtask

  task automatic settle();
    drain_outputs();
    idle(2);
    pop_all_inflight();
  endtask

  // Appends of the history cases are dropped from the pop model, because
  // the mover alone moves V in these tests.
  task automatic pop_all_inflight();
    foreach (inflight[i]) busy[inflight[i].flow] = 1'b0;
    inflight.delete();
  endtask

  function automatic void case_report(input string name, input longint other);
    hist_cases++;
    $display("history case %s: time cycle %0d cycles before the lookup, start %0d, other %0d",
             name, outcome.age, outcome.start, other);
  endfunction

  function automatic void case_done(input string name, input bit expect_hist,
                                    input int unsigned delay);
    if (outcome.look != outcome.accept + delay) begin
      $fatal(1, "FAIL: history case %s looked up %0d cycles after its accept", name,
             outcome.look - outcome.accept);
    end
    if (outcome.used_hist != expect_hist) begin
      $fatal(1, "FAIL: history case %s took %s, age %0d", name,
             outcome.used_hist ? "the time cycle" : "the lookup cycle", outcome.age);
    end
  endfunction

  // One request of a fresh flow whose time cycle is age cycles before its
  // lookup (after it for a negative age) and due cycles after its arrival.
  // expect_hist says whether V of the time cycle applies.
  task automatic hist_case(input string name, input int unsigned cls, input int age,
                           input bit expect_hist, input int unsigned alt_back, input int due = 0);
    int unsigned flow;
    for (int unsigned attempt = 0; attempt < HIST_TRIES; attempt++) begin
      fresh_flow(cls, flow);
      idle(1 + rnd(3));
      send_req_at(flow, age - 1 + due, 1'b1, alt_back, due);
      settle();
      case_done(name, expect_hist, 1);
      if (outcome.start != outcome.alt_start) begin
        case_report(name, outcome.alt_start);
        return;
      end
    end
    $fatal(1, "FAIL: history case %s never told the two cycles apart", name);
  endtask

  // Two requests of one flow in consecutive cycles, both with one time
  // cycle. The second stalls and is looked up two cycles after its accept,
  // age cycles after the time cycle.
  task automatic stall_case(input string name, input int age, input bit expect_hist,
                            input int unsigned alt_back);
    int unsigned flow;
    for (int unsigned attempt = 0; attempt < HIST_TRIES; attempt++) begin
      fresh_flow(7, flow);
      idle(1 + rnd(3));
      while (!req_ready) @(negedge clk);
      send_req_at(flow, age - 3, 1'b0, 0);
      if (!req_ready) begin
        settle();
        continue;
      end
      send_req_at(flow, age - 2, 1'b1, alt_back);
      settle();
      case_done(name, expect_hist, 2);
      if (outcome.start != outcome.alt_start) begin
        case_report(name, outcome.alt_start);
        return;
      end
    end
    $fatal(1, "FAIL: history case %s never stalled with the two cycles apart", name);
  endtask

  // V crosses a multiple of 2^30 in cycle m. A time cycle from m on is in
  // the lap of the lookup, one before m is not, and neither is one further
  // back.
  task automatic lap_case(input string name, input int gap, input bit expect_hist);
    int unsigned flow;
    longint      moved;
    for (int unsigned attempt = 0; attempt < HIST_TRIES; attempt++) begin
      fresh_flow(7, flow);
      moved       = lap_move[7];
      mover_value = ((vext[7] / LAP) + 1) * LAP - 3000;
      while (lap_move[7] == moved) @(negedge clk);
      idle(rnd(4));
      send_req_at(flow, int'(cycle - lap_move[7]) + gap, 1'b1, 0);
      settle();
      if (outcome.look - outcome.age != lap_move[7] - gap) begin
        $fatal(1, "FAIL: lap case %s time cycle %0d, crossing in %0d", name,
               outcome.look - outcome.age, lap_move[7]);
      end
      case_done(name, expect_hist, 1);
      if (v_at(outcome.look - outcome.age, 7) != outcome.v_look) begin
        case_report(name, expect_hist ? outcome.v_look : v_at(outcome.look - outcome.age, 7));
        return;
      end
    end
    $fatal(1, "FAIL: lap case %s never told the two cycles apart", name);
  endtask

  // A continuing flow whose F_prev lies between V of its time cycle and V
  // of its lookup starts at F_prev.
  task automatic continue_case();
    localparam int unsigned LIST = 7 * MAX_TIERS + 1;
    int unsigned flow;
    longint      f_prev;
    longint      first_look;
    set_weight(LIST, 30);
    for (int unsigned attempt = 0; attempt < HIST_TRIES; attempt++) begin
      fresh_flow(7, flow);
      send_req_at(flow, 0, 1'b0, 0);
      settle();
      first_look = outcome.look;
      idle(60);
      send_req_at(flow, int'(cycle - first_look) + 30, 1'b1, 0);
      settle();
      f_prev = outcome.f_prev;
      if (outcome.had_prev && (f_prev > outcome.v_used) && (f_prev < outcome.v_look)
          && (outcome.start == f_prev) && (outcome.alt_start != f_prev)) begin
        case_report("continuing flow", outcome.alt_start);
        set_weight(LIST, 1);
        return;
      end
    end
    $fatal(1, "FAIL: continuing flow case never had F_prev between the two V");
  endtask

  task automatic test_vtime_history();
    localparam int unsigned LIST = 7 * MAX_TIERS + 1;
    hist_cases = 0;
    set_weight(LIST, 1);
    set_weight(6 * MAX_TIERS + 1, 1);
    start_mover(7);

    // Ages around the history and future time cycles
    hist_case("age 0", 7, 0, 1'b0, 1);
    hist_case("age 1", 7, 1, 1'b1, 0);
    hist_case("age 2", 7, 2, 1'b1, 0);
    hist_case("age 64", 7, 64, 1'b1, 0);
    hist_case("age 127", 7, 127, 1'b1, 0);
    hist_case("age 128", 7, 128, 1'b0, 128);
    hist_case("age 129", 7, 129, 1'b0, 129);
    hist_case("due 1 cycle ahead", 7, -1, 1'b0, 127, 30);
    hist_case("due 24 cycles ahead", 7, -24, 1'b0, 104, 30);

    // Stall at the window edge
    stall_case("stall to age 1", 1, 1'b1, 0);
    stall_case("stall to age 2", 2, 1'b1, 0);
    stall_case("stall to age 127", 127, 1'b1, 0);
    stall_case("stall to age 128", 128, 1'b0, 128);

    // Lap crossings
    lap_case("lap moved at a", 0, 1'b1);
    lap_case("lap moved after a", 1, 1'b0);
    lap_case("lap moved 40 after a", 40, 1'b0);

    continue_case();
    stop_mover();

    // The same on a FINISH_TAG class
    start_mover(6);
    hist_case("finish tag age 90", 6, 90, 1'b1, 0);
    hist_case("finish tag age 1", 6, 1, 1'b1, 0);
    stop_mover();
    checks += hist_cases;
  endtask

  // Reset with V moving from the first cycle: lookups of the first 128
  // cycles take V of the lookup cycle, later ones V of the time cycle. The
  // flow table and weights restart at class 0, tier 0 and weight 1, so each
  // request of a fresh flow starts at the V it used.
  task automatic test_history_reset();
    bit seen_last_before;
    bit seen_first_after;
    drain_outputs();
    pop_all_inflight();
    rst_n = 1'b0;
    idle(2);
    decided_q.delete();
    sent_q.delete();
    weight_wr_q.delete();
    foreach (vext[c]) vext[c] = 0;
    for (int unsigned f = 0; f < FLOWS; f++) begin
      fvalid[f] = 1'b0;
      busy[f]   = 1'b0;
      m_cls[f]  = 0;
      m_tier[f] = 0;
    end
    for (int unsigned l = 0; l < MAX_LISTS; l++) inv_weight[l] = WEIGHT_W'(1);
    rst_n = 1'b1;
    start_mover(0);
    while (!init_done) @(negedge clk);

    // One early lookup, then a request in every cycle across the boundary
    send_req_at(FLOW_HIST - 16, 2, 1'b0, 0);
    while (cycle < reset_cycle + HIST_DEPTH - 8) @(negedge clk);
    outcome_q.delete();
    for (int unsigned i = 0; i < 15; i++) begin
      send_req_at(FLOW_HIST - 15 + i, 2, 1'b0, 0);
    end
    drain_outputs();
    pop_all_inflight();
    stop_mover();

    seen_last_before = 1'b0;
    seen_first_after = 1'b0;
    foreach (outcome_q[i]) begin
      if (outcome_q[i].age != 3) $fatal(1, "FAIL: reset case lookup at age %0d", outcome_q[i].age);
      if (v_at(outcome_q[i].look - 3, 0) == outcome_q[i].v_look) continue;
      if (outcome_q[i].look == reset_cycle + HIST_DEPTH - 1) seen_last_before = 1'b1;
      if (outcome_q[i].look == reset_cycle + HIST_DEPTH) seen_first_after = 1'b1;
    end
    if (!seen_last_before || !seen_first_after) begin
      $fatal(1, "FAIL: reset case missed lookups %0d cycles after reset with V moved",
             seen_last_before ? HIST_DEPTH : HIST_DEPTH - 1);
    end
    $display("history after reset: lookups %0d and %0d cycles after reset told apart",
             HIST_DEPTH - 1, HIST_DEPTH);
    checks += 2;
  endtask

  // ---------------------------------------------------------------------------
  // Directed: requests of a flow around a write that changes its class
  // ---------------------------------------------------------------------------
  // The flow's record in the old class is ahead of V of the new class. A
  // FLOW_CFG write in cycle w moves the flow while its requests are offered
  // from a swept offset, either one request or requests back to back. The
  // write reads the flow in the first cycle after w without a same-flow
  // stall and writes the schedule in the next cycle. A request read up to
  // that write uses the old class and record, and the record is cleared
  // after it. Later requests use the new class, and the first of them starts
  // at V of the new class.
  localparam int unsigned MOVE_PARK_CLASS = 3;
  localparam int unsigned MOVE_SETUP_LEN = 16000;
  localparam int unsigned MOVE_CLASSES[2] = '{0, 7};

  int unsigned move_cases;
  int unsigned move_offered_write;
  int unsigned move_taken_before;
  int unsigned move_taken_during;
  int unsigned move_taken_after;

  function automatic int unsigned move_tier(input int unsigned cls);
    return (cls == 7) ? 9 : 4;
  endfunction

  // Stored tag record of one flow against the model
  task automatic check_record(input int unsigned flow);
    agt_rank_pkg::tag_rec_t rec;
    rec = agt_rank_pkg::tag_rec_t'(tb_rank.dut.u_tag_ram.g_model.mem_r[flow]);
    if (rec.valid !== fvalid[flow]) begin
      $fatal(1, "FAIL: flow %0d record valid %0b, expected %0b", flow, rec.valid, fvalid[flow]);
    end
    if (fvalid[flow] && ((rec.finish !== fext[flow][31:0])
                         || (rec.lap !== 16'(fext[flow] / LAP)))) begin
      $fatal(1, "FAIL: flow %0d record %h/%h, expected %h/%h", flow, rec.finish, rec.lap,
             fext[flow][31:0], 16'(fext[flow] / LAP));
    end
    checks++;
  endtask

  task automatic class_change_case(input int unsigned from_cls, input int unsigned to_cls,
                                   input int first, input int last);
    longint      write_cycle;
    longint      access;
    longint      accept_cycle;
    longint      look_cycle;
    int          offset;
    bit          pending;
    bit          acked;
    int          first_new;
    rank_req_t   r;
    flow_cfg_t   rdata;
    flow_cfg_t   expect_rdata;

    // Fresh record in the old class
    set_flow(FLOW_MOVE, MOVE_PARK_CLASS, 0);
    set_flow(FLOW_MOVE, from_cls, move_tier(from_cls));
    send_req(make_req(FLOW_MOVE, MOVE_SETUP_LEN));
    drain_outputs();
    if (!fvalid[FLOW_MOVE] || (fext[FLOW_MOVE] <= vext[to_cls])) begin
      $fatal(1, "FAIL: class change case has no record ahead of V of class %0d", to_cls);
    end
    idle(1 + rnd(4));

    // Write and requests, one cycle per pass. The model takes the new class
    // for accepts from two cycles after the access and clears the record
    // before the lookups from three cycles after it.
    write_cycle  = cycle + 3;
    access       = -1;
    accept_cycle = -10;
    look_cycle   = -10;
    pending      = 1'b0;
    acked        = 1'b0;
    forever begin
      offset = int'(cycle - write_cycle);
      if ((offset >= 1) && (access < 0)
          && !((accept_cycle == cycle - 1) && (look_cycle == cycle + 1))) begin
        access = cycle;
      end
      if ((access >= 0) && (cycle == access + 2)) begin
        m_cls[FLOW_MOVE]  = to_cls;
        m_tier[FLOW_MOVE] = move_tier(to_cls);
      end
      if ((access >= 0) && (cycle == access + 3)) fvalid[FLOW_MOVE] = 1'b0;

      cfg_valid = (offset == 0);
      if (offset == 0) begin
        cfg            = '0;
        cfg.op         = CFG_WRITE;
        cfg.flow       = FLOW_W'(FLOW_MOVE);
        cfg.data.cls   = CLASS_W'(to_cls);
        cfg.data.tier  = TIER_W'(move_tier(to_cls));
        cfg.data.valid = 1'b1;
      end

      if (!pending && (offset >= first) && (offset <= last)) begin
        r       = make_req(FLOW_MOVE, 64 + rnd(200));
        pending = 1'b1;
      end
      req_valid = pending;
      if (pending) req = r;
      if (pending && (access >= 0) && (cycle == access + 1)) move_offered_write++;
      if (pending && req_ready) begin
        model_req(r);
        accept_cycle = cycle;
        look_cycle   = last_look;
        pending      = 1'b0;
        if (access < 0) move_taken_before++;
        else if (cycle <= access + 1) move_taken_during++;
        else move_taken_after++;
      end

      @(negedge clk);
      if (cfg_ack) acked = 1'b1;
      if (acked && !pending && (offset >= last)) break;
      if (offset > 200) $fatal(1, "FAIL: class change write not acked");
    end
    cfg_valid = 1'b0;
    req_valid = 1'b0;
    drain_outputs();

    // Next request, then the start tags and the record
    send_req(make_req(FLOW_MOVE, 100));
    drain_outputs();
    first_new = -1;
    foreach (inflight[i]) begin
      if ((first_new < 0) && (inflight[i].flow == FLOW_MOVE)
          && (inflight[i].list / MAX_TIERS == to_cls)) begin
        first_new = i;
      end
    end
    if ((first_new < 0) || (inflight[first_new].value != vext[to_cls])) begin
      $fatal(1, "FAIL: first start tag in class %0d after the class change is %0h, V %0h", to_cls,
             (first_new < 0) ? 0 : inflight[first_new].value, vext[to_cls]);
    end
    idle(2);
    check_record(FLOW_MOVE);
    cfg_op(CFG_READ, FLOW_MOVE, 0, 0, rdata);
    expect_rdata      = '0;
    expect_rdata.cls  = CLASS_W'(to_cls);
    expect_rdata.tier = TIER_W'(move_tier(to_cls));
    if (rdata !== expect_rdata) $fatal(1, "FAIL: flow %0d reads back %p", FLOW_MOVE, rdata);
    checks++;
    pop_all_inflight();
    move_cases++;
  endtask

  task automatic test_class_change();
    longint target;
    move_cases         = 0;
    move_offered_write = 0;
    move_taken_before  = 0;
    move_taken_during  = 0;
    move_taken_after   = 0;

    // Classes 0 and 7 at one V in the middle of a lap, so that a record of
    // either class ends in the next lap, ahead of the other's V
    set_weight(7 * MAX_TIERS + move_tier(7), 60000);
    set_weight(0 * MAX_TIERS + move_tier(0), 50000);
    target = ((lmax(vext[0], vext[7]) / LAP) + 3) * LAP + LAP / 2;
    foreach (MOVE_CLASSES[i]) begin
      while (vext[MOVE_CLASSES[i]] < target) begin
        push_vtime(MOVE_CLASSES[i], (target - vext[MOVE_CLASSES[i]] > LAP - 1)
                   ? vext[MOVE_CLASSES[i]] + LAP - 1 : target);
      end
    end
    idle(8);

    // One request first offered 3 cycles before the write to 6 after it
    for (int offset = -3; offset <= 6; offset++) begin
      if (offset % 2 == 0) class_change_case(7, 0, offset, offset);
      else class_change_case(0, 7, offset, offset);
    end

    // Requests back to back from up to 3 cycles before the write
    for (int offset = -3; offset <= 0; offset++) begin
      if (offset % 2 == 0) class_change_case(0, 7, offset, 6);
      else class_change_case(7, 0, offset, 6);
    end

    $display("class change: %0d cases, %0d requests offered in the schedule write cycle, taken %0d before the access, %0d in the access or write cycle, %0d after",
             move_cases, move_offered_write, move_taken_before, move_taken_during,
             move_taken_after);
    if (move_offered_write == 0) begin
      $fatal(1, "FAIL: class change cases never offered a request in the schedule write cycle");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed: a class that changes from ARRIVAL to START_TAG
  // ---------------------------------------------------------------------------
  // V stands still while the class has a time program, and three appends of
  // nearly 2^30 each would take a record three laps ahead of it if they
  // started at F_prev. After the change to START_TAG the flow's start tag is
  // compared as a serial number against the start tag V of a fresh flow of
  // the class. Both must lie in [V - 2^31, V + 2^30).
  localparam int unsigned PROG_CLASS = 2;
  localparam int unsigned PROG_TIER = 5;
  localparam int unsigned PROG_LEN = 16383;
  localparam int unsigned PROG_RANKS = 3;

  int unsigned case_fails;

  task automatic case_fail(input string text);
    $display("FAIL: %s", text);
    case_fails++;
  endtask

  task automatic test_program_change();
    rank_prog_e  old_prog;
    longint      v_class;
    longint      ahead_value;
    longint      fresh_value;
    int unsigned last;
    old_prog = class_cfg[PROG_CLASS].prog;
    set_flow(FLOW_REACT, PROG_CLASS, PROG_TIER);
    set_flow(FLOW_Z, PROG_CLASS, PROG_TIER);
    set_weight(PROG_CLASS * MAX_TIERS + PROG_TIER, 16'hFFFF);

    // Ranked under ARRIVAL, each append starts at V
    for (int unsigned i = 0; i < PROG_RANKS; i++) begin
      send_req(make_req(FLOW_REACT, PROG_LEN));
      drain_outputs();
      pop_all_inflight();
    end
    idle(4);

    // The class is idle, so the program may change
    if (class_busy[PROG_CLASS]) $fatal(1, "FAIL: program change case with class %0d busy",
                                       PROG_CLASS);
    class_cfg[PROG_CLASS].prog = RANK_START_TAG;
    idle(2);
    v_class = vext[PROG_CLASS];
    send_req(make_req(FLOW_REACT, 64));
    drain_outputs();
    last = inflight.size() - 1;
    ahead_value = inflight[last].value;
    send_req(make_req(FLOW_Z, 64));
    drain_outputs();
    last = inflight.size() - 1;
    fresh_value = inflight[last].value;
    $display("program change: V %0h, start tags %0h (record %0d laps ahead) and %0h",
             v_class, ahead_value, (ahead_value - v_class) / LAP, fresh_value);
    if ((ahead_value < v_class - (longint'(1) << 31)) || (ahead_value >= v_class + LAP)) begin
      case_fail($sformatf(
                  "program change: start tag %0h outside [V - 2^31, V + 2^30) of V %0h",
                  ahead_value, v_class));
    end
    if ((ahead_value > fresh_value)
        && serial_lt(ahead_value[31:0], fresh_value[31:0])) begin
      case_fail($sformatf(
                  "program change: start tag %0h serially before the fresh flow's %0h",
                  ahead_value[31:0], fresh_value[31:0]));
    end
    checks++;
    pop_all_inflight();
    class_cfg[PROG_CLASS].prog = old_prog;
    set_flow(FLOW_REACT, 7, 5);
    set_flow(FLOW_Z, 7, 4);
    set_weight(PROG_CLASS * MAX_TIERS + PROG_TIER, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Directed: program change at the tag stage of a request
  // ---------------------------------------------------------------------------
  // A CLASS_CFG write executed in the lookup cycle of a request finds the
  // class idle and takes effect in the tag stage, where the program is read,
  // so the request is ranked under the new program, start tag included. A
  // write executed in the accept cycle is seen by the lookup as well. The
  // flow's record is ahead of V, so the two programs give different start
  // tags when one is a tag program.
  localparam int unsigned EDGE_CLASS = 2;
  localparam int unsigned EDGE_TIER = 6;
  localparam int unsigned EDGE_LEN = 9000;
  localparam int unsigned EDGE_WEIGHT = 1000;

  int unsigned edge_cases;

  task automatic edge_case(input rank_prog_e from_prog, input rank_prog_e to_prog,
                           input bit in_tag_stage);
    longint      f_prev;
    longint      v_class;
    longint      expect_start;
    int unsigned refits_before;

    class_cfg[EDGE_CLASS].prog = from_prog;
    idle(2);
    send_req(make_req(FLOW_X, EDGE_LEN));
    drain_outputs();
    pop_all_inflight();
    idle(4);
    if (!fvalid[FLOW_X] || (fext[FLOW_X] <= vext[EDGE_CLASS])) begin
      $fatal(1, "FAIL: program edge case has no record ahead of V");
    end
    f_prev        = fext[FLOW_X];
    v_class       = vext[EDGE_CLASS];
    refits_before = tag_refits;

    // The request is taken, and this is its lookup cycle
    send_req(make_req(FLOW_X, 100));
    if (!dut.look_valid_r || (dut.look_req_r.flow != FLOW_W'(FLOW_X))) begin
      $fatal(1, "FAIL: program edge case missed the lookup cycle");
    end
    if (in_tag_stage) begin
      if (class_busy[EDGE_CLASS]) $fatal(1, "FAIL: class busy in the lookup cycle");
      @(negedge clk);
      if (!dut.tag_valid_r || (32'(dut.tag_flow_r) != FLOW_X)) begin
        $fatal(1, "FAIL: program edge case missed the tag stage");
      end
    end
    class_cfg[EDGE_CLASS].prog = to_prog;
    drain_outputs();

    expect_start = (to_prog inside {RANK_START_TAG, RANK_FINISH_TAG}) ? f_prev : v_class;
    if ((outcome.start != expect_start) || (fext[FLOW_X] != expect_start + 100 * EDGE_WEIGHT)) begin
      case_fail($sformatf("program edge %s to %s: model start %0h, record %0h, expected start %0h",
                          from_prog.name(), to_prog.name(), outcome.start, fext[FLOW_X],
                          expect_start));
    end
    if (in_tag_stage && (tag_refits == refits_before)) begin
      $fatal(1, "FAIL: program edge case %s to %s not seen only by the tag stage",
             from_prog.name(), to_prog.name());
    end
    if (!in_tag_stage && (tag_refits != refits_before)) begin
      $fatal(1, "FAIL: program edge case %s to %s not seen by the lookup", from_prog.name(),
             to_prog.name());
    end
    idle(2);
    check_record(FLOW_X);
    pop_all_inflight();
    edge_cases++;
  endtask

  task automatic test_program_edge();
    rank_prog_e old_prog;
    old_prog   = class_cfg[EDGE_CLASS].prog;
    edge_cases = 0;
    set_flow(FLOW_X, EDGE_CLASS, EDGE_TIER);
    set_weight(EDGE_CLASS * MAX_TIERS + EDGE_TIER, EDGE_WEIGHT);
    edge_case(RANK_START_TAG, RANK_ARRIVAL, 1'b1);
    edge_case(RANK_ARRIVAL, RANK_START_TAG, 1'b1);
    edge_case(RANK_FINISH_TAG, RANK_CONSTANT, 1'b1);
    edge_case(RANK_PACING, RANK_FINISH_TAG, 1'b1);
    edge_case(RANK_START_TAG, RANK_ARRIVAL, 1'b0);
    edge_case(RANK_ARRIVAL, RANK_FINISH_TAG, 1'b0);
    $display("program edge: %0d cases, %0d ranked under a program the lookup did not see",
             edge_cases, tag_refits);
    class_cfg[EDGE_CLASS].prog = old_prog;
    set_weight(EDGE_CLASS * MAX_TIERS + EDGE_TIER, 1);
    checks += edge_cases;
  endtask

  // ---------------------------------------------------------------------------
  // Directed: start tag limit
  // ---------------------------------------------------------------------------
  // A flow is ranked again and again while no packet starts, so each start
  // tag is the last F_prev, one L x INV_WEIGHT further ahead of V, until it
  // is capped at V + START_LEAD. The appends are dropped without a pop, V
  // then moves by more than one span, and the next start tag is the capped
  // F_prev. That request arrived before the move, so V of its time cycle
  // would cap it again. The offset of V in its lap puts the cap in the lap
  // after V, or F_prev in the lap after the cap.
  localparam int unsigned LIMIT_TIER = 10;
  localparam int unsigned LIMIT_LEN = 9000;
  localparam int unsigned LIMIT_WEIGHT = 8191;
  localparam int unsigned LIMIT_RANKS = 8;
  localparam longint LIMIT_SPAN = longint'(LIMIT_LEN) * longint'(LIMIT_WEIGHT);
  localparam longint LIMIT_MOVE = 100000000;

  int unsigned limit_cases;

  // Next appended value of the flow against the rule, independent of the model
  task automatic limit_check(input string name, input int unsigned cls, input longint start);
    int unsigned last;
    longint      expect_value;
    last         = inflight.size() - 1;
    expect_value = start;
    if (class_cfg[cls].prog == RANK_FINISH_TAG) expect_value += LIMIT_SPAN;
    if ((inflight[last].flow != FLOW_Y) || (inflight[last].value != expect_value)) begin
      case_fail($sformatf("start limit %s: flow %0d value %0h, expected %0h", name,
                          inflight[last].flow, inflight[last].value, expect_value));
    end
    checks++;
  endtask

  task automatic limit_case(input string name, input int unsigned cls, input longint lap_offset);
    longint      target;
    longint      v_first;
    longint      capped;
    int unsigned caps_before;
    rank_req_t   request;

    // Fresh record, V of the class at the given offset in a later lap
    set_flow(FLOW_Y, (cls + 1) % NUM_CLASS, LIMIT_TIER);
    set_flow(FLOW_Y, cls, LIMIT_TIER);
    set_weight(cls * MAX_TIERS + LIMIT_TIER, LIMIT_WEIGHT);
    target = ((vext[cls] / LAP) + 1) * LAP + lap_offset;
    while (vext[cls] < target) begin
      push_vtime(cls, (target - vext[cls] > LAP - 1) ? vext[cls] + LAP - 1 : target);
    end
    idle(8);

    // Ranked again and again at one V
    v_first     = vext[cls];
    capped      = v_first + START_LEAD;
    caps_before = caps_seen;
    for (int unsigned rank = 0; rank < LIMIT_RANKS; rank++) begin
      send_req(make_req(FLOW_Y, LIMIT_LEN));
      drain_outputs();
      limit_check(name, cls, (longint'(rank) * LIMIT_SPAN > START_LEAD) ? capped
                                                                         : v_first + longint'(rank) * LIMIT_SPAN);
    end
    if (vext[cls] != v_first) $fatal(1, "FAIL: start limit %s: V moved", name);
    if (caps_seen - caps_before != LIMIT_RANKS - 1 - START_LEAD / LIMIT_SPAN) begin
      $fatal(1, "FAIL: start limit %s: %0d start tags capped", name, caps_seen - caps_before);
    end
    if (fext[FLOW_Y] != capped + LIMIT_SPAN) begin
      case_fail($sformatf("start limit %s: model F_prev %0h, expected %0h", name, fext[FLOW_Y],
                          capped + LIMIT_SPAN));
    end
    idle(2);
    check_record(FLOW_Y);
    pop_all_inflight();

    // V moves, and the flow continues from the capped F_prev
    request = make_req(FLOW_Y, LIMIT_LEN);
    push_vtime(cls, v_first + LIMIT_MOVE);
    idle(8);
    send_req(request);
    drain_outputs();
    limit_check(name, cls, capped + LIMIT_SPAN);
    if (!outcome.used_hist || (outcome.v_used != v_first)) begin
      $fatal(1, "FAIL: start limit %s: the last request took V %0h, not V of its time cycle",
             name, outcome.v_used);
    end
    idle(2);
    check_record(FLOW_Y);
    pop_all_inflight();
    $display("start limit %s: V %0h, start tags capped at %0h (lap %0d of V %0d), next start %0h",
             name, v_first, capped, capped / LAP, v_first / LAP, capped + LIMIT_SPAN);
    limit_cases++;
  endtask

  // A record forced three laps ahead of V, which no traffic leaves, reads
  // as ahead by its serial compare alone. The lap counts must cap it.
  task automatic limit_forced_case(input int unsigned cls);
    agt_rank_pkg::tag_rec_t rec;
    longint                 finish;
    set_flow(FLOW_Y, (cls + 1) % NUM_CLASS, LIMIT_TIER);
    set_flow(FLOW_Y, cls, LIMIT_TIER);
    idle(2);
    finish     = vext[cls] + 3 * LAP + 5000;
    rec.finish = finish[31:0];
    rec.lap    = 16'(finish / LAP);
    rec.valid  = 1'b1;
    if (!serial_lt(rec.finish, vext[cls][31:0] + VALUE_W'(START_LEAD))) begin
      $fatal(1, "FAIL: start limit forced record not behind V + START_LEAD in serial order");
    end
    tb_rank.dut.u_tag_ram.g_model.mem_r[FLOW_Y] = rec;
    fext[FLOW_Y]   = finish;
    fvalid[FLOW_Y] = 1'b1;
    idle(2);
    send_req(make_req(FLOW_Y, LIMIT_LEN));
    drain_outputs();
    limit_check("record 3 laps ahead", cls, vext[cls] + START_LEAD);
    idle(2);
    check_record(FLOW_Y);
    pop_all_inflight();
    limit_cases++;
  endtask

  task automatic test_start_limit();
    limit_cases = 0;
    if (longint'(LIMIT_RANKS - 1) * LIMIT_SPAN <= START_LEAD + LIMIT_SPAN) begin
      $fatal(1, "FAIL: start limit ranks never reach the cap twice");
    end
    limit_case("cap in the lap after V", 7, LAP - START_LEAD / 2);
    limit_case("F_prev in the lap after the cap", 7, LAP - START_LEAD - 1000);
    limit_case("finish tag", 6, 5000);
    limit_forced_case(7);
    set_weight(7 * MAX_TIERS + LIMIT_TIER, 1);
    set_weight(6 * MAX_TIERS + LIMIT_TIER, 1);
    $display("start limit: %0d cases, %0d start tags capped in the whole run so far", limit_cases,
             caps_seen);
  endtask

  // ---------------------------------------------------------------------------
  // Directed: a time program while V moves across a wrap
  // ---------------------------------------------------------------------------
  // Decisions taken under START_TAG start after the class changed to
  // ARRIVAL, so V moves, crosses a multiple of 2^32 and a lap boundary while
  // two flows of the class are ranked back to back with same-flow stalls.
  // Their records must follow V of each lookup, through the forwarding path,
  // and the scrubber must leave them alone while V then stands still. After
  // a change back to START_TAG the first flow starts at F_prev, in
  // [V, V + 2^30) and not before a fresh flow at V in serial order.
  localparam int unsigned WRAP_CLASS = 2;
  localparam int unsigned WRAP_TIER_A = 1;
  localparam int unsigned WRAP_TIER_B = 2;
  localparam int unsigned WRAP_DECISIONS = 12;
  localparam int unsigned WRAP_REQS = 40;

  task automatic wrap_starts(input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      idle(2 + rnd(6));
      send_refund(1'b0);
      idle(rnd(3));
      send_start();
    end
  endtask

  task automatic test_nontag_wrap();
    rank_prog_e  old_prog;
    longint      target;
    longint      first_v;
    longint      lap_before;
    longint      v_class;
    longint      ahead_value;
    longint      fresh_value;
    int unsigned stalls_before;
    int unsigned last;
    entry_t      e;
    old_prog = class_cfg[WRAP_CLASS].prog;
    set_flow(FLOW_HAZ_A, WRAP_CLASS, WRAP_TIER_A);
    set_flow(FLOW_HAZ_B, WRAP_CLASS, WRAP_TIER_B);
    set_flow(FLOW_Y, WRAP_CLASS, WRAP_TIER_B);
    set_weight(WRAP_CLASS * MAX_TIERS + WRAP_TIER_A, 60000);
    set_weight(WRAP_CLASS * MAX_TIERS + WRAP_TIER_B, 30000);

    // V of the class to half a lap before a multiple of 2^32
    class_cfg[WRAP_CLASS].prog = RANK_START_TAG;
    idle(2);
    target = ((vext[WRAP_CLASS] >> 32) + 1) * (64'd1 << 32) - LAP / 2 - 400000;
    while (vext[WRAP_CLASS] < target) begin
      push_vtime(WRAP_CLASS, (target - vext[WRAP_CLASS] > LAP - 1) ? vext[WRAP_CLASS] + LAP - 1
                                                                   : target);
    end

    // Decisions under START_TAG, the last ones past the wrap
    first_v = vext[WRAP_CLASS];
    for (int unsigned i = 0; i < WRAP_DECISIONS; i++) begin
      e.flow  = FLOW_PUSHER;
      e.list  = WRAP_CLASS * MAX_TIERS + 6;
      e.len   = 0;
      e.value = first_v + 1000 + 50000 * i;
      if (i >= WRAP_DECISIONS / 2) e.value += LAP / 8 * (i - WRAP_DECISIONS / 2 + 1);
      drive_pop(e);
      @(negedge clk);
      pop_valid = 1'b0;
    end
    if (decided_q[$].start < ((first_v >> 32) + 1) * (64'd1 << 32)) begin
      $fatal(1, "FAIL: wrap case decisions end before the wrap");
    end
    idle(4);
    class_cfg[WRAP_CLASS].prog = RANK_ARRIVAL;
    idle(2);

    // Requests while those packets start
    stalls_before = stalls_seen;
    lap_before    = vext[WRAP_CLASS] / LAP;
    fork
      wrap_starts(WRAP_DECISIONS);
      begin
        for (int unsigned i = 0; i < WRAP_REQS; i++) begin
          send_req(make_req((i % 4 < 2) ? FLOW_HAZ_A : FLOW_HAZ_B, 1000 + rnd(15000)));
          if (rnd(4) == 0) idle(1 + rnd(3));
        end
      end
    join
    drain_outputs();
    pop_all_inflight();
    idle(4);
    if (stalls_seen == stalls_before) $fatal(1, "FAIL: wrap case never stalled");
    if (vext[WRAP_CLASS] / LAP == lap_before) $fatal(1, "FAIL: wrap case V kept its lap");
    if (vext[WRAP_CLASS] < ((first_v >> 32) + 1) * (64'd1 << 32)) begin
      $fatal(1, "FAIL: wrap case V did not wrap");
    end
    $display("time program wrap: V %0h to %0h, %0d stalls, records %0h and %0h",
             first_v, vext[WRAP_CLASS], stalls_seen - stalls_before, fext[FLOW_HAZ_A],
             fext[FLOW_HAZ_B]);
    check_record(FLOW_HAZ_A);
    check_record(FLOW_HAZ_B);

    // Records ahead of the final V, the first one in the next lap
    send_req(make_req(FLOW_HAZ_A, 16000));
    send_req(make_req(FLOW_HAZ_A, 16000));
    send_req(make_req(FLOW_HAZ_B, 2000));
    drain_outputs();
    pop_all_inflight();
    if ((fext[FLOW_HAZ_A] / LAP) == (vext[WRAP_CLASS] / LAP)) begin
      $fatal(1, "FAIL: wrap case record %0h in the lap of V %0h", fext[FLOW_HAZ_A],
             vext[WRAP_CLASS]);
    end

    // V stands still for a whole scrubber period
    idle(2 ** SCRUB_W + 64);
    check_record(FLOW_HAZ_A);
    check_record(FLOW_HAZ_B);

    // Back to START_TAG
    class_cfg[WRAP_CLASS].prog = RANK_START_TAG;
    idle(2);
    v_class = vext[WRAP_CLASS];
    send_req(make_req(FLOW_HAZ_A, 64));
    drain_outputs();
    last        = inflight.size() - 1;
    ahead_value = inflight[last].value;
    send_req(make_req(FLOW_Y, 64));
    drain_outputs();
    last        = inflight.size() - 1;
    fresh_value = inflight[last].value;
    $display("time program wrap: V %0h, start tags %0h and %0h", v_class, ahead_value, fresh_value);
    if ((ahead_value < v_class) || (ahead_value >= v_class + LAP)) begin
      case_fail($sformatf("time program wrap: start tag %0h outside [V, V + 2^30) of V %0h",
                          ahead_value, v_class));
    end
    if (serial_lt(ahead_value[31:0], fresh_value[31:0])) begin
      case_fail($sformatf("time program wrap: start tag %0h serially before the fresh flow's %0h",
                          ahead_value[31:0], fresh_value[31:0]));
    end
    checks++;
    pop_all_inflight();
    class_cfg[WRAP_CLASS].prog = old_prog;
    set_weight(WRAP_CLASS * MAX_TIERS + WRAP_TIER_A, 1);
    set_weight(WRAP_CLASS * MAX_TIERS + WRAP_TIER_B, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Directed: scrubber period under back-to-back requests
  // ---------------------------------------------------------------------------
  // Every record is made two laps stale, then requests of four flows come in
  // every cycle, so that no write slot is free for a stale mark except after
  // a forced visit. Every flow must still be visited within 2^SCRUB_W cycles.
  localparam int unsigned SCRUB_CLASS = 7;
  localparam int unsigned SCRUB_TIER = 2;
  localparam int unsigned SCRUB_STREAM = 4;

  longint      scrub_visit_q[$];
  int unsigned scrub_marks;
  bit          scrub_watch;

  always @(posedge clk) begin
    if (rst_n && scrub_watch) begin
      if (dut.scrub_grant) scrub_visit_q.push_back(cycle);
      if (dut.scrub_wr_grant) scrub_marks++;
    end
  end

  task automatic test_scrub_period();
    longint      pass;
    longint      worst;
    int unsigned sent;
    for (int unsigned flow = 0; flow < FLOWS; flow++) begin
      set_flow(flow, SCRUB_CLASS, SCRUB_TIER);
    end
    set_weight(SCRUB_CLASS * MAX_TIERS + SCRUB_TIER, 1);
    for (int unsigned flow = 0; flow < FLOWS; flow++) begin
      send_req(make_req(flow, 64));
    end
    drain_outputs();
    pop_all_inflight();

    // Three laps on, every record is stale
    push_vtime(SCRUB_CLASS, vext[SCRUB_CLASS] + LAP - 1);
    push_vtime(SCRUB_CLASS, vext[SCRUB_CLASS] + LAP - 1);
    push_vtime(SCRUB_CLASS, vext[SCRUB_CLASS] + LAP - 1);

    scrub_visit_q.delete();
    scrub_marks = 0;
    scrub_watch = 1'b1;
    sent        = 0;
    while (scrub_visit_q.size() < 2 * FLOWS) begin
      send_req(make_req(sent % SCRUB_STREAM, 64));
      sent++;
      if (cycle > WATCHDOG) $fatal(1, "FAIL: scrubber period case stuck");
    end
    scrub_watch = 1'b0;
    drain_outputs();
    pop_all_inflight();

    worst = 0;
    for (int unsigned i = 0; i + FLOWS < scrub_visit_q.size(); i++) begin
      pass  = scrub_visit_q[i+FLOWS] - scrub_visit_q[i];
      worst = lmax(worst, pass);
    end
    $display("scrub period: %0d visits, %0d stale marks, longest pass %0d cycles, bound %0d",
             scrub_visit_q.size(), scrub_marks, worst, 2 ** SCRUB_W);
    if (scrub_marks == 0) $fatal(1, "FAIL: scrubber period case marked no record");
    if (worst > 2 ** SCRUB_W) begin
      case_fail($sformatf("scrub period: a flow waited %0d cycles between visits, bound %0d",
                            worst, 2 ** SCRUB_W));
    end
    checks++;
  endtask

  // ---------------------------------------------------------------------------
  // Directed: first requests after the initialization sweep
  // ---------------------------------------------------------------------------
  // The first and last flows of the sweep hold a valid record in class 7
  // before a reset. They are requested in the first cycles the unit is
  // ready, and must be ranked in class 0, tier 0, from V.
  task automatic test_init_first();
    longint ready_cycle;
    set_flow(0, 7, 3);
    set_flow(FLOWS - 1, 7, 3);
    send_req(make_req(0, 1000));
    send_req(make_req(FLOWS - 1, 1000));
    drain_outputs();
    pop_all_inflight();

    rst_n = 1'b0;
    idle(2);
    decided_q.delete();
    sent_q.delete();
    weight_wr_q.delete();
    foreach (vext[c]) vext[c] = 0;
    for (int unsigned f = 0; f < FLOWS; f++) begin
      fvalid[f] = 1'b0;
      busy[f]   = 1'b0;
      m_cls[f]  = 0;
      m_tier[f] = 0;
    end
    for (int unsigned l = 0; l < MAX_LISTS; l++) inv_weight[l] = WEIGHT_W'(1);
    rst_n = 1'b1;
    while (!req_ready) @(negedge clk);
    ready_cycle = cycle;
    send_req(make_req(FLOWS - 1, 100));
    send_req(make_req(0, 100));
    if (cycle != ready_cycle + 2) $fatal(1, "FAIL: first requests took %0d cycles",
                                         cycle - ready_cycle);
    drain_outputs();
    foreach (inflight[i]) begin
      if ((inflight[i].list != 0) || (inflight[i].value != 0)) begin
        case_fail($sformatf("init: flow %0d ranked in list %0d at %0h", inflight[i].flow,
                              inflight[i].list, inflight[i].value));
      end
    end
    $display("init: flows %0d and 0 ranked in the first two ready cycles, %0d cycles after reset",
             FLOWS - 1, ready_cycle - reset_cycle);
    pop_all_inflight();
    checks++;
  endtask

  // ---------------------------------------------------------------------------
  // Directed: output held back while requests and a class change wait
  // ---------------------------------------------------------------------------
  // The tier lists take nothing for 300 cycles. Requests of distinct flows
  // are offered throughout and a FLOW_CFG write moves one of them. The write
  // must be acked while the output is held, and every append must come out
  // in order once it is released.
  task automatic test_hold_output();
    flow_cfg_t   rdata;
    int unsigned taken;
    set_flow(8, 1, 2);
    set_flow(9, 1, 3);
    bp_hold = 1'b1;
    fork
      begin
        for (int unsigned i = 0; i < 12; i++) begin
          send_req(make_req(i % 6 + 4, 100 + i));
        end
      end
      begin
        idle(20);
        cfg_op(CFG_WRITE, 9, 5, 1, rdata);
        m_cls[9]  = 5;
        m_tier[9] = 1;
        fvalid[9] = 1'b0;
      end
    join_any
    idle(300);
    taken = exp_popped;
    if (expq.size() == 0) $fatal(1, "FAIL: hold case queued nothing");
    bp_hold = 1'b0;
    wait fork;
    drain_outputs();
    $display("hold: %0d appends released after 300 held cycles", exp_popped - taken);
    pop_all_inflight();
    checks++;
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    flow_cfg_t   rdata;
    int unsigned weights[MAX_LISTS];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(rnd32());

    cycle       = 0;
    now_base    = 64'h1_0000_0000 - 64'd100000 - longint'(rnd(50000));
    reset_cycle = 0;
    in_reset    = 1'b1;
    foreach (hist_cycle[i]) hist_cycle[i] = -1;
    foreach (lap_move[c]) lap_move[c] = 0;
    exp_pushed       = 0;
    exp_popped       = 0;
    last_look        = -10;
    last_look_flow   = 0;
    hist_lookups     = 0;
    hist_moved       = 0;
    mover_on         = 1'b0;
    mover_busy       = 1'b0;
    hist_flow_next   = 0;
    checks      = 0;
    busy_cycles = 0;
    taken_class = '0;
    wraps_seen  = 0;
    case_fails = 0;
    tag_refits  = 0;
    scrub_watch = 1'b0;
    stalls_seen = 0;
    caps_seen   = 0;
    dut_caps    = 0;
    bp_enable   = 1'b0;
    bp_hold     = 1'b0;
    rst_n       = 1'b0;
    req_valid   = 1'b0;
    req         = '0;
    pop_valid   = 1'b0;
    pop         = '0;
    refund_valid = 1'b0;
    refund_empty = 1'b0;
    pkt_start   = 1'b0;
    cfg_valid   = 1'b0;
    cfg         = '0;
    weight_wr_valid = 1'b0;
    weight_wr_list  = '0;
    weight_wr_value = '0;
    weight_rd_list  = '0;
    app_ready   = 1'b1;
    class_cfg   = '0;
    foreach (vext[c]) vext[c] = 0;
    for (int unsigned f = 0; f < FLOWS; f++) begin
      fext[f]   = 0;
      fvalid[f] = 1'b0;
      busy[f]   = 1'b0;
      m_cls[f]  = 0;
      m_tier[f] = 0;
    end
    for (int unsigned l = 0; l < MAX_LISTS; l++) begin
      weights[l]    = rand_weight();
      inv_weight[l] = WEIGHT_W'(1);
    end
    class_cfg[0].prog = RANK_START_TAG;
    class_cfg[1].prog = RANK_FINISH_TAG;
    class_cfg[2].prog = RANK_ARRIVAL;
    class_cfg[3].prog = RANK_PACING;
    class_cfg[4].prog = RANK_CONSTANT;
    class_cfg[5].prog = (rnd(2) == 0) ? RANK_START_TAG : RANK_FINISH_TAG;
    class_cfg[6].prog = RANK_FINISH_TAG;
    class_cfg[7].prog = RANK_START_TAG;
    for (int unsigned c = 0; c < NUM_CLASS; c++) begin
      class_cfg[c].const_value = rnd32();
    end

    idle(4);
    rst_n = 1'b1;
    while (!init_done) begin
      if (req_ready) $fatal(1, "FAIL: ready during initialization");
      @(negedge clk);
    end

    // Reset values, then a random table written through the port
    check_weights();
    for (int unsigned l = 0; l < MAX_LISTS; l++) begin
      set_weight(l, weights[l]);
    end
    check_weights();

    // Flush ops are acked at once
    cfg_op(CFG_FLUSH_SET, 3, 0, 0, rdata);
    cfg_op(CFG_FLUSH_CLR, 3, 0, 0, rdata);

    for (int unsigned f = 0; f < RAND_FLOWS; f++) begin
      set_flow(f, rnd(RAND_CLASS), rnd(TIERS));
    end

    test_vtime_forward();
    test_hazard();
    test_reactivate();
    test_weight_write();
    test_weight_at_decision();
    test_random();
    $display("random traffic: %0d lookups took V of the time cycle, %0d of them not V of the lookup, %0d start tags capped",
             hist_lookups, hist_moved, caps_seen);
    if (hist_moved == 0) $fatal(1, "FAIL: no random lookup took an older V");
    if (caps_seen == 0) $fatal(1, "FAIL: no random start tag was capped");
    test_throughput();
    test_scrub_alias();
    test_vtime_queue();
    test_vtime_history();
    test_vtime_reset();
    test_history_reset();
    test_class_change();
    test_program_change();
    test_program_edge();
    test_start_limit();
    test_nontag_wrap();
    test_scrub_period();
    test_hold_output();
    test_init_first();

    if (wraps_seen == 0) $fatal(1, "FAIL: no tag value crossed 2^32");
    if (dut_caps != caps_seen) begin
      $fatal(1, "FAIL: the unit capped %0d start tags, the model %0d", dut_caps, caps_seen);
    end
    if (busy_cycles == 0) $fatal(1, "FAIL: no class busy");
    $display("tb_rank: %0d checks, %0d wrapped tags, %0d hazard stalls, %0d cycles", checks,
             wraps_seen, stalls_seen, cycle);
    $display("tb_rank: class busy checked in every cycle, %0d cycles with a busy class",
             busy_cycles);
    $display("tb_rank: %0d start tags capped", caps_seen);
    if (case_fails != 0) $fatal(1, "FAIL: %0d directed cases failed", case_fails);
    if (quick_done !== 1'b1 || quick_errors != 0 || quick_cover_errors != 0) begin
      $fatal(1, "FAIL: one-cycle reset case done %b, %0d errors", quick_done,
             quick_errors + quick_cover_errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
