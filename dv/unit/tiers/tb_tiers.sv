// =============================================================================
// tb_tiers.sv : tier list unit testbench with the PIFO
// =============================================================================

module tb_tiers #(
    parameter int unsigned FLOWS           = 1024,
    parameter int unsigned TIERS           = 4,
    parameter int unsigned WATCHDOG_CYCLES = 400000
);

  import agt_pkg::*;
  import agt_pifo_pkg::*;

  localparam int unsigned LISTS = NUM_CLASS * TIERS;
  localparam int unsigned CNT_W = $clog2(LISTS + 1);
  localparam int unsigned AGE_LIMIT = 32'h4000_0000;
  localparam int unsigned SCRUB_WAIT = 8;
  localparam int unsigned AGED_CLASS = 5;
  localparam int unsigned CORR_BIT = 20;
  localparam int unsigned FATAL_BIT_LOW = 9;
  localparam int unsigned FATAL_BIT_HIGH = 44;

  // ---------------------------------------------------------------------------
  // DUT and PIFO
  // ---------------------------------------------------------------------------
  logic                        clk;
  logic                        rst_n;
  logic        [   TIME_W-1:0] now;
  logic                        init_done;
  logic                        app_valid;
  tier_app_t                   app;
  logic                        app_ready;
  logic        [NUM_CLASS-1:0] class_busy;
  logic                        push_valid;
  pifo_entry_t                 push;
  logic                        push_ready;
  logic                        pop_valid;
  pifo_entry_t                 pop;
  logic                        pop_ready;
  logic                        slot_end;
  logic                        deq_valid;
  deq_req_t                    deq;
  logic                        deq_ready;
  logic                        pop_ev_valid;
  pop_ev_t                     pop_ev;
  class_cfg_t  [NUM_CLASS-1:0] class_cfg;
  logic                        ecc_corr;
  logic                        ecc_fatal;
  ecc_inject_t                 ecc_inject;
  logic                        ecc_injected;
  ecc_capt_t                   ecc_capt;
  logic        [NUM_CLASS-1:0] class_paused;
  logic        [    CNT_W-1:0] pifo_count;

  agt_tiers #(
      .FLOWS(FLOWS),
      .TIERS(TIERS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_now         (now),
      .o_init_done   (init_done),
      .i_app_valid   (app_valid),
      .i_app         (app),
      .o_app_ready   (app_ready),
      .o_push_valid  (push_valid),
      .o_push        (push),
      .i_push_ready  (push_ready),
      .i_pop_valid   (pop_valid),
      .i_pop         (pop),
      .o_pop_ready   (pop_ready),
      .i_slot_end    (slot_end),
      .o_deq_valid   (deq_valid),
      .o_deq         (deq),
      .i_deq_ready   (deq_ready),
      .o_pop_ev_valid(pop_ev_valid),
      .o_pop_ev      (pop_ev),
      .i_class_cfg   (class_cfg),
      .o_class_busy  (class_busy),
      .o_ecc_corr    (ecc_corr),
      .o_ecc_fatal   (ecc_fatal),
      .i_ecc_inject  (ecc_inject),
      .o_injected    (ecc_injected),
      .o_ecc_capt    (ecc_capt)
  );

  agt_pifo #(
      .ENTRIES(LISTS)
  ) u_pifo (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_now            (now),
      .i_push_valid     (push_valid),
      .i_push           (push),
      .o_push_ready     (push_ready),
      .o_pop_valid      (pop_valid),
      .o_pop            (pop),
      .i_pop_ready      (pop_ready),
      .o_slot_end       (slot_end),
      .i_class_paused   (class_paused),
      .i_class_over_max ('0),
      .i_class_under_min('0),
      .i_port_over_max  (1'b0),
      .i_class_max_short('0),
      .i_class_max_near ('0),
      .i_port_max_short (1'b0),
      .i_port_max_near  (1'b0),
      .i_budget_ok      (1'b1),
      .i_budget_near    (1'b0),
      .i_class_cfg      (class_cfg),
      .o_count          (pifo_count)
  );

  // ---------------------------------------------------------------------------
  // Model: flows, lists and expected pops
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [VALUE_W-1:0] value;
    logic [LEN_W-1:0] len;
  } queued_flow_t;

  int unsigned         seed;
  int unsigned         errors;
  int unsigned         packets_left   [FLOWS];
  logic         [31:0] list_value     [LISTS];
  queued_flow_t        model_list     [LISTS] [$];
  tier_app_t           app_q          [    $];
  deq_req_t            deq_expect     [    $];
  int unsigned         pops;
  int unsigned         deqs;
  int unsigned         appends;
  int unsigned         app_stalls;
  bit                  check_values;
  logic         [31:0] value_floor;
  bit                  value_floor_on;
  bit                  ecc_cases;
  ecc_capt_t           ecc_log        [    $];

  function automatic void fail(input string what);
    errors++;
    $display("FAIL tb_tiers t=%0t: %s", $time, what);
  endfunction

  function automatic logic [LIST_W-1:0] list_of_flow(input int unsigned flow, input bit one_list);
    logic [CLASS_W-1:0] cls;
    logic [ TIER_W-1:0] tier;
    if (one_list) return '0;
    cls  = CLASS_W'(flow % NUM_CLASS);
    tier = TIER_W'((flow / NUM_CLASS) % TIERS);
    return {cls, tier};
  endfunction

  function automatic int unsigned list_slot(input logic [LIST_W-1:0] list);
    return 32'(list[LIST_W-1-:CLASS_W]) * TIERS + 32'(list[TIER_W-1:0]);
  endfunction

  bit          one_list_mode;
  bit          tie_mode;
  bit          const_mode;
  logic [31:0] const_value;

  // A flow becomes head of line: queue its append
  function automatic void schedule_flow(input int unsigned flow);
    tier_app_t                 entry;
    int unsigned               slot;
    logic        [CLASS_W-1:0] cls;
    entry.list = list_of_flow(flow, one_list_mode);
    slot       = list_slot(entry.list);
    cls        = entry.list[LIST_W-1-:CLASS_W];
    entry.flow = FLOW_W'(flow);
    entry.len  = LEN_W'($urandom_range(64, 9216));
    if (class_cfg[cls].prog == RANK_ARRIVAL) begin
      entry.value = now - 32'($urandom_range(0, 100));
    end else if (const_mode) begin
      entry.value = const_value;
    end else if (tie_mode) begin
      entry.value = 32'h7FFF_FFFF + 32'($urandom_range(0, 2));
    end else begin
      list_value[slot] = list_value[slot] + 32'($urandom_range(0, 400));
      entry.value      = list_value[slot];
    end
    app_q.push_back(entry);
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, append driver and monitors
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned deq_ready_pct;
  int unsigned app_gap_pct;
  int unsigned cycle;

  // Inputs change at the falling edge; transfers are sampled at the rising edge.
  // The append queue moves on the transfer seen at the rising edge, because a
  // one-cycle scrubber hold is already over at the falling edge.
  // With direct_app set, the ECC cases drive the append port themselves.
  bit app_taken;
  bit direct_app;

  always @(negedge clk) begin
    if (rst_n) begin
      if (!direct_app) begin
        if (app_taken) begin
          void'(app_q.pop_front());
          app_taken = 1'b0;
        end
        if (app_valid && !app_ready) app_stalls++;
        app_valid <= (app_q.size() != 0) && ($urandom_range(0, 99) >= app_gap_pct);
        if (app_q.size() != 0) app <= app_q[0];
      end
      deq_ready <= ($urandom_range(0, 99) < deq_ready_pct);
      now       <= now + 32'd1;
    end
  end

  // Class busy expected in the next cycle: a list of the class not empty in
  // the model, or an append of the class offered
  logic        [NUM_CLASS-1:0] busy_expect;
  int unsigned                 busy_checks;
  int unsigned                 busy_cycles;

  // Transfers at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      busy_checks++;
      if (class_busy != busy_expect) begin
        fail($sformatf("class busy %b, expected %b", class_busy, busy_expect));
      end
      if (class_busy != '0) busy_cycles++;
      app_taken = app_valid && app_ready;
      if (app_valid && app_ready) begin
        int unsigned slot;
        slot = list_slot(app.list);
        model_list[slot].push_back('{flow : app.flow, value: app.value, len: app.len});
        appends++;
      end

      if (pop_ev_valid) begin
        int unsigned  slot;
        queued_flow_t head;
        slot = list_slot(pop_ev.list);
        pops++;
        if (model_list[slot].size() == 0) begin
          fail($sformatf("pop of empty list %h", pop_ev.list));
        end else begin
          head = model_list[slot].pop_front();
          if (pop_ev.flow != head.flow || pop_ev.len != head.len) begin
            fail($sformatf(
                 "list %h popped flow %0d len %0d, expected flow %0d len %0d",
                 pop_ev.list,
                 pop_ev.flow,
                 pop_ev.len,
                 head.flow,
                 head.len
                 ));
          end
          if (check_values && pop_ev.value != head.value) begin
            fail($sformatf(
                 "list %h flow %0d value %h, expected %h",
                 pop_ev.list,
                 pop_ev.flow,
                 pop_ev.value,
                 head.value
                 ));
          end
          if (value_floor_on && class_cfg[pop_ev.list[LIST_W-1-:CLASS_W]].prog == RANK_ARRIVAL
              && ((pop_ev.value - value_floor) >> 31 != 0 || (now - pop_ev.value) >> 31 != 0)) begin
            fail($sformatf(
                 "flow %0d arrival value %h outside [%h, %h]",
                 pop_ev.flow,
                 pop_ev.value,
                 value_floor,
                 now
                 ));
          end
          deq_expect.push_back('{flow : head.flow, cls: pop_ev.list[LIST_W-1-:CLASS_W],
                               charged_len: head.len});
        end
      end

      if (deq_valid && deq_ready) begin
        deqs++;
        if (deq_expect.size() == 0) begin
          fail("dequeue without a pop");
        end else if (deq != deq_expect[0]) begin
          fail($sformatf(
               "dequeue %0d/%0d/%0d, expected %0d/%0d/%0d",
               deq.flow,
               deq.cls,
               deq.charged_len,
               deq_expect[0].flow,
               deq_expect[0].cls,
               deq_expect[0].charged_len
               ));
          void'(deq_expect.pop_front());
        end else begin
          void'(deq_expect.pop_front());
          // Continuation: the flow is appended again while it has packets
          packets_left[deq.flow]--;
          if (packets_left[deq.flow] != 0) schedule_flow(deq.flow);
        end
      end

      if (ecc_corr || ecc_fatal) begin
        if (!ecc_cases) fail("ECC error reported");
        if (ecc_capt.corr != ecc_corr || ecc_capt.fatal != ecc_fatal) begin
          fail("ECC capture flags differ from the report ports");
        end
        ecc_log.push_back(ecc_capt);
      end

      busy_expect = '0;
      for (int unsigned slot = 0; slot < LISTS; slot++) begin
        if (model_list[slot].size() != 0) busy_expect[slot/TIERS] = 1'b1;
      end
      if (app_valid) busy_expect[app.list[LIST_W-1-:CLASS_W]] = 1'b1;
    end else begin
      busy_expect = '0;
    end
  end

  // Every list with a PIFO entry holds exactly one, counting the push path
  always @(negedge clk) begin
    if (rst_n && init_done) begin
      int unsigned queued_lists;
      int unsigned entries;
      queued_lists = 0;
      for (int idx = 0; idx < LISTS; idx++) begin
        if (u_dut.ctl_r[idx].queued) queued_lists++;
        if (u_dut.ctl_r[idx].queued != u_dut.ctl_r[idx].head_valid && !u_dut.pop_r) begin
          fail($sformatf(
               "list slot %0d queued %b non-empty %b",
               idx,
               u_dut.ctl_r[idx].queued,
               u_dut.ctl_r[idx].head_valid
               ));
        end
      end
      entries = 32'(pifo_count) + 32'(u_dut.push_valid_r) + 32'($countones(u_dut.u_wait.valid_r)) +
          32'(u_dut.u_queue.ram_count_r) + 32'(u_dut.u_queue.head_valid_r) +
          32'(u_dut.u_queue.read_pending_r) + 32'(u_dut.u_stage.count_r) +
          32'(u_dut.pop_r && !u_dut.repush_r);
      if (entries != queued_lists) begin
        fail($sformatf("%0d PIFO entries and pushes for %0d non-empty lists", entries, queued_lists
             ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Order of choice
  // ---------------------------------------------------------------------------
  // A decision must take the earliest key among the non-empty lists of
  // eligible classes, counting lists that wait outside the PIFO array. A list
  // joins the comparison ENTRY_LAG cycles after it became non-empty. While more
  // than WAIT_LISTS lists wait outside the array and the push register, and for
  // CROWD_WINDOW cycles after, a list passed over is counted and not failed
  // unless it took part in the last push contest. A list passed over while the
  // push of the slot is of a paused class is counted too, because the push is
  // chosen by key alone. The longest run of decisions that pass over a list
  // before it enters the PIFO array is reported. It has no bound beyond four
  // waiting lists, where the compares below are checked instead.
  localparam int unsigned WAIT_LISTS = 4;
  localparam int unsigned ENTRY_LAG = 6;
  localparam int unsigned CROWD_WINDOW = 8;

  logic        [         31:0] order_value         [LISTS] [$];
  int unsigned                 active_since        [LISTS];
  bit                          in_pifo             [LISTS];
  bit                          compared            [LISTS];
  int unsigned                 passed_run          [LISTS];
  int unsigned                 passed_run_max;
  int unsigned                 crowded_until;
  int unsigned                 outside_max;
  int unsigned                 order_checked;
  int unsigned                 order_ties;
  int unsigned                 order_errors;
  int unsigned                 order_exempt;
  int unsigned                 order_behind_paused;
  bit                          check_order;
  logic        [NUM_CLASS-1:0] paused_prev;
  logic        [NUM_CLASS-1:0] paused_last;

  // Full key: the list breaks ties for a tag program
  function automatic pifo_key_t list_key(input int unsigned slot, input logic [31:0] value);
    pifo_key_t key;
    key.rank.prio_inv = ~class_cfg[slot/TIERS].prio;
    key.rank.value    = value;
    key.tie           = '0;
    if (is_tag_prog(class_cfg[slot/TIERS].prog)) begin
      key.tie = {CLASS_W'(slot / TIERS), TIER_W'(slot % TIERS)};
    end
    return key;
  endfunction

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      int unsigned outside;

      // Decision: no listed, eligible list may hold an earlier key
      if (pop_valid && check_order) begin
        int unsigned chosen;
        pifo_key_t   chosen_key;
        bit          push_ineligible;
        chosen = list_slot(pop.list);
        push_ineligible = |((class_paused | paused_last | paused_prev)
                            & (NUM_CLASS'(1) << push.list[LIST_W-1-:CLASS_W]));
        if (order_value[chosen].size() != 0) begin
          chosen_key = list_key(chosen, order_value[chosen][0]);
          order_checked++;
          for (int unsigned slot = 0; slot < LISTS; slot++) begin
            logic [CLASS_W-1:0] cls;
            cls = CLASS_W'(slot / TIERS);
            if (slot == chosen || order_value[slot].size() == 0) continue;
            if (class_paused[cls] || paused_last[cls] || paused_prev[cls]) continue;
            if (cycle - active_since[slot] < ENTRY_LAG) continue;
            if (list_key(slot, order_value[slot][0]).rank == chosen_key.rank
                && chosen_key.tie != '0) begin
              order_ties++;
            end
            if (!key_lt(list_key(slot, order_value[slot][0]), chosen_key)) continue;
            passed_run[slot]++;
            if (passed_run[slot] > passed_run_max) passed_run_max = passed_run[slot];
            if (push_valid && push_ineligible) begin
              order_behind_paused++;
            end else if (cycle < crowded_until && !compared[slot]) begin
              order_exempt++;
            end else begin
              order_errors++;
              fail($sformatf(
                   "list slot %0d chosen with value %h while slot %0d holds %h (%s)",
                   chosen,
                   chosen_key.rank.value,
                   slot,
                   order_value[slot][0],
                   in_pifo[slot] ? "in the PIFO" : "outside the PIFO"
                   ));
            end
          end
        end
      end
      if (slot_end) begin
        paused_prev = paused_last;
        paused_last = class_paused;
      end

      // Lists entering and leaving the PIFO array
      if (push_valid && push_ready) begin
        in_pifo[list_slot(push.list)]    = 1'b1;
        passed_run[list_slot(push.list)] = 0;
      end
      if (pop_valid) begin
        int unsigned chosen;
        chosen             = list_slot(pop.list);
        in_pifo[chosen]    = 1'b0;
        passed_run[chosen] = 0;
        if (order_value[chosen].size() != 0) void'(order_value[chosen].pop_front());
      end
      if (app_valid && app_ready) begin
        int unsigned slot;
        slot = list_slot(app.list);
        if (order_value[slot].size() == 0) active_since[slot] = cycle;
        order_value[slot].push_back(app.value);
      end

      // Lists waiting outside the array and the push register, counted in
      // phase A, when the push register holds the push of this slot
      if (!slot_end) begin
        outside = 0;
        for (int unsigned slot = 0; slot < LISTS; slot++) begin
          if (order_value[slot].size() != 0 && !in_pifo[slot] && !(push_valid && list_slot(
                  push.list
              ) == slot)) begin
            outside++;
          end
        end
        if (outside > outside_max) outside_max = outside;
        if (outside > WAIT_LISTS) crowded_until = cycle + CROWD_WINDOW;
      end
    end
  end

  // Lists in the push contests of the slot ends: the waiting set and the
  // push-back of the popped list. The decision at a slot end is checked
  // against the contest of the slot end before, whose winner it can pop.
  bit contest_lists[LISTS];

  always @(negedge clk) begin
    if (rst_n && init_done && slot_end) begin
      for (int unsigned slot = 0; slot < LISTS; slot++) begin
        compared[slot]      = contest_lists[slot];
        contest_lists[slot] = 1'b0;
      end
      for (int unsigned idx = 0; idx < WAIT_LISTS; idx++) begin
        if (u_dut.u_wait.valid_r[idx]) begin
          contest_lists[list_slot(u_dut.u_wait.entry_r[idx].list)] = 1'b1;
        end
      end
      if (u_dut.repush_valid) contest_lists[list_slot(u_dut.repush.list)] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Compares beyond the four
  // ---------------------------------------------------------------------------
  // A list that becomes non-empty leaves the staging FIFO for the overflow
  // queue or the waiting set within STAGE_SLOTS slots. A list written to the
  // queue with N lists ahead of it reaches the queue head and is compared with
  // the latest of the set, or fills a free place, in one of the next N + 1
  // slots in which the queue head is not held. Slots are counted by their
  // ends. The head may be held only while its key equals that of the latest
  // waiting list, the youngest of that key, and that list has not been chosen
  // since it joined the set from the queue or the staging FIFO.
  localparam int unsigned STAGE_SLOTS = 4;

  int unsigned slot_count;
  int unsigned open_count;
  bit          slot_held;
  int unsigned stage_since     [LISTS];
  int unsigned queue_since     [LISTS];
  int unsigned queue_ahead     [LISTS];
  int unsigned stage_slots_max;
  int unsigned queue_slack_min;
  int unsigned queue_ahead_max;
  int unsigned queue_compares;
  int unsigned queue_holds;
  int unsigned set_written     [LISTS];
  bit          chosen_in_set   [LISTS];

  // Joins of the set and choices, for the hold check. A push-back written in
  // the same cycle as a fill is the younger.
  always @(posedge clk) begin
    if (rst_n && init_done) begin
      if (pop_valid) chosen_in_set[list_slot(pop.list)] = 1'b1;
      if (u_dut.u_wait.displace) set_written[list_slot(u_dut.repush.list)] = 2 * cycle + 1;
      if (u_dut.u_wait.rotate_in || u_dut.u_wait.fill_queue) begin
        set_written[list_slot(u_dut.queue_head.list)]   = 2 * cycle;
        chosen_in_set[list_slot(u_dut.queue_head.list)] = 1'b0;
      end
      if (u_dut.u_wait.fill_stage) begin
        set_written[list_slot(u_dut.stage_head.list)]   = 2 * cycle;
        chosen_in_set[list_slot(u_dut.stage_head.list)] = 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && init_done && u_dut.u_wait.queue_hold) begin
      pifo_key_t   head_key;
      pifo_key_t   latest_key;
      int unsigned latest;
      bit          found;
      head_key = key_of(u_dut.u_wait.queue_head,
                        u_dut.class_tag_r[u_dut.u_wait.queue_head.list[LIST_W-1-:CLASS_W]]);
      found    = 1'b0;
      latest   = 0;
      for (int unsigned idx = 0; idx < WAIT_LISTS; idx++) begin
        pifo_key_t   key;
        int unsigned slot;
        if (!u_dut.u_wait.valid_r[idx]) continue;
        key  = key_of(u_dut.u_wait.entry_r[idx],
                      u_dut.class_tag_r[u_dut.u_wait.entry_r[idx].list[LIST_W-1-:CLASS_W]]);
        slot = list_slot(u_dut.u_wait.entry_r[idx].list);
        if (!found || key_lt(latest_key, key)
            || (key == latest_key && set_written[slot] > set_written[latest])) begin
          latest_key = key;
          latest     = slot;
          found      = 1'b1;
        end
      end
      if (!found || head_key != latest_key || chosen_in_set[latest]) begin
        fail($sformatf("queue head list slot %0d held against list slot %0d%s",
                       list_slot(u_dut.u_wait.queue_head.list), latest,
                       chosen_in_set[latest] ? ", chosen since it joined" : ", another key"));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      int unsigned slot;
      int unsigned waited;

      // Queue head compared or taken
      if (u_dut.u_wait.queue_hold) begin
        slot_held = 1'b1;
        queue_holds++;
      end
      if (u_dut.u_wait.rotate || u_dut.u_wait.fill_queue) begin
        slot   = list_slot(u_dut.queue_head.list);
        waited = open_count - queue_since[slot];
        queue_compares++;
        if (waited > queue_ahead[slot] + 1) begin
          fail($sformatf(
               "list slot %0d compared %0d slots after its queue write with %0d lists ahead",
               slot,
               waited,
               queue_ahead[slot]
               ));
        end else if (queue_ahead[slot] + 1 - waited < queue_slack_min) begin
          queue_slack_min = queue_ahead[slot] + 1 - waited;
        end
      end

      // Staging head to the set or the queue
      if (u_dut.u_wait.fill_stage || (u_dut.queue_wr && !u_dut.rotate_wr)) begin
        slot   = list_slot(u_dut.stage_head.list);
        waited = slot_count - stage_since[slot];
        if (waited > stage_slots_max) stage_slots_max = waited;
        if (waited > STAGE_SLOTS) begin
          fail($sformatf("list slot %0d left the staging FIFO after %0d slots", slot, waited));
        end
      end

      if (u_dut.stage_wr) stage_since[list_slot(app.list)] = slot_count;
      if (u_dut.queue_wr) begin
        slot              = list_slot(u_dut.queue_wr_data.list);
        queue_since[slot] = open_count;
        queue_ahead[slot] = 32'(u_dut.queue_count) - 32'(u_dut.queue_take);
        if (queue_ahead[slot] > queue_ahead_max) queue_ahead_max = queue_ahead[slot];
      end
      if (slot_end) begin
        slot_count++;
        if (!slot_held) open_count++;
        slot_held = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Turns among equal keys
  // ---------------------------------------------------------------------------
  // While turn_check is set, each decision counts for every list of the
  // classes in turn_classes that is not empty in the model and was not chosen.
  // M lists of one key that are alone backlogged take turns, so none may be
  // passed over in more than M - 1 decisions in a row.
  localparam int unsigned TURN_CLASS = 6;
  localparam int unsigned TURN_WINDOW = 400;

  // Decisions for lists of the turn classes are counted on their own too, as
  // turns of the key, for the cases in which lists of other classes are
  // chosen in between.
  bit                          turn_check;
  logic        [NUM_CLASS-1:0] turn_classes;
  int unsigned                 turn_pops       [LISTS];
  int unsigned                 turn_run        [LISTS];
  int unsigned                 turn_run_max;
  int unsigned                 turn_key_pops;
  int unsigned                 turn_key_run    [LISTS];
  int unsigned                 turn_key_run_max;

  always @(posedge clk) begin
    if (rst_n && turn_check && pop_valid) begin
      bit key_turn;
      key_turn = turn_classes[pop.list[LIST_W-1-:CLASS_W]];
      if (key_turn) turn_key_pops++;
      for (int unsigned slot = 0; slot < LISTS; slot++) begin
        if (!turn_classes[slot/TIERS]) continue;
        if (list_slot(pop.list) == slot) begin
          turn_pops[slot]++;
          turn_run[slot]     = 0;
          turn_key_run[slot] = 0;
        end else if (model_list[slot].size() != 0) begin
          turn_run[slot]++;
          if (turn_run[slot] > turn_run_max) turn_run_max = turn_run[slot];
          if (key_turn) begin
            turn_key_run[slot]++;
            if (turn_key_run[slot] > turn_key_run_max) turn_key_run_max = turn_key_run[slot];
          end
        end
      end
    end
  end

  function automatic void turn_clear();
    turn_run_max     = 0;
    turn_key_pops    = 0;
    turn_key_run_max = 0;
    for (int slot = 0; slot < LISTS; slot++) begin
      turn_pops[slot]    = 0;
      turn_run[slot]     = 0;
      turn_key_run[slot] = 0;
    end
  endfunction

  // A scrubber write-back waits for SCRUB_WAIT cycles of appends and then holds
  // o_app_ready low for exactly one cycle
  bit          hold_check;
  bit          held_last;
  int unsigned taken_run;
  int unsigned holds;

  always @(posedge clk) begin
    if (rst_n && hold_check) begin
      if (app_valid && !app_ready) begin
        if (held_last) begin
          fail("append held for more than one cycle");
        end else if (taken_run < SCRUB_WAIT) begin
          fail(
              $sformatf(
              "append held after %0d appends in a row, expected at least %0d", taken_run, SCRUB_WAIT
              ));
        end
        holds++;
        held_last = 1'b1;
        taken_run = 0;
      end else begin
        held_last = 1'b0;
        taken_run = (app_valid && app_ready) ? taken_run + 1 : 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic wait_idle(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((app_q.size() != 0 || deq_expect.size() != 0 || pifo_count != 0 || push_valid
            || appends != pops) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail("traffic did not drain");
    repeat (20) @(posedge clk);
    for (int idx = 0; idx < LISTS; idx++) begin
      if (model_list[idx].size() != 0) fail($sformatf("list slot %0d not empty", idx));
      if (u_dut.ctl_r[idx].head_valid) fail($sformatf("record %0d not empty", idx));
    end
  endtask

  // Count pops in a window of steady traffic
  task automatic measure(input string what, input int unsigned cycles_window);
    int unsigned start;
    start = pops;
    repeat (cycles_window) @(posedge clk);
    $display("tb_tiers: %s: %0d pops in %0d cycles", what, pops - start, cycles_window);
    if (pops - start != cycles_window / 2) begin
      fail($sformatf(
           "%s: %0d pops in %0d cycles, expected one per slot", what, pops - start, cycles_window));
    end
  endtask

  task automatic load(input int unsigned first, input int unsigned count_flows,
                      input int unsigned step, input int unsigned packets_min,
                      input int unsigned packets_max);
    for (int unsigned idx = 0; idx < count_flows; idx++) begin
      int unsigned flow;
      flow               = (first + idx * step) % FLOWS;
      packets_left[flow] = $urandom_range(packets_min, packets_max);
      schedule_flow(flow);
    end
  endtask

  // Classes of one CONSTANT value at the turn priority, and back
  task automatic const_setup(input logic [NUM_CLASS-1:0] classes, input logic [31:0] value);
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      if (classes[cls]) begin
        class_cfg[cls].prio = 3'(TURN_CLASS);
        class_cfg[cls].prog = RANK_CONSTANT;
      end
    end
    const_mode   = 1'b1;
    const_value  = value;
    turn_classes = classes;
    turn_clear();
    repeat (20) @(posedge clk);
  endtask

  task automatic const_restore(input logic [NUM_CLASS-1:0] classes);
    const_mode = 1'b0;
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      if (classes[cls]) begin
        class_cfg[cls].prio = 3'(cls);
        class_cfg[cls].prog = RANK_START_TAG;
      end
    end
  endtask

  // The lists of the given classes, all of priority TURN_CLASS and program
  // CONSTANT with one value, each with four flows of the given packet count,
  // are loaded together and must take turns
  task automatic turn_case(input string what, input logic [NUM_CLASS-1:0] classes,
                           input int unsigned packets);
    int unsigned turn_lists;
    int unsigned pops_min;
    int unsigned pops_max;
    int unsigned flows;

    turn_lists = $countones(classes) * TIERS;
    flows      = 4 * turn_lists;
    const_setup(classes, 32'h0000_1000);
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      if (classes[cls]) load(cls, 4 * TIERS, NUM_CLASS, packets, packets);
    end
    repeat (50 + 2 * flows) @(posedge clk);
    turn_check = 1'b1;
    repeat (TURN_WINDOW) @(posedge clk);
    turn_check = 1'b0;

    for (int idx = 0; idx < 4; idx++) begin
      if (u_dut.u_wait.valid_r[idx]) begin
        $display("tb_tiers: %s: waiting set entry %0d holds list %h", what, idx,
                 u_dut.u_wait.entry_r[idx].list);
      end
    end
    pops_min = '1;
    pops_max = 0;
    for (int slot = 0; slot < LISTS; slot++) begin
      if (!classes[slot/TIERS]) continue;
      if (turn_pops[slot] < pops_min) pops_min = turn_pops[slot];
      if (turn_pops[slot] > pops_max) pops_max = turn_pops[slot];
      if (turn_pops[slot] < TURN_WINDOW / (4 * turn_lists)) begin
        fail($sformatf(
             "%s: list slot %0d popped %0d times in %0d decisions",
             what,
             slot,
             turn_pops[slot],
             TURN_WINDOW / 2
             ));
      end
    end
    $display("tb_tiers: %s: %0d lists popped %0d to %0d times, longest pass-over %0d decisions",
             what, turn_lists, pops_min, pops_max, turn_run_max);
    if (turn_run_max > turn_lists - 1) begin
      fail($sformatf(
           "%s: a list passed over in %0d decisions in a row, %0d lists take turns",
           what,
           turn_run_max,
           turn_lists
           ));
    end

    wait_idle(8 * flows * packets);
    const_restore(classes);
  endtask

  // ---------------------------------------------------------------------------
  // Equal keys between lists of an earlier key
  // ---------------------------------------------------------------------------
  // Eight lists of one CONSTANT value (tiers 0 to 3 of two classes of priority
  // TURN_CLASS) share the slots with list {HIGH_CLASS, 0} at priority 7, whose
  // key is always earlier. The high list takes the slots in one of three
  // periodic patterns:
  //   HIGH_PAUSED   always backlogged, its class paused for one slot in each
  //                 period, as a shaper or a pause frame can do
  //   HIGH_BURSTS   period - 1 one-packet flows appended at the start of each
  //                 period
  //   HIGH_SINGLES  one one-packet flow appended at the start of each period
  // The lists of one key must still take turns in the decisions left to them.
  // After HIGH_SETTLE such decisions per list, every list must be chosen in a
  // window of HIGH_WINDOW decisions per list, and none may be passed over in
  // more than M - 1 of them in a row for M lists.
  typedef enum int {
    HIGH_PAUSED,
    HIGH_BURSTS,
    HIGH_SINGLES
  } high_e;

  localparam int unsigned HIGH_CLASS = 7;
  localparam int unsigned HIGH_FLOWS = 16;
  localparam int unsigned HIGH_SETTLE = 4;
  localparam int unsigned HIGH_WINDOW = 32;
  localparam int unsigned HIGH_KEY_TIERS = 4;
  localparam int unsigned HIGH_KEY_PACKETS = 24;

  // Flow k of tier t in class cls
  function automatic int unsigned tier_flow(input int unsigned cls, input int unsigned tier,
                                            input int unsigned k);
    return cls + NUM_CLASS * (tier + TIERS * k);
  endfunction

  // One slot of the pattern, driven at its end. A pause set at a slot end
  // holds for the next slot.
  task automatic high_slot(input high_e pattern, input int unsigned period,
                           input int unsigned slot);
    int unsigned flows;
    @(negedge clk);
    while (!slot_end) @(negedge clk);
    flows = 0;
    if (pattern == HIGH_PAUSED) begin
      class_paused[HIGH_CLASS] = (slot % period == 0);
    end else if (slot % period == 0) begin
      flows = (pattern == HIGH_BURSTS) ? period - 1 : 1;
    end
    for (int unsigned k = 0; k < FLOWS / (NUM_CLASS * TIERS) && flows != 0; k++) begin
      if (packets_left[tier_flow(HIGH_CLASS, 0, k)] == 0) begin
        packets_left[tier_flow(HIGH_CLASS, 0, k)] = 1;
        schedule_flow(tier_flow(HIGH_CLASS, 0, k));
        flows--;
      end
    end
  endtask

  task automatic high_case(input high_e pattern, input int unsigned period);
    string                      what;
    logic       [NUM_CLASS-1:0] classes;
    int unsigned                key_lists;
    int unsigned                slot;
    int unsigned                slot_limit;
    string                      counts;

    what      = $sformatf("%s, period %0d", pattern.name(), period);
    classes   = NUM_CLASS'(3 << (TURN_CLASS - 1));
    key_lists = 2 * HIGH_KEY_TIERS;
    const_setup(classes, 32'h0000_2000);

    // High list first, when always backlogged
    if (pattern == HIGH_PAUSED) begin
      for (int unsigned k = 0; k < HIGH_FLOWS; k++) begin
        packets_left[tier_flow(HIGH_CLASS, 0, k)] =
            (HIGH_SETTLE + HIGH_WINDOW) * key_lists * period / HIGH_FLOWS + 8;
        schedule_flow(tier_flow(HIGH_CLASS, 0, k));
      end
      repeat (200) @(posedge clk);
    end

    // Lists of one key, four flows each
    for (int unsigned k = 0; k < 4; k++) begin
      for (int unsigned tier = 0; tier < HIGH_KEY_TIERS; tier++) begin
        for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
          if (!classes[cls]) continue;
          packets_left[tier_flow(cls, tier, k)] = HIGH_KEY_PACKETS;
          schedule_flow(tier_flow(cls, tier, k));
        end
      end
    end

    // Settling turns, then the window
    slot       = 0;
    slot_limit = 4 * (HIGH_SETTLE + HIGH_WINDOW) * key_lists * period + 2000;
    turn_check = 1'b1;
    while (turn_key_pops < HIGH_SETTLE * key_lists && slot < slot_limit) begin
      high_slot(pattern, period, slot);
      slot++;
    end
    turn_clear();
    while (turn_key_pops < HIGH_WINDOW * key_lists && slot < slot_limit) begin
      high_slot(pattern, period, slot);
      slot++;
    end
    turn_check   = 1'b0;
    class_paused = '0;
    if (slot >= slot_limit) begin
      fail($sformatf("%s: %0d turns of the key in %0d slots", what, turn_key_pops, slot));
    end

    // Turns of each list in the window, every list still backlogged
    counts = "";
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      if (!classes[cls]) continue;
      for (int unsigned tier = 0; tier < HIGH_KEY_TIERS; tier++) begin
        int unsigned list;
        int unsigned left;
        list = cls * TIERS + tier;
        left = 0;
        for (int unsigned k = 0; k < 4; k++) left += packets_left[tier_flow(cls, tier, k)];
        if (left == 0) fail($sformatf("%s: list slot %0d emptied in the window", what, list));
        counts = {counts, $sformatf(" %0d", turn_pops[list])};
        if (turn_pops[list] == 0) begin
          fail($sformatf("%s: list slot %0d not chosen in %0d turns of its key", what, list,
                         turn_key_pops));
        end
      end
    end
    $display("tb_tiers: %s: %0d lists chosen%s times in %0d turns of the key, longest pass-over %0d turns (%0d decisions)",
             what, key_lists, counts, turn_key_pops, turn_key_run_max, turn_run_max);
    if (turn_key_run_max > key_lists - 1) begin
      fail($sformatf("%s: a list passed over in %0d turns of its key in a row, %0d lists take turns",
                     what, turn_key_run_max, key_lists));
    end

    wait_idle(40 * (HIGH_SETTLE + HIGH_WINDOW) * key_lists * period + 20000);
    const_restore(classes);
  endtask

  // ---------------------------------------------------------------------------
  // ECC injection cases
  // ---------------------------------------------------------------------------
  // The cases use list {0, 0} with class 0 paused, so a list stays put until
  // it is released, and drive the append port directly.
  localparam logic [LIST_W-1:0] ECC_LIST = '0;

  typedef enum int {
    RACE_READ,
    RACE_CHECK,
    RACE_WRITE_BACK,
    RACE_NONE,
    RACE_REFILL
  } race_e;

  function automatic tier_app_t ecc_entry(input int unsigned flow);
    tier_app_t entry;
    entry.list         = ECC_LIST;
    entry.flow         = FLOW_W'(flow);
    entry.len          = LEN_W'($urandom_range(64, 9216));
    list_value[0]      = list_value[0] + 32'($urandom_range(1, 400));
    entry.value        = list_value[0];
    packets_left[flow] = 1;
    return entry;
  endfunction

  // Offered at a falling edge with o_app_ready high, so taken at the next
  // rising edge
  task automatic append_direct(input tier_app_t entry);
    @(negedge clk);
    while (!app_ready) @(negedge clk);
    app_valid = 1'b1;
    app       = entry;
    @(negedge clk);
    app_valid = 1'b0;
  endtask

  // The append writes the node of the list tail with the flips applied
  task automatic append_injected(input tier_app_t entry, input logic [ECC_CODE_MAX_W-1:0] flip);
    @(negedge clk);
    while (!app_ready) @(negedge clk);
    ecc_inject.armed = 1'b1;
    ecc_inject.mem   = MEM_TIER_NODE;
    ecc_inject.flip  = flip;
    app_valid        = 1'b1;
    app              = entry;
    @(posedge clk);
    if (!u_dut.node_wr_valid) fail("injected append wrote no node");
    @(negedge clk);
    app_valid  = 1'b0;
    ecc_inject = '0;
    if (!ecc_injected) fail("injection not applied");
  endtask

  // The append of entry writes the node of flow `node` in the cycle the
  // scrubber reads it (RACE_READ), in its check cycle (RACE_CHECK) or in the
  // cycle after the check (RACE_WRITE_BACK)
  task automatic append_at_scrub(input int unsigned node, input race_e race,
                                 input tier_app_t entry);
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    while (!(u_dut.u_node.scrub_rd && 32'(u_dut.u_node.scrub_addr_r) == node)) begin
      @(negedge clk);
      waited++;
      if (waited > 4 * FLOWS + 4 * LISTS) begin
        fail($sformatf("scrubber did not read node %0d", node));
        return;
      end
    end
    repeat (int'(race)) @(negedge clk);
    if (!app_ready) fail("append port held at the scrubber race");
    app_valid = 1'b1;
    app       = entry;
    @(posedge clk);
    if (!(u_dut.node_wr_valid && 32'(u_dut.node_wr_flow) == node)) begin
      fail($sformatf("race append did not write node %0d", node));
    end
    case (race)
      RACE_READ:  if (!u_dut.u_node.scrub_rd) fail("race append missed the scrubber read");
      RACE_CHECK: if (u_dut.u_node.scrub_state_r != 2'd1) fail("race append missed the check");
      default:    if (u_dut.u_node.scrub_state_r != 2'd2) fail("race append missed the write-back");
    endcase
    @(negedge clk);
    app_valid = 1'b0;
  endtask

  task automatic release_ecc_list();
    class_paused = '0;
    wait_idle(4000);
    class_paused = 8'b0000_0001;
  endtask

  // One case on the node of flow `node`, placed half a pass ahead of the
  // scrubber. The node is written in error by an append behind its flow.
  // With a race, the list is rebuilt as x, y, node and flow c is appended
  // behind node at the scrubber visit, and when x leaves the refill reads the
  // node, so the pop of c checks the new link. RACE_NONE leaves the word to the
  // scrubber. RACE_REFILL injects with the append of c, so that the refill
  // reads the word in error. Every report must name the node.
  task automatic ecc_case(input string what, input bit fatal, input race_e race,
                          input int unsigned reports);
    int unsigned                      node;
    int unsigned                      flow_b;
    int unsigned                      flow_x;
    int unsigned                      flow_y;
    int unsigned                      flow_c;
    logic        [ECC_CODE_MAX_W-1:0] flip;
    logic        [    ECC_SYND_W-1:0] syndrome;
    int unsigned                      waited;

    node   = (32'(u_dut.u_node.scrub_addr_r) + FLOWS / 2) % FLOWS;
    flow_b = (node + 1) % FLOWS;
    flow_x = (node + 2) % FLOWS;
    flow_y = (node + 3) % FLOWS;
    flow_c = (node + 4) % FLOWS;
    if (fatal) begin
      flip     = (ECC_CODE_MAX_W'(1) << FATAL_BIT_LOW) | (ECC_CODE_MAX_W'(1) << FATAL_BIT_HIGH);
      syndrome = ECC_SYND_W'(FATAL_BIT_LOW ^ FATAL_BIT_HIGH);
    end else begin
      flip     = ECC_CODE_MAX_W'(1) << CORR_BIT;
      syndrome = ECC_SYND_W'(CORR_BIT);
    end
    if (ecc_log.size() != 0) fail($sformatf("%s: reports before the case", what));
    ecc_log.delete();

    if (race == RACE_REFILL) begin
      append_direct(ecc_entry(flow_x));
      append_direct(ecc_entry(flow_y));
      append_direct(ecc_entry(node));
      append_injected(ecc_entry(flow_c), flip);
      release_ecc_list();
      if (ecc_log.size() != 1) fail($sformatf("%s: no report from the refill", what));
    end else begin
      append_direct(ecc_entry(node));
      append_injected(ecc_entry(flow_b), flip);
      release_ecc_list();
      if (ecc_log.size() != 0) fail($sformatf("%s: report before the scrubber visit", what));
    end

    if (race inside {RACE_READ, RACE_CHECK, RACE_WRITE_BACK}) begin
      append_direct(ecc_entry(flow_x));
      append_direct(ecc_entry(flow_y));
      append_direct(ecc_entry(node));
      append_at_scrub(node, race, ecc_entry(flow_c));
      release_ecc_list();
    end

    if (race == RACE_NONE) begin
      waited = 0;
      while (ecc_log.size() == 0 && waited < 4 * FLOWS + 4 * LISTS) begin
        @(posedge clk);
        waited++;
      end
      // An uncorrectable word is not written back, so it is replaced here
      if (fatal) begin
        append_direct(ecc_entry(node));
        append_direct(ecc_entry(flow_b));
        release_ecc_list();
      end
    end

    // A further scrubber pass finds the word clean
    repeat (4 * FLOWS + 4 * LISTS) @(posedge clk);

    $display("tb_tiers: %s: node %0d reported %0d times, expected %0d", what, node, ecc_log.size(),
             reports);
    if (ecc_log.size() != reports) begin
      fail($sformatf("%s: %0d reports, expected %0d", what, ecc_log.size(), reports));
    end
    foreach (ecc_log[idx]) begin
      if (32'(ecc_log[idx].addr) != node || ecc_log[idx].fatal != fatal
          || ecc_log[idx].syndrome != syndrome) begin
        fail($sformatf(
             "%s: report fatal %b address %0d syndrome %0d, expected fatal %b address %0d syndrome %0d",
             what,
             ecc_log[idx].fatal,
             ecc_log[idx].addr,
             ecc_log[idx].syndrome,
             fatal,
             node,
             syndrome
             ));
      end
    end
    ecc_log.delete();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_tiers: seed %0d", seed);
    errors              = 0;
    pops                = 0;
    deqs                = 0;
    appends             = 0;
    app_stalls          = 0;
    cycle               = 0;
    check_values        = 1'b1;
    value_floor         = '0;
    value_floor_on      = 1'b0;
    app_taken           = 1'b0;
    direct_app          = 1'b0;
    ecc_cases           = 1'b0;
    ecc_inject          = '0;
    busy_checks         = 0;
    busy_cycles         = 0;
    hold_check          = 1'b0;
    held_last           = 1'b0;
    taken_run           = 0;
    holds               = 0;
    one_list_mode       = 1'b0;
    tie_mode            = 1'b0;
    const_mode          = 1'b0;
    const_value         = '0;
    turn_check          = 1'b0;
    turn_classes        = '0;
    slot_count          = 0;
    open_count          = 0;
    slot_held           = 1'b0;
    queue_holds         = 0;
    stage_slots_max     = 0;
    queue_slack_min     = '1;
    queue_ahead_max     = 0;
    queue_compares      = 0;
    check_order         = 1'b1;
    crowded_until       = 0;
    outside_max         = 0;
    order_checked       = 0;
    order_ties          = 0;
    order_errors        = 0;
    order_exempt        = 0;
    order_behind_paused = 0;
    passed_run_max      = 0;
    paused_prev         = '0;
    paused_last         = '0;
    rst_n               = 1'b0;
    now                 = 32'hFFFF_0000;
    app_valid           = 1'b0;
    app                 = '0;
    deq_ready           = 1'b1;
    class_paused        = '0;
    deq_ready_pct       = 100;
    app_gap_pct         = 0;
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      class_cfg[cls]      = '0;
      class_cfg[cls].prio = 3'(cls);
      class_cfg[cls].prog = RANK_START_TAG;
    end
    for (int idx = 0; idx < LISTS; idx++) list_value[idx] = 32'hFFFF_F000 + 32'(idx);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);

    // One list at peak: every slot serves it
    one_list_mode = 1'b1;
    load(0, 32, 1, 30, 40);
    repeat (100) @(posedge clk);
    measure("one list", 400);
    wait_idle(20000);

    // Two lists in one class
    one_list_mode = 1'b0;
    load(0, 16, LISTS, 20, 30);
    load(NUM_CLASS, 16, LISTS, 20, 30);
    repeat (100) @(posedge clk);
    measure("two lists", 400);
    wait_idle(20000);

    // Every list at peak, appends every cycle
    load(0, FLOWS, 1, 1, 6);
    repeat (200) @(posedge clk);
    measure("all lists", 1000);
    wait_idle(60000);

    // Back-pressure on dequeues, gaps in appends, paused classes
    deq_ready_pct = 60;
    app_gap_pct   = 30;
    load($urandom_range(0, FLOWS - 1), FLOWS / 2, 1, 1, 5);
    for (int step = 0; step < 40; step++) begin
      class_paused = 8'($urandom) & 8'($urandom);
      repeat ($urandom_range(50, 400)) @(posedge clk);
    end
    class_paused = '0;
    wait_idle(80000);

    // Values of three kinds only: equal tags leave in list order through the
    // push contest and the PIFO, equal CONSTANT values in turn
    tie_mode          = 1'b1;
    class_cfg[1].prog = RANK_FINISH_TAG;
    class_cfg[6].prog = RANK_CONSTANT;
    repeat (20) @(posedge clk);
    load(0, FLOWS, 1, 1, 6);
    wait_idle(60000);
    deq_ready_pct = 70;
    load($urandom_range(0, FLOWS - 1), FLOWS / 4, 3, 2, 4);
    wait_idle(60000);
    deq_ready_pct     = 100;
    tie_mode          = 1'b0;
    class_cfg[1].prog = RANK_START_TAG;
    class_cfg[6].prog = RANK_START_TAG;

    $display("tb_tiers: order of choice: %0d decisions, %0d errors, at most %0d lists outside",
             order_checked, order_errors, outside_max);
    $display("tb_tiers: passed over: %0d while crowded, %0d behind a paused push, longest run %0d",
             order_exempt, order_behind_paused, passed_run_max);
    $display("tb_tiers: %0d decisions with an equal tag in another list", order_ties);
    if (order_checked == 0) fail("no decision checked for order");
    if (order_ties == 0) fail("no decision between equal tags");
    check_order       = 1'b0;

    // Arrival values of a blocked class are clamped on the way
    deq_ready_pct     = 100;
    app_gap_pct       = 0;
    class_cfg[2].prog = RANK_ARRIVAL;
    class_paused      = 8'b0000_0100;
    repeat (20) @(posedge clk);
    load(2, 64, NUM_CLASS, 3, 6);
    repeat (4000) @(posedge clk);
    check_values = 1'b0;
    // Three jumps of more than the age limit: a value left unclamped would
    // then read as lying in the near future
    for (int jump = 0; jump < 3; jump++) begin
      @(negedge clk);
      now = now + AGE_LIMIT + 32'd5000;
      @(negedge clk);
      value_floor = now - AGE_LIMIT;
      repeat (4 * FLOWS + 4 * LISTS) @(posedge clk);
    end
    for (int idx = 0; idx < LISTS; idx++) begin
      if (idx / TIERS == 2) begin
        if (u_dut.ctl_r[idx].next1_valid
            && (u_dut.u_next1_value.data_r[idx] - value_floor) >> 31 != 0) begin
          fail($sformatf(
               "record %0d next value %h not clamped", idx, u_dut.u_next1_value.data_r[idx]));
        end
        if (u_dut.ctl_r[idx].next2_valid
            && (u_dut.u_next2_value.data_r[idx] - value_floor) >> 31 != 0) begin
          fail($sformatf(
               "record %0d second next value %h not clamped", idx, u_dut.u_next2_value.data_r[idx]
               ));
        end
      end
    end
    value_floor_on = 1'b1;
    class_paused   = '0;
    wait_idle(40000);
    value_floor_on             = 1'b0;

    // Aged arrival values appended in every cycle to a paused class: every
    // node written needs a clamp write-back while appends hold the port
    class_cfg[AGED_CLASS].prog = RANK_ARRIVAL;
    class_paused               = 8'(1 << AGED_CLASS);
    repeat (20) @(posedge clk);
    for (int unsigned flow = 0; flow < FLOWS; flow ++) begin
      tier_app_t entry;
      entry.list         = {CLASS_W'(AGED_CLASS), TIER_W'(flow % TIERS)};
      entry.flow         = FLOW_W'(flow);
      entry.len          = LEN_W'($urandom_range(64, 9216));
      entry.value        = now - AGE_LIMIT - 32'($urandom_range(1000, 2000));
      packets_left[flow] = 1;
      app_q.push_back(entry);
    end
    value_floor = now - AGE_LIMIT;
    hold_check  = 1'b1;
    while (app_q.size() != 0) @(posedge clk);
    hold_check = 1'b0;
    if (holds == 0) fail("no scrubber hold during appends in every cycle");
    $display("tb_tiers: aged appends: %0d holds in %0d appends", holds, FLOWS);

    // One scrubber pass, then a jump past the age limit: a node missed by the
    // write-back would then read as lying in the future
    repeat (4 * FLOWS + 4 * LISTS) @(posedge clk);
    @(negedge clk);
    now = now + AGE_LIMIT + 32'd5000;
    @(negedge clk);
    value_floor    = now - AGE_LIMIT;
    value_floor_on = 1'b1;
    class_paused   = '0;
    wait_idle(40000);
    value_floor_on = 1'b0;

    // A word that an append replaces in the scrubber read or check cycle is
    // not reported. A word left alone, or read by the refill, is.
    check_values   = 1'b1;
    class_paused   = 8'b0000_0001;
    direct_app     = 1'b1;
    ecc_cases      = 1'b1;
    @(negedge clk);
    app_valid = 1'b0;
    ecc_case("corrected, append in the scrubber read cycle", 1'b0, RACE_READ, 0);
    ecc_case("uncorrectable, append in the scrubber read cycle", 1'b1, RACE_READ, 0);
    ecc_case("corrected, append in the scrubber check cycle", 1'b0, RACE_CHECK, 0);
    ecc_case("uncorrectable, append in the scrubber check cycle", 1'b1, RACE_CHECK, 0);
    ecc_case("corrected, append in the write-back cycle", 1'b0, RACE_WRITE_BACK, 1);
    ecc_case("corrected, no append", 1'b0, RACE_NONE, 1);
    ecc_case("uncorrectable, no append", 1'b1, RACE_NONE, 1);
    ecc_case("corrected, read by the refill", 1'b0, RACE_REFILL, 2);
    ecc_cases    = 1'b0;
    direct_app   = 1'b0;
    class_paused = '0;

    // The lists of one CONSTANT value, each with four backlogged flows, are
    // activated together. With one class at four tiers, three of them wait in
    // the set while the first is pushed back in every slot. With two classes
    // of one priority, or at 32 tiers, the others pass through the queue and
    // join the set on the equal key.
    turn_case("equal CONSTANT values, one class", NUM_CLASS'(1 << TURN_CLASS), 40);
    turn_case("equal CONSTANT values, two classes", NUM_CLASS'(3 << TURN_CLASS), 20);

    // Lists of one key between lists of an earlier key, in periods of two to
    // nine slots
    for (int unsigned period = 2; period <= 9; period++) begin
      high_case(HIGH_PAUSED, period);
      high_case(HIGH_BURSTS, period);
      high_case(HIGH_SINGLES, period);
    end

    $display("tb_tiers: beyond the four: %0d queue compares, at most %0d lists ahead, %0d cycles held",
             queue_compares, queue_ahead_max, queue_holds);
    $display("tb_tiers: beyond the four: at least %0d slots to spare, at most %0d in staging",
             queue_slack_min, stage_slots_max);
    if (queue_compares == 0) fail("no compare of the queue head");

    $display("tb_tiers: %0d appends, %0d pops, %0d dequeues, %0d append stall cycles", appends,
             pops, deqs, app_stalls);
    $display("tb_tiers: class busy checked in %0d cycles, %0d of them with a busy class",
             busy_checks, busy_cycles);
    if (busy_cycles == 0 || busy_cycles == busy_checks) fail("class busy never changed");
    if (errors != 0) begin
      $display("FAIL tb_tiers: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_tiers seed %0d", seed);
    $finish;
  end

  initial begin
    int unsigned cycles;
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $display("FAIL tb_tiers: watchdog after %0d cycles", cycles);
        $fatal(1);
      end
    end
  end

endmodule
