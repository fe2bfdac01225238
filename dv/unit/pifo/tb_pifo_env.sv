// =============================================================================
// tb_pifo_env.sv : PIFO stimulus, sorted-list model and checks
// =============================================================================

module tb_pifo_env
  import agt_pkg::*;
#(
    parameter int unsigned ENTRIES = 256
) (
    input  logic        i_clk,
    input  int unsigned i_seed,
    output logic        o_done,
    output int unsigned o_errors
);

  localparam int unsigned CNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned AGE_LIMIT = 32'h4000_0000;
  localparam int unsigned RUN = (ENTRIES < 128) ? 128 : ENTRIES;

  // Tag window: kept from V - 2^30 to V + 2^29 - 1
  localparam logic [31:0] WINDOW_AHEAD = 32'h2000_0000;
  localparam logic [31:0] WINDOW_BEHIND = 32'h4000_0000;
  localparam logic [31:0] HALF_RANGE = 32'h8000_0000;
  localparam logic [31:0] KEEP_BEHIND = 32'hC000_0000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                        rst_n;
  logic        [   TIME_W-1:0] now;
  logic                        push_valid;
  pifo_entry_t                 push;
  logic                        push_ready;
  logic                        pop_valid;
  pifo_entry_t                 pop;
  logic                        pop_ready;
  logic                        slot_end;
  logic        [NUM_CLASS-1:0] class_paused;
  logic        [NUM_CLASS-1:0] class_over_max;
  logic        [NUM_CLASS-1:0] class_under_min;
  logic                        port_over_max;
  logic        [NUM_CLASS-1:0] class_max_short;
  logic        [NUM_CLASS-1:0] class_max_near;
  logic                        port_max_short;
  logic                        port_max_near;
  logic                        budget_ok;
  logic                        budget_near;
  class_cfg_t  [NUM_CLASS-1:0] class_cfg;
  logic        [    CNT_W-1:0] count;

  logic [NUM_CLASS-1:0][VALUE_W-1:0] vtime;

  agt_pifo #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .i_clk            (i_clk),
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
      .i_class_over_max (class_over_max),
      .i_class_under_min(class_under_min),
      .i_port_over_max  (port_over_max),
      .i_class_max_short(class_max_short),
      .i_class_max_near (class_max_near),
      .i_port_max_short (port_max_short),
      .i_port_max_near  (port_max_near),
      .i_budget_ok      (budget_ok),
      .i_budget_near    (budget_near),
      .i_class_cfg      (class_cfg),
      .i_vtime          (vtime),
      .o_count          (count)
  );

  // ---------------------------------------------------------------------------
  // Slot inputs as the DUT samples them
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NUM_CLASS-1:0] paused;
    logic [NUM_CLASS-1:0] over_max;
    logic [NUM_CLASS-1:0] under_min;
    logic                 pop_ready;
    logic                 budget_ok;
    logic                 port_over;
    logic [NUM_CLASS-1:0] max_short;
    logic [NUM_CLASS-1:0] max_near;
    logic                 port_short;
    logic                 port_near;
    logic                 budget_near;
    logic [NUM_CLASS-1:0] held;
    logic                 port_held;
    logic [TIME_W-1:0]    now;
    logic [NUM_CLASS-1:0][31:0] vtime;
  } slot_in_t;

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  pifo_entry_t                 model_q       [$];
  logic        [NUM_CLASS-1:0] model_time;
  logic        [NUM_CLASS-1:0] model_tag;
  slot_in_t                    cur_in;
  int unsigned                 errors;
  bit                          verbose;
  int unsigned                 slots;
  int unsigned                 pops;
  int unsigned                 bypasses;
  int unsigned                 raises;
  int unsigned                 clamps;
  int unsigned                 full_refusals;
  int unsigned                 windows_ahead;
  int unsigned                 windows_behind;

  function automatic logic [CLASS_W-1:0] cls_of(input pifo_entry_t entry);
    return entry.list[LIST_W-1-:CLASS_W];
  endfunction

  // a - b negative as a signed 32-bit number
  function automatic bit serial_before(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] diff;
    diff = a - b;
    return diff[31];
  endfunction

  // Tag of a tag program as the window takes it against V
  function automatic logic [31:0] window_value(input logic [31:0] value, input logic [31:0] vt,
                                               output bit ahead, output bit behind);
    logic [31:0] lead;
    lead   = value - vt;
    ahead  = (lead >= WINDOW_AHEAD) && (lead < HALF_RANGE);
    behind = (lead >= HALF_RANGE) && (lead < KEEP_BEHIND);
    if (ahead) return vt + WINDOW_AHEAD - 32'd1;
    if (behind) return vt - WINDOW_BEHIND;
    return value;
  endfunction

  // List id as the last part of the key, for tag programs only
  function automatic logic [LIST_W-1:0] tie_of(input pifo_entry_t entry);
    return model_tag[cls_of(entry)] ? entry.list : '0;
  endfunction

  // Strict key order: priority, then serial value, then tie
  function automatic bit key_before(input pifo_entry_t a, input pifo_entry_t b);
    if (a.rank.prio_inv < b.rank.prio_inv) return 1'b1;
    if (a.rank.prio_inv > b.rank.prio_inv) return 1'b0;
    if (a.rank.value != b.rank.value) return serial_before(a.rank.value, b.rank.value);
    return tie_of(a) < tie_of(b);
  endfunction

  function automatic bit eligible(input pifo_entry_t entry, input slot_in_t in);
    return !in.paused[cls_of(entry)] && !in.over_max[cls_of(entry)]
           && !in.max_short[cls_of(entry)] && !in.held[cls_of(entry)];
  endfunction

  function automatic bit wants_min(input pifo_entry_t entry, input slot_in_t in);
    return eligible(entry, in) && in.under_min[cls_of(entry)];
  endfunction

  // Position after every entry whose key is at or ahead of the key
  function automatic int insert_pos(input pifo_entry_t key);
    foreach (model_q[idx]) begin
      if (key_before(key, model_q[idx])) return idx;
    end
    return model_q.size();
  endfunction

  function automatic void fail(input string what);
    errors++;
    $display("FAIL tb_pifo[%0d] t=%0t: %s", ENTRIES, $time, what);
  endfunction

  // One replace slot
  function automatic void model_slot(input bit push_v, input pifo_entry_t push_key,
                                     input slot_in_t in, output bit exp_pop_v,
                                     output pifo_entry_t exp_pop, output bit exp_taken);
    logic        [31:0] threshold;
    pifo_entry_t        key;
    pifo_entry_t        merged    [$];
    int                 ins;
    int                 pick;
    bit                 pop_ok;
    bit                 ahead;
    bit                 behind;

    exp_pop_v = 1'b0;
    exp_pop   = '0;
    exp_taken = 1'b0;
    threshold = in.now - AGE_LIMIT;

    // Age clamp of the array and of the push key
    foreach (model_q[idx]) begin
      if (model_time[cls_of(
              model_q[idx]
          )] && !serial_before(
              threshold, model_q[idx].rank.value
          )) begin
        if (model_q[idx].rank.value != threshold) clamps++;
        model_q[idx].rank.value = threshold;
      end
    end
    key = push_key;
    if (push_v && model_time[cls_of(key)] && !serial_before(threshold, key.rank.value)) begin
      key.rank.value = threshold;
    end
    ahead  = 1'b0;
    behind = 1'b0;
    if (model_tag[cls_of(key)]) begin
      key.rank.value = window_value(key.rank.value, in.vtime[cls_of(key)], ahead, behind);
    end

    // Selection over the array with the push key merged in
    merged = model_q;
    ins    = insert_pos(key);
    if (push_v) merged.insert(ins, key);
    pick = -1;
    foreach (merged[idx]) begin
      if (pick < 0 && wants_min(merged[idx], in)) pick = idx;
    end
    if (pick < 0) begin
      foreach (merged[idx]) begin
        if (pick < 0 && eligible(merged[idx], in)) pick = idx;
      end
    end
    pop_ok = in.pop_ready && in.budget_ok && !in.port_over && !in.port_short && !in.port_held;

    if (pop_ok && pick >= 0 && push_v && pick == ins) begin
      // Bypass
      exp_pop_v = 1'b1;
      exp_pop   = key;
      exp_taken = 1'b1;
      bypasses++;
    end else if (pop_ok && pick >= 0) begin
      int          at;
      pifo_entry_t popped;
      at        = (push_v && pick > ins) ? pick - 1 : pick;
      popped    = model_q[at];
      exp_pop_v = 1'b1;
      exp_pop   = popped;
      for (int idx = 0; idx < at; idx++) begin
        if (model_q[idx].rank.prio_inv == popped.rank.prio_inv && !model_tag[cls_of(model_q[idx])]) begin
          if (model_q[idx].rank.value != popped.rank.value) raises++;
          model_q[idx].rank.value = popped.rank.value;
        end
      end
      model_q.delete(at);
      if (push_v) begin
        exp_taken = 1'b1;
        if (ins <= at && key.rank.prio_inv == popped.rank.prio_inv && !model_tag[cls_of(key)]) begin
          key.rank.value = popped.rank.value;
          model_q.insert(at, key);
        end else begin
          model_q.insert(insert_pos(key), key);
        end
      end
    end else if (push_v) begin
      if (model_q.size() < ENTRIES) begin
        exp_taken = 1'b1;
        model_q.insert(ins, key);
      end else begin
        full_refusals++;
      end
    end
    if (push_v && exp_taken && ahead) windows_ahead++;
    if (push_v && exp_taken && behind) windows_behind++;
  endfunction

  // ---------------------------------------------------------------------------
  // Array check against the model
  // ---------------------------------------------------------------------------
  task automatic check_array();
    bit [MAX_LISTS-1:0] seen;
    if (32'(count) != model_q.size()) begin
      fail($sformatf("count %0d, model %0d", count, model_q.size()));
    end
    seen = '0;
    for (int idx = 0; idx < ENTRIES; idx++) begin
      if (idx < model_q.size()) begin
        if (!u_dut.valid_r[idx] || u_dut.entry_r[idx] != model_q[idx]) begin
          fail($sformatf(
               "entry %0d is %0d:%h:%h, model %h:%h:%h",
               idx,
               u_dut.valid_r[idx],
               u_dut.entry_r[idx].list,
               u_dut.entry_r[idx].rank,
               model_q[idx].list,
               model_q[idx].rank.prio_inv,
               model_q[idx].rank.value
               ));
          return;
        end
        if (idx > 0 && key_before(model_q[idx], model_q[idx-1])) begin
          fail($sformatf("model unsorted at %0d", idx));
        end
        if (seen[model_q[idx].list]) fail($sformatf("list %h twice", model_q[idx].list));
        seen[model_q[idx].list] = 1'b1;
      end else if (u_dut.valid_r[idx]) begin
        fail($sformatf("entry %0d valid past the end", idx));
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------
  logic        [31:0] tag_base   [NUM_CLASS];
  logic        [31:0] const_val  [NUM_CLASS];
  int unsigned        tag_step;
  int unsigned        tag_span;
  bit                 push_hold;
  bit                 last_pop_v;
  pifo_entry_t        last_pop;
  bit                 slot_pop_v;
  pifo_entry_t        slot_pop;
  bit                 slot_taken;

  // Virtual time for the next slot, and the V each list entered with
  logic [NUM_CLASS-1:0][31:0] vtime_next;
  logic [31:0]                entered_vtime[MAX_LISTS];
  bit                         lag_traffic;
  bit                         vtime_follow;

  function automatic bit is_time(input rank_prog_e prog);
    return prog == RANK_ARRIVAL || prog == RANK_PACING;
  endfunction

  function automatic bit list_busy(input logic [LIST_W-1:0] list);
    foreach (model_q[idx]) begin
      if (model_q[idx].list == list) return 1'b1;
    end
    return push_hold && push.list == list;
  endfunction

  // Largest forward step of V that keeps it below V_e + 2^29 for every
  // held list of the class, V_e being the V that the list entered with
  function automatic logic [31:0] vtime_room(input logic [CLASS_W-1:0] cls);
    logic [31:0] room;
    logic [31:0] left;
    room = WINDOW_BEHIND;
    foreach (model_q[idx]) begin
      if (cls_of(model_q[idx]) == cls && model_tag[cls]) begin
        left = entered_vtime[model_q[idx].list] + WINDOW_AHEAD - 32'd1 - vtime_next[cls];
        if (left >= WINDOW_AHEAD) fail($sformatf("tb: V of class %0d past a held list", cls));
        if (left < room) room = left;
      end
    end
    return room;
  endfunction

  function automatic logic [31:0] vtime_step(input logic [CLASS_W-1:0] cls,
                                             input logic [31:0] wanted);
    logic [31:0] room;
    room = vtime_room(cls);
    return (wanted < room) ? wanted : room;
  endfunction

  // Value for a new head of a list of the class
  function automatic logic [31:0] new_value(input logic [CLASS_W-1:0] cls);
    case (class_cfg[cls].prog)
      RANK_ARRIVAL, RANK_PACING: return now - 32'($urandom_range(0, 6000));
      RANK_CONSTANT:             return const_val[cls];
      default: begin
        // A list can lag V without limit while it waits outside the PIFO,
        // and a tag is less than 2^29 ahead of V when ranked. Tags further
        // ahead do not occur but are taken as well.
        if (lag_traffic) begin
          case ($urandom_range(0, 7))
            0, 1: return vtime_next[cls] - WINDOW_BEHIND - 32'($urandom_range(1, 32'h4000_0000));
            2: return vtime_next[cls] + WINDOW_AHEAD + 32'($urandom_range(0, 32'h5FFF_FFFF));
            default:
            return vtime_next[cls] - WINDOW_BEHIND + 32'($urandom_range(0, 32'h5FFF_FFFF));
          endcase
        end
        tag_base[cls] = tag_base[cls] + 32'($urandom_range(0, tag_step));
        return tag_base[cls] + 32'($urandom_range(0, tag_span));
      end
    endcase
  endfunction

  function automatic pifo_entry_t make_key(input logic [LIST_W-1:0] list, input logic [31:0] value);
    pifo_entry_t key;
    key.list          = list;
    key.rank.prio_inv = 3'd7 - class_cfg[list[LIST_W-1-:CLASS_W]].prio;
    key.rank.value    = value;
    return key;
  endfunction

  // Class table: classes that share a priority share a program
  task automatic random_config(input bit wrap);
    rank_prog_e prog_of_prio[8];
    logic [31:0] base_of_prio[8];
    for (int prio = 0; prio < 8; prio++) begin
      prog_of_prio[prio] = rank_prog_e'($urandom_range(0, 4));
      base_of_prio[prio] = wrap ? 32'hFFFF_F000 - 32'($urandom_range(0, 4096)) : $urandom;
    end
    // Values of one priority stay within a window so that serial order holds
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      class_cfg[cls]      = '0;
      class_cfg[cls].prio = 3'($urandom_range(0, 7));
      if ($urandom_range(0, 2) == 0) class_cfg[cls].prio = 3'd4;
      class_cfg[cls].prog = prog_of_prio[class_cfg[cls].prio];
      tag_base[cls]       = base_of_prio[class_cfg[cls].prio];
      const_val[cls]      = base_of_prio[class_cfg[cls].prio] + 32'($urandom_range(0, 5000));
    end
  endtask

  function automatic slot_in_t quiet_in();
    slot_in_t in;
    in           = '0;
    in.pop_ready = 1'b1;
    in.budget_ok = 1'b1;
    in.now       = now + 32'd2;
    return in;
  endfunction

  // Flags drift slowly so that runs of the same state occur
  function automatic slot_in_t random_in(input int unsigned pop_pct);
    slot_in_t in;
    in = cur_in;
    if ($urandom_range(0, 7) == 0) in.paused = 8'($urandom) & 8'($urandom);
    if ($urandom_range(0, 7) == 0) in.over_max = 8'($urandom) & 8'($urandom);
    if ($urandom_range(0, 5) == 0) in.under_min = 8'($urandom) & 8'($urandom);
    in.pop_ready = ($urandom_range(0, 99) < pop_pct);
    in.budget_ok = ($urandom_range(0, 15) != 0);
    in.port_over = ($urandom_range(0, 15) == 0);
    if ($urandom_range(0, 7) == 0) in.max_short = 8'($urandom) & 8'($urandom) & 8'($urandom);
    if ($urandom_range(0, 3) == 0) in.max_near = 8'($urandom);
    in.port_short = ($urandom_range(0, 31) == 0);
    in.port_near  = ($urandom_range(0, 3) == 0);
    in.budget_near = ($urandom_range(0, 3) == 0);
    in.now        = now + 32'd2;
    return in;
  endfunction

  // ---------------------------------------------------------------------------
  // One slot: push in phase A, check in phase B, array check after
  // ---------------------------------------------------------------------------
  task automatic run_slot(input bit want_push, input pifo_entry_t new_push,
                          input slot_in_t next_in);
    bit          push_v;
    pifo_entry_t push_key;

    // Phase A. V is sampled in phase B only, so it is noise here.
    if (!push_hold) begin
      push_valid = want_push;
      push       = new_push;
    end
    for (int cls = 0; cls < NUM_CLASS; cls++) vtime[cls] = $urandom;
    push_v   = push_valid;
    push_key = push;
    if (slot_end !== 1'b0) fail("slot end in phase A");
    @(negedge i_clk);
    if (slot_end !== 1'b1) fail("no slot end in phase B");

    // Phase B
    if (verbose) begin
      $display("[%0d] slot %0d push %0d %h:%h:%h in %p", ENTRIES, slots, push_v, push_key.list,
               push_key.rank.prio_inv, push_key.rank.value, cur_in);
      foreach (model_q[idx])
      $display(
          "   m%0d %h:%h:%h",
          idx,
          model_q[idx].list,
          model_q[idx].rank.prio_inv,
          model_q[idx].rank.value
      );
    end
    model_slot(push_v, push_key, cur_in, slot_pop_v, slot_pop, slot_taken);
    if (verbose)
      $display(
          "   pop %0d %h:%h:%h taken %0d",
          slot_pop_v,
          slot_pop.list,
          slot_pop.rank.prio_inv,
          slot_pop.rank.value,
          slot_taken
      );
    slots++;
    if (pop_valid !== slot_pop_v) begin
      fail($sformatf("pop_valid %b, model %b", pop_valid, slot_pop_v));
    end else if (slot_pop_v && pop !== slot_pop) begin
      fail($sformatf(
           "popped %h:%h:%h, model %h:%h:%h",
           pop.list,
           pop.rank.prio_inv,
           pop.rank.value,
           slot_pop.list,
           slot_pop.rank.prio_inv,
           slot_pop.rank.value
           ));
    end
    if (push_ready !== slot_taken) begin
      fail($sformatf("push_ready %b, model %b", push_ready, slot_taken));
    end
    if (slot_pop_v) pops++;
    if (slot_taken && !(slot_pop_v && slot_pop.list == push_key.list)) begin
      entered_vtime[push_key.list] = cur_in.vtime[cls_of(push_key)];
    end
    push_hold       = push_v && !slot_taken;
    last_pop_v      = slot_pop_v;
    last_pop        = slot_pop;

    class_paused    = next_in.paused;
    class_over_max  = next_in.over_max;
    class_under_min = next_in.under_min;
    pop_ready       = next_in.pop_ready;
    budget_ok       = next_in.budget_ok;
    port_over_max   = next_in.port_over;
    class_max_short = next_in.max_short;
    class_max_near  = next_in.max_near;
    port_max_short  = next_in.port_short;
    port_max_near   = next_in.port_near;
    budget_near     = next_in.budget_near;
    now             = next_in.now;

    // V follows the tags of its class as they are popped, never backwards
    if (vtime_follow && slot_pop_v && model_tag[cls_of(slot_pop)]
        && serial_before(vtime_next[cls_of(slot_pop)], slot_pop.rank.value)) begin
      vtime_next[cls_of(slot_pop)] = vtime_next[cls_of(slot_pop)]
          + vtime_step(cls_of(slot_pop), slot_pop.rank.value - vtime_next[cls_of(slot_pop)]);
    end
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      if (slots > 1 && serial_before(vtime_next[cls], cur_in.vtime[cls])) begin
        fail("tb: V moved backwards");
      end
    end
    next_in.vtime   = vtime_next;
    vtime           = next_in.vtime;
    // The flags are sampled with this slot's pop, whose charge they lack
    next_in.held      = '0;
    next_in.port_held = slot_pop_v && (next_in.port_near || next_in.budget_near);
    if (slot_pop_v) next_in.held[cls_of(slot_pop)] = next_in.max_near[cls_of(slot_pop)];
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      model_time[cls] = is_time(class_cfg[cls].prog);
      model_tag[cls]  = class_cfg[cls].prog inside {RANK_START_TAG, RANK_FINISH_TAG};
    end
    cur_in = next_in;
    @(negedge i_clk);

    // Next phase A
    if (!push_hold) push_valid = 1'b0;
    check_array();
  endtask

  // Random push: a re-push of the list just popped, or a new list
  task automatic random_push(input int unsigned push_pct, input int unsigned repush_pct,
                             output bit want, output pifo_entry_t key);
    logic [LIST_W-1:0] list;
    want = 1'b0;
    key  = '0;
    if (last_pop_v && $urandom_range(0, 99) < repush_pct) begin
      want = 1'b1;
      key  = make_key(last_pop.list, new_value(cls_of(last_pop)));
      return;
    end
    if ($urandom_range(0, 99) >= push_pct) return;
    for (int tries = 0; tries < 8; tries++) begin
      list = LIST_W'($urandom);
      if (!list_busy(list)) begin
        want = 1'b1;
        key  = make_key(list, new_value(list[LIST_W-1-:CLASS_W]));
        return;
      end
    end
  endtask

  task automatic random_slots(input int unsigned count_slots, input int unsigned push_pct,
                              input int unsigned repush_pct, input int unsigned pop_pct);
    bit          want;
    pifo_entry_t key;
    for (int unsigned slot = 0; slot < count_slots; slot++) begin
      random_push(push_pct, repush_pct, want, key);
      run_slot(want, key, random_in(pop_pct));
    end
  endtask

  // Pop everything with every class eligible
  task automatic drain();
    int unsigned guard;
    guard = 0;
    while ((model_q.size() != 0 || push_hold) && guard < 4 * ENTRIES + 8) begin
      run_slot(1'b0, '0, quiet_in());
      guard++;
    end
    run_slot(1'b0, '0, quiet_in());
    if (model_q.size() != 0) fail("drain did not empty the array");
  endtask

  // Fill with new lists while pops are off
  task automatic fill(input int unsigned target);
    slot_in_t    in;
    bit          want;
    pifo_entry_t key;
    in           = quiet_in();
    in.pop_ready = 1'b0;
    run_slot(1'b0, '0, in);
    while (model_q.size() < target) begin
      in.now = now + 32'd2;
      random_push(100, 0, want, key);
      run_slot(want, key, in);
    end
  endtask

  // Move V of every class forward to its goal over idle slots, at most 2^30
  // a slot, with no list held
  task automatic seek_vtime(input logic [NUM_CLASS-1:0][31:0] goal);
    bit moved;
    if (model_q.size() != 0 || push_hold) fail("tb: V moved with lists held");
    do begin
      moved = 1'b0;
      for (int cls = 0; cls < NUM_CLASS; cls++) begin
        if (vtime_next[cls] != goal[cls]) begin
          vtime_next[cls] = vtime_next[cls] + ((goal[cls] - vtime_next[cls] > WINDOW_BEHIND) ?
                                               WINDOW_BEHIND : goal[cls] - vtime_next[cls]);
          moved = 1'b1;
        end
      end
      run_slot(1'b0, '0, quiet_in());
    end while (moved);
  endtask

  task automatic seek_all(input logic [31:0] value);
    logic [NUM_CLASS-1:0][31:0] goal;
    for (int cls = 0; cls < NUM_CLASS; cls++) goal[cls] = value;
    seek_vtime(goal);
  endtask

  // V of every class just behind the tags it will push
  task automatic seek_tags();
    logic [NUM_CLASS-1:0][31:0] goal;
    for (int cls = 0; cls < NUM_CLASS; cls++) goal[cls] = tag_base[cls];
    seek_vtime(goal);
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // A list re-pushed every slot is popped every slot. Inputs given to a slot
  // take effect in the slot after it.
  task automatic case_bypass();
    slot_in_t                 in;
    logic        [LIST_W-1:0] list;
    logic        [      31:0] value;
    int unsigned              served;
    drain();
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      class_cfg[cls].prio = 3'd3;
      class_cfg[cls].prog = RANK_START_TAG;
      tag_base[cls]       = 32'h1000_0000;
    end
    seek_tags();
    fill((ENTRIES > 4) ? ENTRIES - 2 : ENTRIES - 1);
    list = 8'h00;
    while (list_busy(list)) list++;
    value = 32'h0FFF_0000;
    in    = quiet_in();
    run_slot(1'b0, '0, in);
    run_slot(1'b1, make_key(list, value), in);
    served = 0;
    for (int slot = 0; slot < 40; slot++) begin
      if (!(last_pop_v && last_pop.list == list)) break;
      served++;
      value  = value + 32'd7;
      in.now = now + 32'd2;
      run_slot(1'b1, make_key(list, value), in);
    end
    if (served != 40 || !(last_pop_v && last_pop.list == list)) begin
      fail($sformatf("bypass served the list in %0d of 41 slots", served));
    end

    // Other classes paused: the list still goes every slot
    in.paused = ~(8'(1) << list[LIST_W-1-:CLASS_W]);
    for (int slot = 0; slot < 20 && last_pop_v && last_pop.list == list; slot++) begin
      value  = value + 32'd7;
      in.now = now + 32'd2;
      run_slot(1'b1, make_key(list, value), in);
      if (!(last_pop_v && last_pop.list == list)) fail("bypass missed a slot");
    end
    drain();
  endtask

  // H re-pushed in the slot after its pop must not bypass the under-minimum M
  task automatic case_min_rate();
    slot_in_t              in;
    logic     [LIST_W-1:0] high;
    logic     [LIST_W-1:0] mid;
    drain();
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      class_cfg[cls].prio = 3'd1;
      class_cfg[cls].prog = RANK_START_TAG;
    end
    class_cfg[0].prio = 3'd7;
    class_cfg[3].prio = 3'd2;
    seek_all(32'd0);
    high              = {3'd0, 5'd1};
    mid               = {3'd3, 5'd2};
    in                = quiet_in();
    in.pop_ready      = 1'b0;
    run_slot(1'b0, '0, in);
    run_slot(1'b1, make_key(mid, 32'd500), in);
    in.pop_ready = 1'b1;
    run_slot(1'b1, make_key(high, 32'd100), in);
    in.under_min = 8'b0000_1000;
    run_slot(1'b0, '0, in);
    if (!(last_pop_v && last_pop.list == high))
      fail("H was not served while M is not under minimum");
    run_slot(1'b1, make_key(high, 32'd101), in);
    if (!(last_pop_v && last_pop.list == mid)) fail("H bypassed the under-minimum M");
    run_slot(1'b0, '0, in);
    if (!(last_pop_v && last_pop.list == high)) fail("H not served after M");
    run_slot(1'b1, make_key(high, 32'd102), in);
    if (!(last_pop_v && last_pop.list == high)) fail("H not bypassed once M is gone");
    drain();
  endtask

  // Push, pop and raise in one slot with a blocked entry of the same priority
  task automatic case_raise_push();
    slot_in_t in;
    drain();
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      class_cfg[cls].prio = 3'd0;
      class_cfg[cls].prog = RANK_START_TAG;
    end
    for (int cls = 1; cls <= 3; cls++) begin
      class_cfg[cls].prio = 3'd4;
      class_cfg[cls].prog = RANK_ARRIVAL;
    end
    in           = quiet_in();
    in.now       = 32'd10000;
    in.pop_ready = 1'b0;
    run_slot(1'b0, '0, in);
    run_slot(1'b1, make_key(8'h20, 32'd100), in);
    in.over_max  = 8'b0000_0010;
    in.pop_ready = 1'b1;
    run_slot(1'b1, make_key(8'h40, 32'd300), in);
    run_slot(1'b1, make_key(8'h21, 32'd200), in);
    if (!(last_pop_v && last_pop.list == 8'h40 && last_pop.rank.value == 32'd300)) begin
      fail("Y was not popped");
    end
    if (model_q.size() != 2 || u_dut.entry_r[0] != make_key(
            8'h20, 32'd300
        ) || u_dut.entry_r[1] != make_key(
            8'h21, 32'd300
        ) || count != 2) begin
      fail("raise with push: array is not [X(300), Z(300)]");
    end

    // Same case with the push landing behind the popped entry
    in.over_max = 8'b0000_0110;
    run_slot(1'b1, make_key(8'h60, 32'd400), in);
    in.over_max = 8'b0000_0010;
    run_slot(1'b1, make_key(8'h41, 32'd500), in);
    run_slot(1'b0, '0, in);
    drain();
  endtask

  // Equal tags leave in list order, equal CONSTANT values in entry order
  task automatic case_tie_order();
    slot_in_t                 in;
    logic        [TIER_W-1:0] tag_tiers [4];
    logic        [TIER_W-1:0] const_tiers [3];
    logic        [TIER_W-1:0] sorted_tiers [4];
    logic        [LIST_W-1:0] list;
    drain();
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      class_cfg[cls].prio = 3'd0;
      class_cfg[cls].prog = RANK_ARRIVAL;
    end
    class_cfg[2].prio = 3'd5;
    class_cfg[2].prog = RANK_FINISH_TAG;
    class_cfg[4].prio = 3'd3;
    class_cfg[4].prog = RANK_CONSTANT;
    tag_tiers    = '{5'd7, 5'd3, 5'd0, 5'd5};
    sorted_tiers = '{5'd0, 5'd3, 5'd5, 5'd7};
    const_tiers  = '{5'd5, 5'd1, 5'd3};

    // Pushes in reverse of list order, with one tag
    seek_all(32'hFFFF_FF00);
    in           = quiet_in();
    in.pop_ready = 1'b0;
    run_slot(1'b0, '0, in);
    foreach (tag_tiers[idx]) begin
      in.now = now + 32'd2;
      run_slot(1'b1, make_key({3'd2, tag_tiers[idx]}, 32'hFFFF_FFF0), in);
    end
    in.pop_ready = 1'b1;
    in.now       = now + 32'd2;
    run_slot(1'b0, '0, in);
    foreach (sorted_tiers[idx]) begin
      in.now = now + 32'd2;
      run_slot(1'b0, '0, in);
      if (!(last_pop_v && last_pop.list == {3'd2, sorted_tiers[idx]})) begin
        fail($sformatf("equal tags: pop %0d is list %h, expected %h", idx, last_pop.list,
                       {3'd2, sorted_tiers[idx]}));
      end
    end

    // A list re-pushed with an equal tag goes ahead of a higher list
    in.pop_ready = 1'b0;
    in.now       = now + 32'd2;
    run_slot(1'b1, make_key({3'd2, 5'd6}, 32'd40), in);
    in.now = now + 32'd2;
    run_slot(1'b1, make_key({3'd2, 5'd2}, 32'd40), in);
    in.pop_ready = 1'b1;
    in.now       = now + 32'd2;
    run_slot(1'b0, '0, in);
    in.now = now + 32'd2;
    run_slot(1'b0, '0, in);
    if (!(last_pop_v && last_pop.list == {3'd2, 5'd2})) fail("equal tags: tier 2 not first");
    in.now = now + 32'd2;
    run_slot(1'b1, make_key({3'd2, 5'd2}, 32'd40), in);
    if (!(last_pop_v && last_pop.list == {3'd2, 5'd2})) fail("equal tags: re-pushed tier 2 not first");
    drain();

    // Equal CONSTANT values take turns, each re-pushed list behind the others
    in           = quiet_in();
    in.pop_ready = 1'b0;
    run_slot(1'b0, '0, in);
    foreach (const_tiers[idx]) begin
      in.now = now + 32'd2;
      run_slot(1'b1, make_key({3'd4, const_tiers[idx]}, 32'd77), in);
    end
    in.pop_ready = 1'b1;
    in.now       = now + 32'd2;
    run_slot(1'b0, '0, in);
    for (int turn = 0; turn < 9; turn++) begin
      in.now = now + 32'd2;
      list   = last_pop.list;
      if (turn == 0) begin
        run_slot(1'b0, '0, in);
      end else begin
        run_slot(1'b1, make_key(list, 32'd77), in);
      end
      if (!(last_pop_v && last_pop.list == {3'd4, const_tiers[turn%3]})) begin
        fail($sformatf("equal constants: turn %0d is list %h, expected %h", turn, last_pop.list,
                       {3'd4, const_tiers[turn%3]}));
      end
    end
    drain();
  endtask

  // A paused class at the head, then nothing eligible
  task automatic case_paused_head();
    slot_in_t    in;
    pifo_entry_t head;
    drain();
    random_config(1'b0);
    seek_tags();
    fill(ENTRIES / 2 + 1);
    head      = model_q[0];
    in        = quiet_in();
    in.paused = 8'(1) << cls_of(head);
    run_slot(1'b0, '0, in);
    run_slot(1'b0, '0, in);
    if (last_pop_v && cls_of(last_pop) == cls_of(head)) fail("paused class popped");
    if (model_q[0] != head && cls_of(model_q[0]) != cls_of(head)) fail("paused head moved");
    in.paused = 8'hFF;
    for (int slot = 0; slot < 4; slot++) begin
      run_slot(1'b0, '0, in);
      if (slot > 0 && last_pop_v) fail("pop with no eligible entry");
    end
    in.paused   = 8'h00;
    in.over_max = 8'hFF;
    for (int slot = 0; slot < 3; slot++) begin
      run_slot(1'b0, '0, in);
      if (slot > 0 && last_pop_v) fail("pop with every class over maximum");
    end
    drain();
  endtask

  // Every slot with an eligible entry pops
  task automatic case_rate();
    slot_in_t    in;
    int unsigned taken;
    drain();
    random_config(1'b0);
    seek_tags();
    fill(ENTRIES);
    in    = quiet_in();
    taken = 0;
    run_slot(1'b0, '0, in);
    for (int slot = 0; slot < 2 * ENTRIES; slot++) begin
      bit          want;
      pifo_entry_t key;
      random_push(50, 80, want, key);
      in.now = now + 32'd2;
      run_slot(want, key, in);
      if (last_pop_v) taken++;
    end
    if (taken != 2 * ENTRIES) begin
      fail($sformatf("%0d pops in %0d slots with eligible entries", taken, 2 * ENTRIES));
    end
    $display("tb_pifo[%0d]: %0d pops in %0d slots, one per two cycles", ENTRIES, taken,
             2 * ENTRIES);
    drain();
  endtask

  // A class within one packet of its maximum is not popped in the slot after
  // its pop, since that pop's charge is not yet in the flags; other classes
  // are. The port hold stops every pop for that slot.
  task automatic case_charge_hold();
    slot_in_t                 in;
    logic        [LIST_W-1:0] near_list;
    logic        [LIST_W-1:0] free_list;
    int unsigned              near_pops;
    int unsigned              free_pops;
    bit                       prev_near;
    drain();
    random_config(1'b0);
    seek_tags();
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      class_cfg[cls].prio = 3'd3;
      class_cfg[cls].prog = RANK_CONSTANT;
      const_val[cls]      = 32'd1000;
    end
    near_list   = {3'd1, 5'd0};
    free_list   = {3'd2, 5'd0};
    in           = quiet_in();
    in.max_near  = 8'h02;
    in.pop_ready = 1'b0;
    run_slot(1'b0, '0, in);
    run_slot(1'b1, make_key(near_list, 32'd10), in);
    in.pop_ready = 1'b1;
    run_slot(1'b1, make_key(free_list, 32'd20), in);
    near_pops = 0;
    free_pops = 0;
    prev_near = 1'b0;
    for (int slot = 0; slot < 40; slot++) begin
      in.now = now + 32'd2;
      if (last_pop_v) begin
        run_slot(1'b1, make_key(last_pop.list, last_pop.rank.value + 32'd1), in);
      end else begin
        run_slot(1'b0, '0, in);
      end
      if (last_pop_v && last_pop.list == near_list) begin
        if (prev_near) fail("class within one packet of its maximum popped in two slots running");
        near_pops++;
      end
      if (last_pop_v && last_pop.list == free_list) free_pops++;
      if (!last_pop_v) fail("no pop with an eligible class");
      prev_near = last_pop_v && last_pop.list == near_list;
    end
    if (near_pops == 0 || free_pops == 0) fail("charge hold case not exercised");
    // Port within one packet: at most one pop in two slots
    in.max_near  = '0;
    in.port_near = 1'b1;
    prev_near    = 1'b0;
    for (int slot = 0; slot < 20; slot++) begin
      in.now = now + 32'd2;
      if (last_pop_v) begin
        run_slot(1'b1, make_key(last_pop.list, last_pop.rank.value + 32'd1), in);
      end else begin
        run_slot(1'b0, '0, in);
      end
      if (last_pop_v && prev_near) fail("port within one packet of its maximum popped in two slots running");
      prev_near = last_pop_v;
    end
    // Budget within one packet: the same
    in.port_near   = 1'b0;
    in.budget_near = 1'b1;
    prev_near      = 1'b0;
    for (int slot = 0; slot < 20; slot++) begin
      in.now = now + 32'd2;
      if (last_pop_v) begin
        run_slot(1'b1, make_key(last_pop.list, last_pop.rank.value + 32'd1), in);
      end else begin
        run_slot(1'b0, '0, in);
      end
      if (last_pop_v && prev_near) fail("budget within one packet popped in two slots running");
      prev_near = last_pop_v;
    end
    $display("tb_pifo[%0d]: charge hold, %0d pops of the held class, %0d of the other", ENTRIES,
             near_pops, free_pops);
    drain();
  endtask

  // Time values past the age limit are clamped, tags are not
  task automatic case_aging();
    slot_in_t                 in;
    int unsigned              before_clamps;
    logic        [LIST_W-1:0] stale_list;
    drain();
    random_config(1'b0);
    seek_tags();
    class_cfg[2].prog = RANK_ARRIVAL;
    class_cfg[5].prog = RANK_PACING;
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      if (class_cfg[cls].prio == class_cfg[2].prio) class_cfg[cls].prog = RANK_ARRIVAL;
      if (class_cfg[cls].prio == class_cfg[5].prio) class_cfg[cls].prog = RANK_PACING;
    end
    run_slot(1'b0, '0, quiet_in());
    fill((ENTRIES > 64) ? ENTRIES - 16 : ENTRIES - 1);
    stale_list = {3'd2, 5'd0};
    while (list_busy(stale_list) && stale_list != {3'd2, 5'd31}) stale_list++;
    if (list_busy(stale_list)) stale_list = {3'd5, 5'd0};
    while (list_busy(stale_list) && stale_list != {3'd5, 5'd31}) stale_list++;
    before_clamps = clamps;
    in            = quiet_in();
    in.pop_ready  = 1'b0;
    in.now        = now + AGE_LIMIT + 32'd3000;
    run_slot(1'b0, '0, in);
    in.now = now + 32'd2;
    if (list_busy(stale_list)) fail("no free list of a time class");
    run_slot(1'b1, make_key(stale_list, now - AGE_LIMIT - 32'd100), in);
    in.now = now + 32'd2;
    run_slot(1'b0, '0, in);
    $display("tb_pifo[%0d]: %0d entries clamped", ENTRIES, clamps - before_clamps);
    random_slots(200, 50, 50, 80);
    drain();
  endtask

  // Value the DUT holds for a list
  function automatic bit held_value(input logic [LIST_W-1:0] list, output logic [31:0] value);
    value = '0;
    for (int idx = 0; idx < ENTRIES; idx++) begin
      if (u_dut.valid_r[idx] && u_dut.entry_r[idx].list == list) begin
        value = u_dut.entry_r[idx].rank.value;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Tags at every edge of the window, into the array and by bypass, with V
  // of another tag class apart and a CONSTANT value left as it is
  task automatic case_window_edges();
    slot_in_t                       in;
    logic     [         31:0]       base;
    logic     [         31:0]       value;
    logic     [NUM_CLASS-1:0][31:0] goal;
    logic     [         31:0]       lead     [6];
    logic     [         31:0]       taken    [6];
    int                             pop_order[6];
    drain();
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      class_cfg[cls].prio = 3'd0;
      class_cfg[cls].prog = RANK_ARRIVAL;
    end
    class_cfg[3].prio = 3'd6;
    class_cfg[3].prog = RANK_FINISH_TAG;
    class_cfg[1].prio = 3'd5;
    class_cfg[1].prog = RANK_START_TAG;
    class_cfg[5].prio = 3'd2;
    class_cfg[5].prog = RANK_CONSTANT;
    lead      = '{32'h1FFF_FFFF, 32'h2000_0000, 32'h7FFF_FFFF, 32'h8000_0000, 32'hBFFF_FFFF,
                  32'hC000_0000};
    taken     = '{32'h1FFF_FFFF, 32'h1FFF_FFFF, 32'h1FFF_FFFF, 32'hC000_0000, 32'hC000_0000,
                  32'hC000_0000};
    pop_order = '{3, 4, 5, 0, 1, 2};
    base      = $urandom;
    for (int cls = 0; cls < NUM_CLASS; cls++) goal[cls] = base;
    goal[1] = base + HALF_RANGE;
    seek_vtime(goal);
    vtime_follow = 1'b0;

    // Into the array, one list per edge
    in           = quiet_in();
    in.pop_ready = 1'b0;
    run_slot(1'b0, '0, in);
    for (int edge_idx = 0; edge_idx < 6; edge_idx++) begin
      in.now = now + 32'd2;
      run_slot(1'b1, make_key({3'd3, 5'(edge_idx)}, base + lead[edge_idx]), in);
      if (!held_value({3'd3, 5'(edge_idx)}, value) || value != base + taken[edge_idx]) begin
        fail(
            $sformatf(
            "window: lead %h held as %h, expected %h", lead[edge_idx], value - base, taken[edge_idx]
            ));
      end
    end

    // Out in key order, V - 2^30 first and equal values in list order
    in.pop_ready = 1'b1;
    in.now       = now + 32'd2;
    run_slot(1'b0, '0, in);
    for (int idx = 0; idx < 6; idx++) begin
      in.now = now + 32'd2;
      run_slot(1'b0, '0, in);
      if (!(last_pop_v && last_pop.list == {3'd3, 5'(pop_order[idx])}
            && last_pop.rank.value == base + taken[pop_order[idx]])) begin
        fail($sformatf(
             "window: pop %0d is %h:%h, expected tier %0d",
             idx,
             last_pop.list,
             last_pop.rank.value - base,
             pop_order[idx]
             ));
      end
    end

    // By bypass, each in its own slot
    for (int edge_idx = 0; edge_idx < 6; edge_idx++) begin
      in.now = now + 32'd2;
      run_slot(1'b1, make_key({3'd3, 5'(edge_idx)}, base + lead[edge_idx]), in);
      if (!(last_pop_v && last_pop.list == {3'd3, 5'(edge_idx)}
            && last_pop.rank.value == base + taken[edge_idx])) begin
        fail($sformatf(
             "window: bypass of lead %h popped %h", lead[edge_idx], last_pop.rank.value - base));
      end
    end

    // 2^29 ahead of V of class 3 is 2^31 + 2^29 ahead of that of class 1
    in.now = now + 32'd2;
    run_slot(1'b1, make_key({3'd1, 5'd0}, base + WINDOW_AHEAD), in);
    if (!(last_pop_v && last_pop.rank.value == base + WINDOW_BEHIND)) begin
      fail("window: class 1 not taken against its own V");
    end
    in.now = now + 32'd2;
    run_slot(1'b1, make_key({3'd5, 5'd0}, base + 32'h6000_0000), in);
    if (!(last_pop_v && last_pop.rank.value == base + 32'h6000_0000)) begin
      fail("window: CONSTANT value changed");
    end
    vtime_follow = 1'b1;
    drain();
  endtask

  // A list that lagged V by more than 2^30 while it waited outside the PIFO
  // is pushed next to tags just ahead of V. As pushed, the three tags span
  // more than 2^31, so their serial order is not transitive.
  task automatic case_tag_lag();
    slot_in_t              in;
    logic     [      31:0] base;
    logic     [      31:0] value;
    logic     [LIST_W-1:0] early;
    logic     [LIST_W-1:0] ahead;
    logic     [LIST_W-1:0] lagging;
    drain();
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      class_cfg[cls].prio = 3'd0;
      class_cfg[cls].prog = RANK_ARRIVAL;
    end
    class_cfg[2].prio = 3'd5;
    class_cfg[2].prog = RANK_FINISH_TAG;
    base              = $urandom;
    seek_all(base);
    vtime_follow = 1'b0;
    early        = {3'd2, 5'd4};
    ahead        = {3'd2, 5'd9};
    lagging      = {3'd2, 5'd1};
    in           = quiet_in();
    in.pop_ready = 1'b0;
    run_slot(1'b0, '0, in);
    run_slot(1'b1, make_key(early, base + 32'd100), in);
    run_slot(1'b1, make_key(ahead, base + WINDOW_AHEAD - 32'd1000), in);

    // V moves 2^28 on while both wait, less than the 2^29 the rule allows
    vtime_next[2] = base + 32'h1000_0000;
    run_slot(1'b0, '0, in);
    run_slot(1'b1, make_key(lagging, base + 32'h1000_0000 - HALF_RANGE + 32'h0400_0000), in);
    if (!held_value(lagging, value) || value != base - 32'h3000_0000) begin
      fail($sformatf("lag: lagging list held as V + %h", value - base - 32'h1000_0000));
    end

    // V moves on to 2^29 - 2^16 past the V the first two saw, and the held
    // entries keep their values
    vtime_next[2] = base + 32'h1FFF_0000;
    run_slot(1'b0, '0, in);
    run_slot(1'b0, '0, in);
    if (!held_value(lagging, value) || value != base - 32'h3000_0000) begin
      fail("lag: held entry rewritten");
    end

    in.pop_ready = 1'b1;
    run_slot(1'b0, '0, in);
    run_slot(1'b0, '0, in);
    if (!(last_pop_v && last_pop.list == lagging)) fail("lag: lagging list not first");
    run_slot(1'b0, '0, in);
    if (!(last_pop_v && last_pop.list == early)) fail("lag: early list not second");
    run_slot(1'b0, '0, in);
    if (!(last_pop_v && last_pop.list == ahead)) fail("lag: list ahead not last");
    vtime_follow = 1'b1;
    drain();
  endtask

  // Random traffic with tags from far behind to past the window, one tag
  // class per priority, and V moving on by up to 2^27 a slot within the
  // rule of every held list
  task automatic case_lag_traffic();
    bit          want;
    pifo_entry_t key;
    drain();
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      class_cfg[cls] = '0;
      if (cls < 4) begin
        class_cfg[cls].prio = 3'(7 - cls);
        class_cfg[cls].prog = (cls % 2 == 1) ? RANK_FINISH_TAG : RANK_START_TAG;
      end else if (cls < 6) begin
        class_cfg[cls].prio = 3'd1;
        class_cfg[cls].prog = RANK_ARRIVAL;
      end else begin
        class_cfg[cls].prio = 3'd2;
        class_cfg[cls].prog = RANK_CONSTANT;
        const_val[cls]      = 32'($urandom_range(0, 32'h7FFF_FFFF));
      end
    end
    seek_all($urandom);
    lag_traffic = 1'b1;
    for (int unsigned slot = 0; slot < 6 * RUN; slot++) begin
      for (int cls = 0; cls < 4; cls++) begin
        if ($urandom_range(0, 3) == 0) begin
          vtime_next[cls] = vtime_next[cls] +
              vtime_step(CLASS_W'(cls), 32'($urandom_range(0, 32'h0800_0000)));
        end
      end
      random_push(60, 60, want, key);
      run_slot(want, key, random_in(70));
    end
    lag_traffic = 1'b0;
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(i_seed + ENTRIES));
    verbose         = $test$plusargs("verbose");
    o_done          = 1'b0;
    errors          = 0;
    slots           = 0;
    pops            = 0;
    bypasses        = 0;
    raises          = 0;
    clamps          = 0;
    full_refusals   = 0;
    rst_n           = 1'b0;
    now             = 32'hFFFF_F000;
    push_valid      = 1'b0;
    push            = '0;
    pop_ready       = 1'b0;
    class_paused    = '0;
    class_over_max  = '0;
    class_under_min = '0;
    port_over_max   = 1'b0;
    class_max_short = '0;
    class_max_near  = '0;
    port_max_short  = 1'b0;
    port_max_near   = 1'b0;
    budget_ok       = 1'b1;
    budget_near     = 1'b0;
    push_hold       = 1'b0;
    last_pop_v      = 1'b0;
    last_pop        = '0;
    tag_step        = 40;
    tag_span        = 3000;
    random_config(1'b1);
    model_time = '0;
    model_tag  = '0;
    lag_traffic    = 1'b0;
    vtime_follow   = 1'b1;
    windows_ahead  = 0;
    windows_behind = 0;
    for (int cls = 0; cls < NUM_CLASS; cls++) vtime_next[cls] = tag_base[cls];
    vtime = vtime_next;
    // One reset edge only, from the random power-up state
    @(negedge i_clk);
    rst_n = 1'b1;

    // The first slot runs on the reset state of the sampled inputs
    cur_in = '0;
    cur_in.now = 32'h0;
    run_slot(1'b0, '0, quiet_in());

    // Random traffic across fill levels, values across the wrap
    random_slots(3 * RUN, 90, 30, 40);
    random_slots(6 * RUN, 50, 60, 90);
    random_slots(4 * RUN, 20, 20, 95);
    drain();
    random_config(1'b1);
    seek_tags();
    fill(ENTRIES);
    random_slots(2 * RUN, 100, 50, 30);
    drain();

    // Ties: one priority, one value
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      class_cfg[cls].prio = 3'd5;
      class_cfg[cls].prog = RANK_CONSTANT;
      const_val[cls]      = 32'h8000_0000;
    end
    random_slots(4 * RUN, 70, 40, 60);
    drain();

    // Tag ties: three values at most, START_TAG classes sharing one priority
    // and FINISH_TAG classes another
    tag_step = 0;
    tag_span = 2;
    for (int cls = 0; cls < NUM_CLASS; cls++) begin
      class_cfg[cls].prio = (cls < 4) ? 3'd6 : 3'd2;
      class_cfg[cls].prog = (cls < 4) ? RANK_START_TAG : RANK_FINISH_TAG;
      tag_base[cls]       = 32'h7FFF_FFFF;
    end
    seek_tags();
    random_slots(4 * RUN, 70, 50, 60);
    drain();
    tag_step = 40;
    tag_span = 3000;

    case_bypass();
    case_min_rate();
    case_raise_push();
    case_tie_order();
    case_paused_head();
    case_rate();
    case_charge_hold();
    case_aging();
    case_window_edges();
    case_tag_lag();
    case_lag_traffic();

    random_config(1'b1);
    seek_tags();
    random_slots(4 * RUN, 60, 50, 70);
    drain();

    $display(
        "tb_pifo[%0d]: %0d slots, %0d pops, %0d bypasses, %0d raises, %0d clamps, %0d full refusals",
        ENTRIES, slots, pops, bypasses, raises, clamps, full_refusals);
    $display("tb_pifo[%0d]: %0d tags taken as V + 2^29 - 1, %0d as V - 2^30", ENTRIES,
             windows_ahead, windows_behind);
    if (bypasses == 0 || raises == 0 || clamps == 0) fail("a rule was never exercised");
    if (windows_ahead == 0 || windows_behind == 0) fail("a side of the tag window never took effect");
    if (ENTRIES <= 64 && full_refusals == 0) fail("full array never refused a push");
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
