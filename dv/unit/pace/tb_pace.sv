// =============================================================================
// tb_pace.sv : agt_pace unit testbench
// =============================================================================

module tb_pace;
  import agt_pkg::*;

  localparam int unsigned FLOWS = 64;
  localparam int unsigned WHEEL_SLOTS = 4096;
  localparam int unsigned SLOT_CYCLES = 16;
  localparam int unsigned RELEASE_LEAD = 5;
  localparam int unsigned HOLD_DEPTH = 4;
  localparam int unsigned SCRUB_W = 12;
  localparam longint FX = 4096;
  localparam longint NOW_START = 64'hFFFF_0000;
  localparam longint WATCHDOG = 2000000;
  localparam longint PASS_LAT = 16;
  localparam longint RELEASE_LAT = 24;
  localparam int unsigned RAND_FLOWS = 40;
  localparam int unsigned LONG_SLOT_CYCLES = 1 << 20;
  localparam int unsigned LONG_WHEEL_SLOTS = 64;
  localparam longint LONG_STEP = 1 << 17;

  typedef enum int {
    F_IDLE,
    F_WAIT,
    F_SCHED
  } flow_state_e;

  typedef struct {
    longint   due;
    flow_ev_t ev;
  } pend_ev_t;

  // ---------------------------------------------------------------------------
  // Clock, time and device under test
  // ---------------------------------------------------------------------------
  logic                       clk;
  logic                       rst_n;
  logic       [   TIME_W-1:0] now;
  longint                     now_abs;
  logic                       init_done;
  logic                       fev_valid;
  flow_ev_t                   fev;
  logic                       fev_ready;
  logic                       req_valid;
  rank_req_t                  req;
  logic                       req_ready;
  logic                       pop_valid;
  pop_ev_t                    pop;
  logic                       refund_valid;
  refund_t                    refund;
  logic       [NUM_CLASS-1:0] over_max;
  logic       [NUM_CLASS-1:0] under_min;
  logic                       port_over;
  logic       [NUM_CLASS-1:0] max_short;
  logic       [NUM_CLASS-1:0] max_near;
  logic                       port_short;
  logic                       port_near;
  logic       [    LEN_W-1:0] mtu;
  class_cfg_t [NUM_CLASS-1:0] class_cfg;
  port_cfg_t                  port_cfg;
  logic                       cfg_valid;
  cfg_req_t                   cfg;
  logic                       cfg_ack;
  flow_cfg_t                  cfg_rdata;
  logic                       ecc_corr;
  logic                       ecc_fatal;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    now_abs <= now_abs + 1;
  end

  assign now = now_abs[TIME_W-1:0];

  agt_pace #(
      .FLOWS       (FLOWS),
      .WHEEL_SLOTS (WHEEL_SLOTS),
      .SLOT_CYCLES (SLOT_CYCLES),
      .RELEASE_LEAD(RELEASE_LEAD),
      .HOLD_DEPTH  (HOLD_DEPTH),
      .SCRUB_W     (SCRUB_W)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_now            (now),
      .o_init_done      (init_done),
      .i_fev_valid      (fev_valid),
      .i_fev            (fev),
      .o_fev_ready      (fev_ready),
      .o_req_valid      (req_valid),
      .o_req            (req),
      .i_req_ready      (req_ready),
      .i_pop_ev_valid   (pop_valid),
      .i_pop_ev         (pop),
      .i_refund_valid   (refund_valid),
      .i_refund         (refund),
      .o_class_over_max (over_max),
      .o_class_under_min(under_min),
      .o_port_over_max  (port_over),
      .o_class_max_short(max_short),
      .o_class_max_near (max_near),
      .o_port_max_short (port_short),
      .o_port_max_near  (port_near),
      .i_class_cfg      (class_cfg),
      .i_port_cfg       (port_cfg),
      .i_mtu            (mtu),
      .i_cfg_valid      (cfg_valid),
      .i_cfg            (cfg),
      .o_cfg_ack        (cfg_ack),
      .o_cfg_rdata      (cfg_rdata),
      .o_ecc_corr       (ecc_corr),
      .o_ecc_fatal      (ecc_fatal),
      .i_ecc_inject     ('0)
  );

  // ---------------------------------------------------------------------------
  // Long idle instance
  // ---------------------------------------------------------------------------
  // Slots of 2^20 cycles let the release pointer follow a time base that moves
  // by LONG_STEP per cycle, so 2^31 cycles pass in a few thousand cycles.
  logic                       long_rst_n;
  longint                     long_now_abs;
  longint                     long_step;
  logic       [   TIME_W-1:0] long_now;
  logic                       long_init_done;
  logic                       long_fev_valid;
  flow_ev_t                   long_fev;
  logic                       long_fev_ready;
  logic                       long_req_valid;
  rank_req_t                  long_req;
  logic                       long_cfg_valid;
  cfg_req_t                   long_cfg;
  logic                       long_cfg_ack;
  flow_cfg_t                  long_cfg_rdata;
  logic       [NUM_CLASS-1:0] long_over_max;
  logic       [NUM_CLASS-1:0] long_under_min;
  logic                       long_port_over;
  logic       [NUM_CLASS-1:0] long_max_short;
  logic       [NUM_CLASS-1:0] long_max_near;
  logic                       long_port_short;
  logic                       long_port_near;
  logic                       long_ecc_corr;
  logic                       long_ecc_fatal;

  always @(posedge clk) begin
    long_now_abs <= long_now_abs + long_step;
  end

  assign long_now = long_now_abs[TIME_W-1:0];

  agt_pace #(
      .FLOWS      (FLOWS),
      .WHEEL_SLOTS(LONG_WHEEL_SLOTS),
      .SLOT_CYCLES(LONG_SLOT_CYCLES),
      .SCRUB_W    (SCRUB_W)
  ) long_dut (
      .i_clk            (clk),
      .i_rst_n          (long_rst_n),
      .i_now            (long_now),
      .o_init_done      (long_init_done),
      .i_fev_valid      (long_fev_valid),
      .i_fev            (long_fev),
      .o_fev_ready      (long_fev_ready),
      .o_req_valid      (long_req_valid),
      .o_req            (long_req),
      .i_req_ready      (1'b1),
      .i_pop_ev_valid   (1'b0),
      .i_pop_ev         ('0),
      .i_refund_valid   (1'b0),
      .i_refund         ('0),
      .o_class_over_max (long_over_max),
      .o_class_under_min(long_under_min),
      .o_port_over_max  (long_port_over),
      .o_class_max_short(long_max_short),
      .o_class_max_near (long_max_near),
      .o_port_max_short (long_port_short),
      .o_port_max_near  (long_port_near),
      .i_class_cfg      ('0),
      .i_port_cfg       ('0),
      .i_mtu            (LEN_W'(1518)),
      .i_cfg_valid      (long_cfg_valid),
      .i_cfg            (long_cfg),
      .o_cfg_ack        (long_cfg_ack),
      .o_cfg_rdata      (long_cfg_rdata),
      .o_ecc_corr       (long_ecc_corr),
      .o_ecc_fatal      (long_ecc_fatal),
      .i_ecc_inject     ('0)
  );

  // ---------------------------------------------------------------------------
  // One-cycle resets
  // ---------------------------------------------------------------------------
  // Idle units reset for a single edge from random power-up state, with the
  // assertions on and the buckets of half the classes and the port enabled.
  // No request, acknowledge or memory error may come out, and events wait
  // for the initialization sweeps.
  localparam int unsigned RESET_UNITS = 8;
  localparam int unsigned RESET_SLOTS = 64;
  localparam int unsigned RESET_CYCLES = FLOWS + RESET_SLOTS + 8 * SLOT_CYCLES;

  logic                         quick_rst_n;
  class_cfg_t [  NUM_CLASS-1:0] quick_class_cfg;
  port_cfg_t                    quick_port_cfg;
  logic       [RESET_UNITS-1:0] quick_busy;
  logic       [RESET_UNITS-1:0] quick_fev_ready;
  logic       [RESET_UNITS-1:0] quick_init_done;
  int unsigned                  quick_errors;
  logic                         quick_done;

  for (genvar unit = 0; unit < RESET_UNITS; unit++) begin : g_quick
    logic req_valid_q;
    logic cfg_ack_q;
    logic ecc_corr_q;
    logic ecc_fatal_q;

    /* verilator lint_off PINCONNECTEMPTY */
    agt_pace #(
        .FLOWS       (FLOWS),
        .WHEEL_SLOTS (RESET_SLOTS),
        .SLOT_CYCLES (SLOT_CYCLES),
        .RELEASE_LEAD(RELEASE_LEAD),
        .HOLD_DEPTH  (HOLD_DEPTH),
        .SCRUB_W     (SCRUB_W)
    ) u_quick (
        .i_clk            (clk),
        .i_rst_n          (quick_rst_n),
        .i_now            (now),
        .o_init_done      (quick_init_done[unit]),
        .i_fev_valid      (1'b0),
        .i_fev            ('0),
        .o_fev_ready      (quick_fev_ready[unit]),
        .o_req_valid      (req_valid_q),
        .o_req            (),
        .i_req_ready      (1'b1),
        .i_pop_ev_valid   (1'b0),
        .i_pop_ev         ('0),
        .i_refund_valid   (1'b0),
        .i_refund         ('0),
        .o_class_over_max (),
        .o_class_under_min(),
        .o_port_over_max  (),
        .o_class_max_short(),
        .o_class_max_near (),
        .o_port_max_short (),
        .o_port_max_near  (),
        .i_class_cfg      (quick_class_cfg),
        .i_port_cfg       (quick_port_cfg),
        .i_mtu            (LEN_W'(1518)),
        .i_cfg_valid      (1'b0),
        .i_cfg            ('0),
        .o_cfg_ack        (cfg_ack_q),
        .o_cfg_rdata      (),
        .o_ecc_corr       (ecc_corr_q),
        .o_ecc_fatal      (ecc_fatal_q),
        .i_ecc_inject     ('0),
        .o_injected       (),
        .o_ecc_capt_slot  (),
        .o_ecc_capt_node  ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Event ready only once the sweeps are done
    assign quick_busy[unit] = req_valid_q || cfg_ack_q || ecc_corr_q || ecc_fatal_q
                              || (quick_fev_ready[unit] && !quick_init_done[unit]);
  end

  tb_reset_watch #(
      .NAME  ("tb_pace"),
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

  initial begin
    quick_class_cfg = '0;
    quick_port_cfg  = '{max_rate: RATE_W'(4096), max_burst: BURST_W'(9000)};
    for (int unsigned cls = 0; cls < NUM_CLASS; cls += 2) begin
      quick_class_cfg[cls].min_rate  = RATE_W'(1024);
      quick_class_cfg[cls].min_burst = BURST_W'(3000);
      quick_class_cfg[cls].max_rate  = RATE_W'(2048);
      quick_class_cfg[cls].max_burst = BURST_W'(6000);
    end
  end

  // ---------------------------------------------------------------------------
  // Scrubber monitors
  // ---------------------------------------------------------------------------
  int unsigned      scrub_marks;
  longint           scrub_max_age;
  logic [FLOWS-1:0] scrub_rec_valid;
  int unsigned      long_marks;
  longint           long_max_age;
  logic [FLOWS-1:0] long_rec_valid;

  tb_pace_scrub_mon #(
      .NAME   ("dut"),
      .FLOWS  (FLOWS),
      .SCRUB_W(SCRUB_W)
  ) u_scrub_mon (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_init_done(dut.u_event.o_init_done),
      .i_now      (now),
      .i_rec_we   (dut.u_event.rec_we),
      .i_rec_waddr(dut.u_event.rec_waddr),
      .i_rec_wdata(dut.u_event.rec_wdata),
      .i_scrub_wr (dut.u_event.scrub_wr_grant),
      .o_marks    (scrub_marks),
      .o_max_age  (scrub_max_age),
      .o_rec_valid(scrub_rec_valid)
  );

  tb_pace_scrub_mon #(
      .NAME   ("long_dut"),
      .FLOWS  (FLOWS),
      .SCRUB_W(SCRUB_W)
  ) u_long_mon (
      .i_clk      (clk),
      .i_rst_n    (long_rst_n),
      .i_init_done(long_dut.u_event.o_init_done),
      .i_now      (long_now),
      .i_rec_we   (long_dut.u_event.rec_we),
      .i_rec_waddr(long_dut.u_event.rec_waddr),
      .i_rec_wdata(long_dut.u_event.rec_wdata),
      .i_scrub_wr (long_dut.u_event.scrub_wr_grant),
      .o_marks    (long_marks),
      .o_max_age  (long_max_age),
      .o_rec_valid(long_rec_valid)
  );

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

  function automatic longint lmax(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint lmin(input longint a, input longint b);
    return (a < b) ? a : b;
  endfunction

  // Nearest absolute time to a reference with these low 32 bits
  function automatic longint unwrap(input logic [31:0] value, input longint ref_time);
    longint diff;
    diff = longint'(signed'(value - ref_time[31:0]));
    return ref_time + diff;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of eligible times
  // ---------------------------------------------------------------------------
  // Each flow's record holds the earliest time of its next head in 1/4096
  // cycle. A new head is due at that time or at its arrival, whichever is later.
  flow_state_e state         [FLOWS];
  longint      interval      [FLOWS];
  bit          rec_valid     [FLOWS];
  longint      rec_time      [FLOWS];
  longint      exp_elig      [FLOWS];
  longint      push_time     [FLOWS];
  bit          push_paced    [FLOWS];
  flow_ev_t    inflight      [FLOWS];
  bit          auto_next     [FLOWS];
  pend_ev_t    pending       [    $];
  bit          hazard_flow   [FLOWS];
  longint      hazard_expect [FLOWS][$];
  int unsigned hazard_checks;
  longint      out_times     [    $];
  bit          timing_on;
  int unsigned outputs;
  int unsigned checks;
  int unsigned released_late;
  int unsigned released_early;
  bit          bypassed      [FLOWS];
  int unsigned hold_writes;
  int unsigned hold_full;
  int unsigned seen_rec_later;
  int unsigned seen_arrival_later;
  longint      max_late;
  longint      max_early;
  longint      cycle;

  function automatic void model_push(input flow_ev_t ev, input longint t);
    int unsigned flow;
    longint      arrival;
    longint      elig;
    flow = ev.flow;
    if (ev.kind == FEV_IDLE) begin
      state[flow] = F_IDLE;
      return;
    end
    arrival = unwrap(ev.head_arrival, t);
    if (rec_valid[flow] && (rec_time[flow] / FX >= arrival)) begin
      elig = rec_time[flow];
      seen_rec_later++;
    end else begin
      elig = arrival * FX;
      seen_arrival_later++;
    end
    rec_valid[flow]  = 1'b1;
    rec_time[flow]   = elig + longint'(ev.head_len) * interval[flow];
    if (hazard_flow[flow]) begin
      hazard_expect[flow].push_back(elig / FX);
      return;
    end
    state[flow]      = F_WAIT;
    exp_elig[flow]   = elig / FX;
    push_time[flow]  = t;
    push_paced[flow] = (interval[flow] != 0);
    inflight[flow]   = ev;
  endfunction

  function automatic int unsigned outputs_since(input longint t);
    int unsigned count;
    count = 0;
    foreach (out_times[i]) begin
      if (out_times[i] >= t) count++;
    end
    return count;
  endfunction

  function automatic flow_ev_t make_ev(input flow_ev_kind_e kind, input int unsigned flow,
                                       input int unsigned dep_len);
    flow_ev_t ev;
    ev.kind         = kind;
    ev.flow         = FLOW_W'(flow);
    ev.dep_len      = LEN_W'(dep_len);
    ev.head_len     = LEN_W'(1 + rnd(16383));
    ev.head_arrival = TIME_W'(now_abs - ((rnd(4) == 0) ? rnd(6000) : rnd(64)));
    return ev;
  endfunction

  function automatic void schedule(input longint due, input flow_ev_t ev);
    pend_ev_t p;
    p.due = due;
    p.ev  = ev;
    pending.push_back(p);
  endfunction

  // ---------------------------------------------------------------------------
  // Output monitor
  // ---------------------------------------------------------------------------
  bit bp_enable;

  always @(negedge clk) begin
    req_ready = bp_enable ? (rnd(4) != 0) : 1'b1;
    if (rst_n && req_valid && req_ready && hazard_flow[req.flow]) begin
      int unsigned flow;
      longint      elig;
      flow = req.flow;
      elig = unwrap(req.eligible, now_abs);
      if (hazard_expect[flow].size() == 0) $fatal(1, "FAIL: unexpected request of flow %0d", flow);
      if (elig != hazard_expect[flow][0]) begin
        $fatal(1, "FAIL: flow %0d eligible %0d, expected %0d after back-to-back events", flow, elig,
               hazard_expect[flow][0]);
      end
      void'(hazard_expect[flow].pop_front());
      hazard_checks++;
    end else if (rst_n && req_valid && req_ready) begin
      int unsigned flow;
      longint      elig;
      longint      start;
      longint      late;
      flow = req.flow;
      if (state[flow] != F_WAIT) begin
        $fatal(1, "FAIL: release of flow %0d that is not waiting", flow);
      end
      elig = unwrap(req.eligible, exp_elig[flow]);
      if (elig != exp_elig[flow]) begin
        $fatal(1, "FAIL: flow %0d eligible %0d, expected %0d", flow, elig, exp_elig[flow]);
      end
      if (req.len !== inflight[flow].head_len || req.arrival !== inflight[flow].head_arrival) begin
        $fatal(1, "FAIL: flow %0d head len %0d arrival %h, expected %0d %h", flow, req.len,
               req.arrival, inflight[flow].head_len, inflight[flow].head_arrival);
      end

      // A paced flow leaves at its release cycle, or less than a slot before
      // it when the hold had no room
      if (push_paced[flow] && now_abs <= elig - RELEASE_LEAD - SLOT_CYCLES) begin
        $fatal(1, "FAIL: flow %0d released at %0d, eligible %0d", flow, now_abs, elig);
      end
      if (push_paced[flow] && now_abs < elig - RELEASE_LEAD) begin
        if (!bypassed[flow]) begin
          $fatal(1, "FAIL: flow %0d released at %0d before its release cycle %0d", flow, now_abs,
                 elig - RELEASE_LEAD);
        end
        released_early++;
      end
      bypassed[flow] = 1'b0;
      if (push_paced[flow] && elig - now_abs > max_early) max_early = elig - now_abs;

      // Late only behind other releases
      if (timing_on) begin
        start = push_paced[flow] ? lmax(elig - RELEASE_LEAD, push_time[flow]) : push_time[flow];
        late = now_abs - start;
        if (late > RELEASE_LAT + 2 * longint'(outputs_since(start))) begin
          $fatal(1, "FAIL: flow %0d released %0d cycles after %0d with %0d releases between", flow,
                 late, start, outputs_since(start));
        end
        if (late > RELEASE_LAT) released_late++;
        if (late > max_late) max_late = late;
        if (!push_paced[flow] && (now_abs - push_time[flow]) > PASS_LAT) begin
          $fatal(1, "FAIL: unpaced flow %0d took %0d cycles", flow, now_abs - push_time[flow]);
        end
      end

      state[flow] = F_SCHED;
      out_times.push_back(now_abs);
      if (out_times.size() > 256) void'(out_times.pop_front());
      outputs++;
      checks++;

      // Departure of the head packet, some cycles later
      if (auto_next[flow]) begin
        if (rnd(10) < 7) begin
          schedule(now_abs + 4 + rnd(40), make_ev(FEV_CONTINUE, flow, req.len));
        end else begin
          schedule(now_abs + 4 + rnd(40), make_ev(FEV_IDLE, flow, req.len));
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
    if (rst_n && (ecc_corr || ecc_fatal)) $fatal(1, "FAIL: memory error reported");
    if (long_rst_n && (long_ecc_corr || long_ecc_fatal)) begin
      $fatal(1, "FAIL: long_dut memory error reported");
    end
  end

  // ---------------------------------------------------------------------------
  // Event driver
  // ---------------------------------------------------------------------------
  // One event is offered at a time, the earliest due one first. An IDLE event
  // makes the flow activate again later.
  bit driver_on;

  always @(negedge clk) begin
    if (rst_n && driver_on) begin
      if (fev_valid && fev_ready) begin
        model_push(fev, now_abs);
        if (fev.kind == FEV_IDLE && auto_next[fev.flow]) begin
          schedule(now_abs + 1 + rnd(3000), make_ev(FEV_ACTIVATE, fev.flow, 0));
        end
        fev_valid = 1'b0;
      end
      if (!fev_valid) begin
        int best;
        best = -1;
        foreach (pending[i]) begin
          if (pending[i].due <= now_abs && (best < 0 || pending[i].due < pending[best].due)) begin
            best = i;
          end
        end
        if (best >= 0) begin
          fev       = pending[best].ev;
          fev_valid = 1'b1;
          pending.delete(best);
        end
      end
    end
  end

  task automatic idle(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_quiet(input longint limit);
    longint start;
    start = cycle;
    forever begin
      bit busy;
      busy = fev_valid || (pending.size() != 0);
      for (int unsigned f = 0; f < FLOWS; f++) begin
        if (state[f] == F_WAIT) busy = 1'b1;
      end
      if (!busy) break;
      if (cycle - start > limit) begin
        for (int unsigned f = 0; f < FLOWS; f++) begin
          if (state[f] == F_WAIT) begin
            $display("flow %0d waits, eligible %0d, now %0d", f, exp_elig[f], now_abs);
          end
        end
        $fatal(1, "FAIL: flows still waiting after %0d cycles", limit);
      end
      @(negedge clk);
    end
  endtask

  task automatic cfg_op(input cfg_op_e op, input int unsigned flow, input int unsigned value,
                        output flow_cfg_t rdata);
    int unsigned guard;
    cfg_valid              = 1'b1;
    cfg                    = '0;
    cfg.op                 = op;
    cfg.flow               = FLOW_W'(flow);
    cfg.data.valid         = 1'b1;
    cfg.data.pace_interval = PACE_W'(value);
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
  endtask

  task automatic set_interval(input int unsigned flow, input int unsigned value);
    flow_cfg_t rdata;
    flow_cfg_t expect_rdata;
    cfg_op(CFG_WRITE, flow, value, rdata);
    interval[flow] = value;
    cfg_op(CFG_READ, flow, 0, rdata);
    expect_rdata               = '0;
    expect_rdata.pace_interval = PACE_W'(value);
    if (rdata !== expect_rdata) $fatal(1, "FAIL: flow %0d interval reads %h", flow, rdata);
    checks++;
  endtask

  // ---------------------------------------------------------------------------
  // Random paced and unpaced traffic
  // ---------------------------------------------------------------------------
  task automatic test_random(input longint cycles);
    for (int unsigned f = 0; f < RAND_FLOWS; f++) begin
      int unsigned kind;
      kind = rnd(4);
      if (kind == 0) begin
        set_interval(f, 0);
      end else if (kind == 1) begin
        set_interval(f, 1 + rnd(FX));
      end else begin
        set_interval(f, FX + rnd(4 * FX));
      end
      auto_next[f] = 1'b1;
      schedule(now_abs + rnd(200), make_ev(FEV_ACTIVATE, f, 0));
    end
    idle(cycles);
    for (int unsigned f = 0; f < RAND_FLOWS; f++) begin
      auto_next[f] = 1'b0;
    end
    // Remaining departures go idle
    foreach (pending[i]) begin
      if (pending[i].ev.kind != FEV_IDLE) pending[i].ev.kind = FEV_IDLE;
    end
    wait_quiet(400000);
    for (int unsigned f = 0; f < RAND_FLOWS; f++) begin
      if (state[f] == F_SCHED) begin
        schedule(now_abs, make_ev(FEV_IDLE, f, 64));
      end
    end
    wait_quiet(1000);
  endtask

  // ---------------------------------------------------------------------------
  // Horizon: flows filed 4,094 to 4,096 slots and far ahead, with and
  // without release lag
  // ---------------------------------------------------------------------------
  localparam int unsigned OP_FILE = 2;
  localparam int unsigned OP_PARK = 3;
  localparam int unsigned OP_PASS = 4;
  localparam int unsigned PTR_W = TIME_W - $clog2(SLOT_CYCLES);

  int unsigned filed_seen [FLOWS];
  int unsigned parked_seen[FLOWS];
  int unsigned lag_seen   [FLOWS];
  int          dist_seen  [FLOWS];
  int unsigned filings;

  // Every filing decision is recomputed from the key slot and the pointer
  always @(posedge clk) begin
    if (rst_n && init_done) begin
      int unsigned op;
      int unsigned flow;
      int          distance;
      int unsigned expect_op;
      op   = 32'(dut.u_wheel.op);
      flow = dut.u_wheel.cand.flow;
      if (op == OP_FILE || op == OP_PARK || op == OP_PASS) begin
        distance = int'(signed'(PTR_W'(((dut.u_wheel.cand.eligible - TIME_W'(RELEASE_LEAD))
                                    >> $clog2(SLOT_CYCLES)) - dut.u_wheel.rel_ptr_r)));
        expect_op = (distance <= 0) ? OP_PASS : (distance < WHEEL_SLOTS - 1) ? OP_FILE : OP_PARK;
        if (op != expect_op) begin
          $fatal(1, "FAIL: flow %0d at distance %0d from the pointer: op %0d, expected %0d",
                 flow, distance, op, expect_op);
        end
        filings++;
      end
      if (op == OP_FILE || op == OP_PARK) begin
        if (filed_seen[flow] + parked_seen[flow] == 0) begin
          lag_seen[flow]  = 32'(dut.u_wheel.lead);
          dist_seen[flow] = distance;
        end
      end
      if (op == OP_FILE) filed_seen[flow]++;
      if (op == OP_PARK) parked_seen[flow]++;
    end
  end

  // Flows that the wheel sends on ahead of their release cycle, which it may
  // do only when the hold has no room or its one write is taken
  always @(posedge clk) begin
    if (rst_n && init_done) begin
      longint release_at;
      bit     walk_early;
      bit     pass_early;
      release_at = longint'(signed'(dut.u_wheel.head_rdata.elig - TIME_W'(RELEASE_LEAD) - now));
      walk_early = dut.u_wheel.rel_wait_r && !dut.u_wheel.walk_hold && release_at > 0;
      if (walk_early) begin
        if (dut.u_wheel.hold_room) $fatal(1, "FAIL: walker passed the hold with room");
        bypassed[dut.u_wheel.rel_flow_r] = 1'b1;
        hold_full++;
      end
      release_at = longint'(signed'(dut.u_wheel.cand.eligible - TIME_W'(RELEASE_LEAD) - now));
      pass_early = (32'(dut.u_wheel.op) == OP_PASS) && !dut.u_wheel.pass_hold && release_at > 0;
      if (pass_early) begin
        if (dut.u_wheel.hold_room && !dut.u_wheel.walk_hold) begin
          $fatal(1, "FAIL: flow due later in the slot passed the hold with room");
        end
        bypassed[dut.u_wheel.cand.flow] = 1'b1;
        hold_full++;
      end
      if (dut.u_wheel.walk_hold || dut.u_wheel.pass_hold) hold_writes++;
    end
  end

  // Sends an activation of a FX-byte head that arrives now, at an interval
  // that leaves the next head due at cycle `due`
  task automatic prime(input int unsigned flow, input longint due);
    flow_ev_t ev;
    longint   arrival;
    arrival = now_abs;
    set_interval(flow, int'(due - arrival));
    ev              = make_ev(FEV_ACTIVATE, flow, 0);
    ev.head_len     = LEN_W'(FX);
    ev.head_arrival = TIME_W'(arrival);
    if (rec_valid[flow] && rec_time[flow] / FX >= arrival) begin
      $fatal(1, "FAIL: horizon flow %0d still has a record ahead", flow);
    end
    schedule(now_abs, ev);
    while (state[flow] != F_SCHED) @(negedge clk);
  endtask

  // Continuation, pushed in the first half of the slot `slots` before the
  // slot of the head's release cycle
  task automatic fire_ahead(input int unsigned flow, input int unsigned slots);
    longint fire_at;
    fire_at = (((rec_time[flow] / FX) - RELEASE_LEAD) / SLOT_CYCLES - slots) * SLOT_CYCLES;
    if (now_abs > fire_at + SLOT_CYCLES / 2) $fatal(1, "FAIL: horizon flow %0d primed too late", flow);
    while (now_abs < fire_at) @(negedge clk);
    schedule(now_abs, make_ev(FEV_CONTINUE, flow, FX));
    @(negedge clk);
    while (fev_valid) @(negedge clk);
  endtask

  task automatic test_horizon();
    int unsigned base;
    int unsigned ahead[4];
    longint      target;
    longint      burst_slot;
    base  = 48;
    ahead = '{4094, 4095, 4096, 10000};

    // No lag
    for (int unsigned i = 0; i < 4; i++) begin
      prime(base + i, (now_abs / SLOT_CYCLES + 6 + ahead[i]) * SLOT_CYCLES + RELEASE_LEAD);
      fire_ahead(base + i, ahead[i]);
    end

    // Lag: 48 flows due at the end of one slot hold the pointer back by about
    // six slots, and more of them come out of the walker before that cycle
    // than the hold takes. The lag flows are pushed four slots after that slot
    // starts.
    for (int unsigned f = 0; f < 48; f++) set_interval(f, FX);
    target = now_abs + 600;
    for (int unsigned f = 0; f < 48; f++) begin
      if (rec_valid[f]) target = lmax(target, rec_time[f] / FX + 1);
    end
    target     = (target / SLOT_CYCLES + 1) * SLOT_CYCLES;
    burst_slot = target / SLOT_CYCLES;
    ahead      = '{4091, 4094, 4095, 4096};
    for (int unsigned i = 0; i < 4; i++) begin
      prime(base + 4 + i, (burst_slot + 4 + ahead[i]) * SLOT_CYCLES + RELEASE_LEAD);
    end
    for (int unsigned f = 0; f < 48; f++) begin
      flow_ev_t ev;
      ev              = make_ev(FEV_ACTIVATE, f, 0);
      ev.head_arrival = TIME_W'(target + RELEASE_LEAD + SLOT_CYCLES - 1);
      schedule(now_abs, ev);
    end
    for (int unsigned i = 0; i < 4; i++) fire_ahead(base + 4 + i, ahead[i]);

    wait_quiet(10000 * SLOT_CYCLES + 20000);

    if (filed_seen[base+0] == 0 || parked_seen[base+0] != 0 || dist_seen[base+0] != 4094) begin
      $fatal(1, "FAIL: 4,094 not filed (distance %0d)", dist_seen[base+0]);
    end
    if (parked_seen[base+1] == 0 || dist_seen[base+1] != 4095) $fatal(1, "FAIL: 4,095 not parked");
    if (parked_seen[base+2] == 0 || dist_seen[base+2] != 4096) $fatal(1, "FAIL: 4,096 not parked");
    if (parked_seen[base+3] < 3) $fatal(1, "FAIL: far flow parked %0d times", parked_seen[base+3]);
    if (filed_seen[base+1] == 0 || filed_seen[base+2] == 0 || filed_seen[base+3] == 0) begin
      $fatal(1, "FAIL: parked flow never re-filed");
    end
    if (lag_seen[base+5] < 2) $fatal(1, "FAIL: lag case ran without lag (%0d)", lag_seen[base+5]);
    if (parked_seen[base+5] == 0) $fatal(1, "FAIL: 4,094 with lag not parked");
    $display("horizon: lag %0d slots, far flow parked %0d times, %0d filing decisions",
             lag_seen[base+5], parked_seen[base+3], filings);
    for (int unsigned f = 0; f < FLOWS; f++) begin
      if (state[f] == F_SCHED) schedule(now_abs, make_ev(FEV_IDLE, f, 64));
    end
    wait_quiet(1000);
  endtask

  // ---------------------------------------------------------------------------
  // Back-to-back events of one flow
  // ---------------------------------------------------------------------------
  // Two heads of one paced flow pushed 0 to 3 cycles apart: the second must
  // see the record the first wrote, through the stall and the write forward.
  // The block never does this, but the unit's contract allows it.
  task automatic test_hazard();
    for (int unsigned gap = 0; gap < 4; gap++) begin
      int unsigned flow;
      flow_ev_t    first;
      flow_ev_t    second;
      flow              = FLOWS - 4 + gap;
      hazard_flow[flow] = 1'b1;
      set_interval(flow, 2 * FX);
      first              = make_ev(FEV_ACTIVATE, flow, 0);
      first.head_len     = LEN_W'(100);
      first.head_arrival = TIME_W'(now_abs - 10);
      second             = make_ev(FEV_CONTINUE, flow, 100);
      second.head_arrival = TIME_W'(now_abs - 5);
      schedule(now_abs, first);
      schedule(now_abs + gap, second);
      while (pending.size() != 0 || fev_valid) @(negedge clk);
    end
    for (int unsigned gap = 0; gap < 4; gap++) begin
      while (hazard_expect[FLOWS-4+gap].size() != 0) @(negedge clk);
    end
    $display("hazard: %0d requests after back-to-back events", hazard_checks);
  endtask

  // ---------------------------------------------------------------------------
  // Long idle: a paced flow back after more than 2^31 cycles
  // ---------------------------------------------------------------------------
  task automatic long_cfg_write(input int unsigned flow, input int unsigned value);
    int unsigned guard;
    long_cfg_valid              = 1'b1;
    long_cfg                    = '0;
    long_cfg.op                 = CFG_WRITE;
    long_cfg.flow               = FLOW_W'(flow);
    long_cfg.data.valid         = 1'b1;
    long_cfg.data.pace_interval = PACE_W'(value);
    @(negedge clk);
    long_cfg_valid = 1'b0;
    guard          = 0;
    while (!long_cfg_ack) begin
      @(negedge clk);
      guard++;
      if (guard > 200) $fatal(1, "FAIL: long_dut gave no configuration ack");
    end
    @(negedge clk);
  endtask

  // Ready is stable from the falling edge, so the event is taken at the next
  // rising edge when it is seen high here.
  task automatic long_send(input flow_ev_t ev, output longint pushed);
    long_fev       = ev;
    long_fev_valid = 1'b1;
    while (!long_fev_ready) @(negedge clk);
    @(negedge clk);
    long_fev_valid = 1'b0;
    pushed         = long_now_abs;
  endtask

  function automatic flow_ev_t long_ev(input flow_ev_kind_e kind, input int unsigned flow,
                                       input int unsigned head_len);
    flow_ev_t ev;
    ev              = make_ev(kind, flow, 0);
    ev.head_len     = LEN_W'(head_len);
    ev.head_arrival = TIME_W'(long_now_abs - 3);
    return ev;
  endfunction

  // The request must follow within PASS_LAT cycles, due at its arrival
  task automatic long_pass(input flow_ev_t ev, input string what);
    longint      pushed;
    longint      elig;
    longint      arrival;
    int unsigned waited;
    long_send(ev, pushed);
    waited = 0;
    while (!long_req_valid) begin
      @(negedge clk);
      waited++;
      if (waited > PASS_LAT) begin
        $fatal(1, "FAIL: %s: flow %0d not sent on within %0d cycles (record valid %0b)", what,
               ev.flow, PASS_LAT, long_rec_valid[ev.flow]);
      end
    end
    elig    = unwrap(long_req.eligible, pushed);
    arrival = unwrap(ev.head_arrival, pushed);
    if (long_req.flow != ev.flow || elig != arrival) begin
      $fatal(1, "FAIL: %s: request for flow %0d eligible %0d, expected flow %0d at %0d", what,
             long_req.flow, elig, ev.flow, arrival);
    end
    if (long_req.len !== ev.head_len || long_req.arrival !== ev.head_arrival) begin
      $fatal(1, "FAIL: %s: flow %0d head len %0d arrival %h", what, ev.flow, long_req.len,
             long_req.arrival);
    end
    checks++;
    @(negedge clk);
  endtask

  task automatic test_long_idle();
    int unsigned flow;
    longint      pushed;
    longint      elig;
    flow       = 9;
    long_rst_n = 1'b1;
    while (!long_init_done) @(negedge clk);
    long_cfg_write(flow, 4 * FX);

    // First activation with a 1,500-byte head: no record yet, and the next
    // head is due 6,000 cycles later
    long_pass(long_ev(FEV_ACTIVATE, flow, 1500), "first activation");
    long_send(long_ev(FEV_IDLE, flow, 64), pushed);
    idle(8);
    if (!long_rec_valid[flow] || !serial_lt(long_now + 32'd1000, u_long_mon.shadow[flow].elig)) begin
      $fatal(1, "FAIL: flow %0d has no earliest time ahead after its head", flow);
    end
    elig = unwrap(u_long_mon.shadow[flow].elig, long_now_abs);

    // Skip 3 x 2^30 cycles past it, where an unmarked record reads 2^30 ahead
    long_step = LONG_STEP;
    while (long_now_abs < elig + (longint'(3) << 30)) @(negedge clk);
    long_step = 1;
    @(negedge clk);
    if (long_rec_valid[flow]) begin
      $fatal(1, "FAIL: record of flow %0d not marked stale %0d cycles after its earliest time",
             flow, long_now_abs - elig);
    end
    long_pass(long_ev(FEV_ACTIVATE, flow, 64), "activation after 3 x 2^30 idle cycles");
    $display("long idle: flow %0d back after %0d cycles, %0d stale marks, oldest aged record %0d",
             flow, long_now_abs - elig, long_marks, long_max_age);
  endtask

  // ---------------------------------------------------------------------------
  // Token buckets against a cycle model
  // ---------------------------------------------------------------------------
  longint      lvl_min       [NUM_CLASS];
  longint      lvl_max       [NUM_CLASS];
  longint      lvl_port;
  longint      delta_class   [NUM_CLASS];
  longint      delta_port;
  bit          bucket_check;
  int unsigned seen_over;
  int unsigned seen_under;
  int unsigned seen_port;
  int unsigned seen_empty;
  int unsigned seen_negative;

  function automatic longint bucket_step(input longint level, input int unsigned rate,
                                         input int unsigned burst, input longint delta);
    longint cap;
    if (rate == 0) return 0;
    if (level < -((longint'(1) << 20) * FX) && delta < 0) delta = 0;
    cap = longint'(burst) * FX;
    return lmin(level + rate, cap) + delta * FX;
  endfunction

  function automatic longint refund_amount(input refund_t r);
    if (r.empty) return longint'(r.charged_len) + FRAME_GAP;
    return longint'(r.charged_len) - longint'(r.actual_len);
  endfunction

  // The short and near flags project each maximum level with the pop of this
  // cycle and the captured charges and refunds not yet applied.
  int unsigned seen_short;
  int unsigned seen_short_early;
  int unsigned seen_near;
  int unsigned seen_port_short;

  function automatic bit proj_below(input longint level, input longint pend, input bit enable);
    return enable && (level + pend * FX < 0);
  endfunction

  task automatic check_projection();
    begin
      longint pend_class[NUM_CLASS];
      longint pend_port;
      longint gap;
      gap       = longint'(mtu) + FRAME_GAP;
      pend_port = delta_port;
      if (pop_valid) pend_port -= pop.len + FRAME_GAP;
      for (int unsigned c = 0; c < NUM_CLASS; c++) begin
        bit en;
        en            = class_cfg[c].max_rate != 0;
        pend_class[c] = delta_class[c];
        if (pop_valid && pop.list[7:5] == c) pend_class[c] -= pop.len + FRAME_GAP;
        if (max_short[c] !== proj_below(lvl_max[c], pend_class[c], en)) begin
          $fatal(1, "FAIL: class %0d max short %0b, model level %0d pending %0d", c, max_short[c],
                 lvl_max[c], pend_class[c]);
        end
        if (max_near[c] !== proj_below(lvl_max[c], pend_class[c] - gap, en)) begin
          $fatal(1, "FAIL: class %0d max near %0b, model level %0d pending %0d", c, max_near[c],
                 lvl_max[c], pend_class[c]);
        end
        if (max_short[c]) seen_short++;
        if (max_short[c] && !over_max[c]) seen_short_early++;
        if (max_near[c] && !max_short[c]) seen_near++;
      end
      if (port_short !== proj_below(lvl_port, pend_port, port_cfg.max_rate != 0)) begin
        $fatal(1, "FAIL: port max short %0b, model level %0d pending %0d", port_short, lvl_port,
               pend_port);
      end
      if (port_near !== proj_below(lvl_port, pend_port - gap, port_cfg.max_rate != 0)) begin
        $fatal(1, "FAIL: port max near %0b, model level %0d pending %0d", port_near, lvl_port,
               pend_port);
      end
      if (port_short) seen_port_short++;
    end
  endtask

  // A pop or refund in cycle t shows in the over and under flags of cycle t + 2
  always @(posedge clk) begin
    if (rst_n && bucket_check) begin
      check_projection();
      for (int unsigned c = 0; c < NUM_CLASS; c++) begin
        lvl_min[c] =
            bucket_step(lvl_min[c], class_cfg[c].min_rate, class_cfg[c].min_burst, delta_class[c]);
        lvl_max[c] =
            bucket_step(lvl_max[c], class_cfg[c].max_rate, class_cfg[c].max_burst, delta_class[c]);
      end
      lvl_port = bucket_step(lvl_port, port_cfg.max_rate, port_cfg.max_burst, delta_port);
      for (int unsigned c = 0; c < NUM_CLASS; c++) begin
        delta_class[c] = 0;
        if (refund_valid && refund.cls == c) delta_class[c] += refund_amount(refund);
        if (pop_valid && pop.list[7:5] == c) delta_class[c] -= pop.len + FRAME_GAP;
      end
      delta_port = 0;
      if (refund_valid) delta_port += refund_amount(refund);
      if (pop_valid) delta_port -= pop.len + FRAME_GAP;
    end
  end

  always @(negedge clk) begin
    if (rst_n && bucket_check) begin
      for (int unsigned c = 0; c < NUM_CLASS; c++) begin
        if (over_max[c] !== (class_cfg[c].max_rate != 0 && lvl_max[c] < 0)) begin
          $fatal(1, "FAIL: class %0d over max %0b, model level %0d", c, over_max[c], lvl_max[c]);
        end
        if (under_min[c] !== (class_cfg[c].min_rate != 0 && lvl_min[c] > 0)) begin
          $fatal(1, "FAIL: class %0d under min %0b, model level %0d", c, under_min[c], lvl_min[c]);
        end
        if (over_max[c]) seen_over++;
        if (under_min[c]) seen_under++;
      end
      if (port_over !== (port_cfg.max_rate != 0 && lvl_port < 0)) begin
        $fatal(1, "FAIL: port over max %0b, model level %0d", port_over, lvl_port);
      end
      if (port_over) seen_port++;
      checks++;
    end
  end

  task automatic test_buckets();
    for (int unsigned c = 0; c < NUM_CLASS; c++) begin
      lvl_min[c]     = 0;
      lvl_max[c]     = 0;
      delta_class[c] = 0;
    end
    lvl_port               = 0;
    delta_port             = 0;

    // Rates in bytes per cycle, 8.12; classes 4 to 7 have no buckets
    class_cfg[0].max_rate  = 20'h00800;
    class_cfg[0].max_burst = 3000;
    class_cfg[0].min_rate  = 20'h00400;
    class_cfg[0].min_burst = 2000;
    class_cfg[1].max_rate  = 20'h02000;
    class_cfg[1].max_burst = 20000;
    class_cfg[2].min_rate  = 20'h10000;
    class_cfg[2].min_burst = 500;
    class_cfg[3].max_rate  = 20'h00001;
    class_cfg[3].max_burst = 100;
    port_cfg.max_rate      = 20'h06000;
    port_cfg.max_burst     = 30000;

    // Reset all levels to the model's starting point
    rst_n                  = 1'b0;
    idle(2);
    rst_n = 1'b1;
    bucket_check = 1'b1;
    for (int unsigned i = 0; i < 6000; i++) begin
      pop_valid          = (rnd(10) < 3);
      pop                = '0;
      pop.list           = LIST_W'({3'(rnd(8)), 5'(rnd(32))});
      pop.len            = LEN_W'(64 + rnd(1500));
      refund_valid       = (rnd(10) < 3);
      refund             = '0;
      refund.cls         = CLASS_W'(rnd(8));
      refund.charged_len = LEN_W'(64 + rnd(1500));
      refund.empty       = (rnd(4) == 0);
      refund.actual_len  = refund.empty ? '0 : LEN_W'(64 + rnd(1500));
      if (refund_valid && refund.empty) seen_empty++;
      if (refund_valid && !refund.empty && refund.actual_len > refund.charged_len) seen_negative++;
      @(negedge clk);
    end
    pop_valid    = 1'b0;
    refund_valid = 1'b0;
    idle(2000);
    bucket_check = 1'b0;
    if (seen_over == 0 || seen_under == 0 || seen_port == 0 || seen_empty == 0
        || seen_negative == 0 || seen_short_early == 0 || seen_near == 0
        || seen_port_short == 0) begin
      $fatal(1, "FAIL: bucket cases not covered %0d %0d %0d %0d %0d", seen_over, seen_under,
             seen_port, seen_empty, seen_negative);
    end
    $display("buckets: over %0d under %0d port %0d cycles", seen_over, seen_under, seen_port);
    $display("buckets: short %0d (%0d before the over flag), near %0d, port short %0d cycles",
             seen_short, seen_short_early, seen_near, seen_port_short);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    flow_cfg_t   rdata;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(rnd32());

    now_abs       = NOW_START;
    cycle         = 0;
    checks        = 0;
    outputs       = 0;
    released_late = 0;
    max_late      = 0;
    max_early     = 0;
    released_early = 0;
    hazard_checks  = 0;
    hold_writes   = 0;
    hold_full     = 0;
    filings       = 0;
    seen_rec_later     = 0;
    seen_arrival_later = 0;
    timing_on     = 1'b1;
    bp_enable     = 1'b0;
    driver_on     = 1'b1;
    bucket_check  = 1'b0;
    seen_over     = 0;
    seen_under    = 0;
    seen_port     = 0;
    seen_empty    = 0;
    seen_negative = 0;
    seen_short       = 0;
    seen_short_early = 0;
    seen_near        = 0;
    seen_port_short  = 0;
    rst_n         = 1'b0;
    fev_valid     = 1'b0;
    long_rst_n    = 1'b0;
    long_now_abs  = NOW_START;
    long_step     = 1;
    long_fev      = '0;
    long_cfg      = '0;
    long_fev_valid = 1'b0;
    long_cfg_valid = 1'b0;
    fev           = '0;
    pop_valid     = 1'b0;
    pop           = '0;
    refund_valid  = 1'b0;
    refund        = '0;
    cfg_valid     = 1'b0;
    cfg           = '0;
    class_cfg     = '0;
    port_cfg      = '0;
    mtu           = LEN_W'(1518);
    for (int unsigned f = 0; f < FLOWS; f++) begin
      state[f]       = F_IDLE;
      interval[f]    = 0;
      rec_valid[f]   = 1'b0;
      bypassed[f]    = 1'b0;
      hazard_flow[f] = 1'b0;
      auto_next[f]   = 1'b0;
      filed_seen[f]  = 0;
      parked_seen[f] = 0;
      lag_seen[f]    = 0;
    end

    idle(4);
    rst_n = 1'b1;
    while (!init_done) begin
      if (fev_ready) $fatal(1, "FAIL: event ready during initialization");
      @(negedge clk);
    end
    cfg_op(CFG_FLUSH_SET, 5, 0, rdata);
    cfg_op(CFG_FLUSH_CLR, 5, 0, rdata);

    test_random(60000);
    bp_enable = 1'b1;
    timing_on = 1'b0;
    test_random(10000);
    bp_enable = 1'b0;
    timing_on = 1'b1;
    test_horizon();
    test_hazard();
    test_long_idle();
    driver_on = 1'b0;
    test_buckets();

    // Records of the main instance never age 2^30 cycles, so only the long
    // instance may mark them.
    if (scrub_marks != 0) $fatal(1, "FAIL: the scrubber marked %0d young records", scrub_marks);
    if (long_marks == 0) $fatal(1, "FAIL: the scrubber marked no aged record");
    if (hold_writes == 0 || hold_full == 0 || released_early == 0) begin
      $fatal(1, "FAIL: hold writes %0d, flows sent on early %0d, released early %0d", hold_writes,
             hold_full, released_early);
    end
    $display("hold: %0d writes, %0d flows sent on early with the hold full", hold_writes,
             hold_full);
    if (seen_rec_later == 0 || seen_arrival_later == 0) begin
      $fatal(1, "FAIL: heads due at the record %0d times, at arrival %0d times", seen_rec_later,
             seen_arrival_later);
    end
    $display("eligible times: %0d from the record, %0d from the arrival", seen_rec_later,
             seen_arrival_later);

    if (quick_done !== 1'b1 || quick_errors != 0) begin
      $fatal(1, "FAIL: one-cycle reset case done %b, %0d errors", quick_done, quick_errors);
    end

    $display("tb_pace: %0d checks, %0d releases, %0d later than %0d cycles (max %0d), earliest %0d cycles ahead, %0d cycles",
             checks, outputs, released_late, RELEASE_LAT, max_late, max_early, cycle);
    $display("PASS");
    $finish;
  end

endmodule
