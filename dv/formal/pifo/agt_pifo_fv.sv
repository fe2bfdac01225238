// =============================================================================
// agt_pifo_fv.sv : agt_pifo properties at eight entries
// =============================================================================

// Class table checks: FV_CLASS_RULE holds a busy class still, as the class
// table does, and FV_CLASS_FREE lets it change while its entries wait
`ifdef FV_CLASS_FREE
`define FV_CLASS_ENV
`endif
`ifdef FV_CLASS_RULE
`define FV_CLASS_ENV
`endif

module agt_pifo_fv
  import agt_pkg::*;
#(
    parameter int unsigned ENTRIES = 8
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [TIME_W-1:0] i_now,

    // Push
    input  logic        i_push_valid,
    input  pifo_entry_t i_push,
    output logic        o_push_ready,

    // Pop
    output logic        o_pop_valid,
    output pifo_entry_t o_pop,
    input  logic        i_pop_ready,
    output logic        o_slot_end,

    // Eligibility
    input logic       [NUM_CLASS-1:0] i_class_paused,
    input logic       [NUM_CLASS-1:0] i_class_over_max,
    input logic       [NUM_CLASS-1:0] i_class_under_min,
    input logic                       i_port_over_max,
    input logic       [NUM_CLASS-1:0] i_class_max_short,
    input logic       [NUM_CLASS-1:0] i_class_max_near,
    input logic                       i_port_max_short,
    input logic                       i_port_max_near,
    input logic                       i_budget_ok,
    input logic                       i_budget_near,
    input class_cfg_t [NUM_CLASS-1:0] i_class_cfg,

    // Virtual time of every class
    input logic [NUM_CLASS-1:0][VALUE_W-1:0] i_vtime
);

  // ---------------------------------------------------------------------------
  // Sizes and limits
  // ---------------------------------------------------------------------------
  // One list per entry: classes 0 to 3, tiers 0 and 1.
  localparam int unsigned NUM_LISTS = ENTRIES;
  localparam int unsigned LIST_IDX_W = $clog2(NUM_LISTS);
  localparam int unsigned CNT_W = $clog2(ENTRIES + 1);

  localparam logic [VALUE_W-1:0] HALF_RANGE = 32'h8000_0000;
  localparam logic [VALUE_W-1:0] AGE_LIMIT = 32'h4000_0000;
  localparam logic [VALUE_W-1:0] TIME_LEAD = 32'd256;
  localparam logic [VALUE_W-1:0] EARLY_SPAN = TIME_LEAD + 32'd8;

  // Tag window: a tag is kept from V - 2^30 to V + 2^29 - 1. A held tag lies
  // from V - 3 x 2^29 to V + 2^29 - 1 (TAG_LAG behind to WINDOW_AHEAD ahead).
  localparam logic [VALUE_W-1:0] WINDOW_AHEAD = 32'h2000_0000;
  localparam logic [VALUE_W-1:0] WINDOW_BEHIND = 32'h4000_0000;
  localparam logic [VALUE_W-1:0] KEEP_BEHIND = 32'hC000_0000;
  localparam logic [VALUE_W-1:0] TAG_LAG = 32'h6000_0000;

  // ---------------------------------------------------------------------------
  // Key order and list ids
  // ---------------------------------------------------------------------------
  function automatic logic [CLASS_W-1:0] class_of(input logic [LIST_W-1:0] list);
    return list[LIST_W-1-:CLASS_W];
  endfunction

  function automatic logic list_known(input logic [LIST_W-1:0] list);
    return !list[LIST_W-1] && (list[TIER_W-1:1] == '0);
  endfunction

  function automatic logic [LIST_IDX_W-1:0] list_index(input logic [LIST_W-1:0] list);
    return {list[LIST_W-2-:2], list[0]};
  endfunction

  function automatic logic [CLASS_W-1:0] list_class(input logic [LIST_IDX_W-1:0] index);
    return CLASS_W'(index[LIST_IDX_W-1:1]);
  endfunction

  // b - a below half the value space: a is at or before b
  function automatic logic value_le(input logic [VALUE_W-1:0] a, input logic [VALUE_W-1:0] b);
    return (b - a) < HALF_RANGE;
  endfunction

  // Full key order: priority, serial value, then the list for a tag program
  function automatic logic key_le(input pifo_entry_t a, input pifo_entry_t b,
                                  input logic [NUM_CLASS-1:0] tag);
    logic [LIST_W-1:0] tie_a;
    logic [LIST_W-1:0] tie_b;
    tie_a = tag[class_of(a.list)] ? a.list : '0;
    tie_b = tag[class_of(b.list)] ? b.list : '0;
    if (a.rank.prio_inv != b.rank.prio_inv) begin
      return a.rank.prio_inv < b.rank.prio_inv;
    end
    if (a.rank.value != b.rank.value) begin
      return value_le(a.rank.value, b.rank.value);
    end
    return tie_a <= tie_b;
  endfunction

  // A value of a priority with entries lies after the first of them or
  // before the last, within half the value space
  function automatic logic run_window(input pifo_entry_t [ENTRIES-1:0] array,
                                      input logic [ENTRIES-1:0] present, input rank_t rank);
    logic               found;
    logic [VALUE_W-1:0] low;
    logic [VALUE_W-1:0] high;
    found = 1'b0;
    low   = '0;
    high  = '0;
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      if (present[idx] && array[idx].rank.prio_inv == rank.prio_inv) begin
        if (!found) begin
          low = array[idx].rank.value;
        end
        found = 1'b1;
        high  = array[idx].rank.value;
      end
    end
    return !found || value_le(low, rank.value) || value_le(rank.value, high);
  endfunction

  function automatic logic is_time_prog(input rank_prog_e prog);
    return (prog == RANK_ARRIVAL) || (prog == RANK_PACING);
  endfunction

  // A tag as the window takes it against V
  function automatic logic [VALUE_W-1:0] window_of(input logic [VALUE_W-1:0] value,
                                                   input logic [VALUE_W-1:0] vtime);
    logic [VALUE_W-1:0] lead;
    lead = value - vtime;
    if (lead >= WINDOW_AHEAD && lead < HALF_RANGE) begin
      return vtime + WINDOW_AHEAD - 32'd1;
    end
    if (lead >= HALF_RANGE && lead < KEEP_BEHIND) begin
      return vtime - WINDOW_BEHIND;
    end
    return value;
  endfunction

  // A held tag from 3 x 2^29 behind V to less than 2^29 ahead of it
  function automatic logic tag_near(input logic [VALUE_W-1:0] value,
                                    input logic [VALUE_W-1:0] vtime);
    return (value - vtime + TAG_LAG) < HALF_RANGE;
  endfunction

  function automatic logic is_tag_prog(input rank_prog_e prog);
    return (prog == RANK_START_TAG) || (prog == RANK_FINISH_TAG);
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0] count;

  agt_pifo #(
      .ENTRIES(ENTRIES)
  ) u_pifo (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_now            (i_now),
      .i_push_valid     (i_push_valid),
      .i_push           (i_push),
      .o_push_ready     (o_push_ready),
      .o_pop_valid      (o_pop_valid),
      .o_pop            (o_pop),
      .i_pop_ready      (i_pop_ready),
      .o_slot_end       (o_slot_end),
      .i_class_paused   (i_class_paused),
      .i_class_over_max (i_class_over_max),
      .i_class_under_min(i_class_under_min),
      .i_port_over_max  (i_port_over_max),
      .i_class_max_short(i_class_max_short),
      .i_class_max_near (i_class_max_near),
      .i_port_max_short (i_port_max_short),
      .i_port_max_near  (i_port_max_near),
      .i_budget_ok      (i_budget_ok),
      .i_budget_near    (i_budget_near),
      .i_class_cfg      (i_class_cfg),
      .i_vtime          (i_vtime),
      .o_count          (count)
  );

  pifo_entry_t [ENTRIES-1:0] entry;
  logic        [ENTRIES-1:0] valid;

  assign entry = u_pifo.entry_r;
  assign valid = u_pifo.valid_r;

  // ---------------------------------------------------------------------------
  // Class table
  // ---------------------------------------------------------------------------
  logic [NUM_CLASS-1:0]             class_time;
  logic [NUM_CLASS-1:0]             class_tag;
  logic [NUM_CLASS-1:0][PRIO_W-1:0] class_prio_inv;

  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      class_time[cls]     = is_time_prog(i_class_cfg[cls].prog);
      class_tag[cls]      = is_tag_prog(i_class_cfg[cls].prog);
      class_prio_inv[cls] = ~i_class_cfg[cls].prio;
    end
  end

  // Class of the pop in this cycle, for the charge hold
  logic [NUM_CLASS-1:0] popped_class;

  always_comb begin
    popped_class = '0;
    popped_class[class_of(o_pop.list)] = o_pop_valid;
  end

  // ---------------------------------------------------------------------------
  // Slot model
  // ---------------------------------------------------------------------------
  // Slot inputs are sampled in phase B and the push in phase A, as the unit
  // description gives them, so the DUT registers are checked, not reused.
  logic                        phase_b_r;
  logic                        slot_seen_r;
  logic                        clamp_seen_r;
  logic        [NUM_CLASS-1:0] slot_eligible_r;
  logic        [NUM_CLASS-1:0] slot_under_min_r;
  logic        [NUM_CLASS-1:0] slot_time_r;
  logic        [NUM_CLASS-1:0] slot_tag_r;
  logic                        slot_pop_ok_r;
  logic        [  VALUE_W-1:0] slot_threshold_r;
  logic                        push_sampled_r;
  pifo_entry_t                 push_sampled_entry_r;

  logic [NUM_CLASS-1:0][VALUE_W-1:0] slot_vtime_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_b_r        <= 1'b0;
      slot_seen_r      <= 1'b0;
      clamp_seen_r     <= 1'b0;
      slot_eligible_r  <= '0;
      slot_under_min_r <= '0;
      slot_time_r      <= '0;
      slot_tag_r       <= '0;
      slot_pop_ok_r    <= 1'b0;
      slot_threshold_r <= '0;
      push_sampled_r   <= 1'b0;
    end else begin
      phase_b_r <= !phase_b_r;
      if (phase_b_r) begin
        slot_seen_r <= 1'b1;
        clamp_seen_r <= slot_seen_r;
        slot_eligible_r  <= ~i_class_paused & ~i_class_over_max & ~i_class_max_short
                            & ~(i_class_max_near & popped_class);
        slot_under_min_r <= i_class_under_min;
        slot_time_r <= class_time;
        slot_tag_r <= class_tag;
        slot_pop_ok_r    <= i_pop_ready && i_budget_ok && !i_port_over_max
                            && !i_port_max_short && !((i_port_max_near || i_budget_near) && o_pop_valid);
        slot_threshold_r <= i_now - AGE_LIMIT;
      end else begin
        push_sampled_r <= i_push_valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!phase_b_r) begin
      push_sampled_entry_r <= i_push;
    end
  end

  // Not reset, as in the unit. No class is on a tag program in the first slot.
  always_ff @(posedge i_clk) begin
    if (phase_b_r) begin
      slot_vtime_r <= i_vtime;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment history
  // ---------------------------------------------------------------------------
  logic                        live_r;
  logic        [   TIME_W-1:0] now_r;
  logic                        push_wait_r;
  pifo_entry_t                 push_r;
  class_cfg_t  [NUM_CLASS-1:0] cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= 1'b0;
      push_wait_r <= 1'b0;
    end else begin
      live_r      <= 1'b1;
      push_wait_r <= i_push_valid && !o_push_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    now_r  <= i_now;
    push_r <= i_push;
    cfg_r  <= i_class_cfg;
  end

  // ---------------------------------------------------------------------------
  // List ownership
  // ---------------------------------------------------------------------------
  logic                 push_xfer;
  logic [NUM_LISTS-1:0] held_r;
  logic [NUM_LISTS-1:0] held_nxt;
  logic [NUM_LISTS-1:0] in_array;
  logic [NUM_LISTS-1:0] list_dup;

  assign push_xfer = i_push_valid && o_push_ready;

  always_comb begin
    held_nxt = held_r;
    if (push_xfer) begin
      held_nxt[list_index(i_push.list)] = 1'b1;
    end
    if (o_pop_valid) begin
      held_nxt[list_index(o_pop.list)] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_nxt;
    end
  end

  always_comb begin
    in_array = '0;
    list_dup = '0;
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      if (valid[idx] && list_known(entry[idx].list)) begin
        list_dup[list_index(entry[idx].list)] = in_array[list_index(entry[idx].list)];
        in_array[list_index(entry[idx].list)] = 1'b1;
      end
    end
  end

  // Classes in use
  // A class is busy while one of its lists is held or pushed. Its priority
  // and program must then stay put, because the unit keeps the priority of
  // every entry and clamps it by the program of its class.
  logic [NUM_CLASS-1:0] class_held;
  logic [NUM_CLASS-1:0] class_busy;
  logic [NUM_CLASS-1:0] class_busy_r;
  logic [NUM_CLASS-1:0] class_pushing;
  logic [NUM_CLASS-1:0] class_pushing_r;
  logic [NUM_CLASS-1:0] class_fixed;

  always_comb begin
    class_held = '0;
    for (int unsigned list = 0; list < NUM_LISTS; list++) begin
      if (held_r[list]) begin
        class_held[list_class(LIST_IDX_W'(list))] = 1'b1;
      end
    end
    class_pushing = '0;
    if (i_push_valid) begin
      class_pushing[class_of(i_push.list)] = 1'b1;
    end
    class_busy = class_held | class_pushing;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_busy_r    <= '0;
      class_pushing_r <= '0;
    end else begin
      class_busy_r    <= class_busy;
      class_pushing_r <= class_pushing;
    end
  end

  // Classes held still by the environment
`ifdef FV_CLASS_FREE
  // Only a push holds its class still, so a class may change while its
  // entries wait in the array
  assign class_fixed = class_pushing | class_pushing_r;
`else
  assign class_fixed = class_busy | class_busy_r;
`endif

  // ---------------------------------------------------------------------------
  // Array shape
  // ---------------------------------------------------------------------------
  logic             sorted;
  logic             prefix;
  logic [CNT_W-1:0] valid_count;
  logic [CNT_W-1:0] held_count;
  logic             entries_known;
  logic             entries_prio;
  logic             entries_recent;
  logic             entries_tags;

  // Oldest time value the array can hold. A clamp in phase B leaves every
  // value at most 2^30 + 2 cycles old, and a slot adds two cycles. In the
  // first two slots the one entry is at most two cycles older than its push.
  logic [VALUE_W-1:0] time_span;

  assign time_span = clamp_seen_r ? AGE_LIMIT + TIME_LEAD + (phase_b_r ? 32'd5 : 32'd4)
                   : EARLY_SPAN + (phase_b_r ? 32'd3 : 32'd2);

  // With ap_no_loss and ap_prefix this excludes a list held twice, in a form
  // that the induction step checks without comparing entries.
  always_comb begin
    held_count = '0;
    for (int unsigned list = 0; list < NUM_LISTS; list++) begin
      held_count = held_count + CNT_W'(held_r[list]);
    end
  end

  always_comb begin
    sorted         = 1'b1;
    prefix         = 1'b1;
    valid_count    = '0;
    entries_known  = 1'b1;
    entries_prio   = 1'b1;
    entries_recent = 1'b1;
    entries_tags   = 1'b1;
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      if (valid[idx]) begin
        valid_count = valid_count + CNT_W'(1);
        entries_known = entries_known && list_known(entry[idx].list);
        entries_prio = entries_prio &&
            (entry[idx].rank.prio_inv == class_prio_inv[class_of(entry[idx].list)]);
        if (class_time[class_of(entry[idx].list)]) begin
          entries_recent = entries_recent
              && ((i_now + TIME_LEAD - entry[idx].rank.value) < time_span);
        end
        if (class_tag[class_of(entry[idx].list)]) begin
          entries_tags = entries_tags && tag_near(
              entry[idx].rank.value, slot_vtime_r[class_of(entry[idx].list)]
          );
        end
      end
      if (idx > 0 && valid[idx] && !valid[idx-1]) begin
        prefix = 1'b0;
      end
      for (int unsigned later = idx + 1; later < ENTRIES; later++) begin
        if (valid[later] && !key_le(entry[idx], entry[later], class_tag)) begin
          sorted = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference selection
  // ---------------------------------------------------------------------------
  // The selection runs over the clamped array with the clamped push key placed
  // behind every entry at or ahead of it.
  pifo_entry_t [ENTRIES-1:0] clamped;
  pifo_entry_t               push_clamped;
  logic                      el_found;
  logic                      um_found;
  logic        [ENTRIES-1:0] el_first;
  logic        [ENTRIES-1:0] um_first;
  logic                      push_el;
  logic                      push_um;
  logic                      el_ahead;
  logic                      um_ahead;
  logic                      pick_push;
  logic                      expect_pop;
  pifo_entry_t               expect_entry;
  logic                      any_stale;

  always_comb begin
    push_clamped = push_sampled_entry_r;
    if (slot_tag_r[class_of(push_clamped.list)]) begin
      push_clamped.rank.value = window_of(
          push_clamped.rank.value, slot_vtime_r[class_of(push_clamped.list)]
      );
    end
    if (slot_time_r[class_of(
            push_clamped.list
        )] && value_le(
            push_clamped.rank.value, slot_threshold_r
        )) begin
      push_clamped.rank.value = slot_threshold_r;
    end

    el_found  = 1'b0;
    um_found  = 1'b0;
    el_first  = '0;
    um_first  = '0;
    el_ahead  = 1'b0;
    um_ahead  = 1'b0;
    any_stale = 1'b0;
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      logic [CLASS_W-1:0] cls;
      logic               eligible;
      cls = class_of(entry[idx].list);
      clamped[idx] = entry[idx];
      if (valid[idx] && slot_time_r[cls] && value_le(entry[idx].rank.value, slot_threshold_r)) begin
        clamped[idx].rank.value = slot_threshold_r;
        any_stale = 1'b1;
      end
      eligible = valid[idx] && slot_eligible_r[cls];
      if (eligible && !el_found) begin
        el_found      = 1'b1;
        el_first[idx] = 1'b1;
        el_ahead      = key_le(clamped[idx], push_clamped, slot_tag_r);
      end
      if (eligible && slot_under_min_r[cls] && !um_found) begin
        um_found      = 1'b1;
        um_first[idx] = 1'b1;
        um_ahead      = key_le(clamped[idx], push_clamped, slot_tag_r);
      end
    end

    push_el = push_sampled_r && slot_eligible_r[class_of(push_clamped.list)];
    push_um = push_el && slot_under_min_r[class_of(push_clamped.list)];
    if (um_found || push_um) begin
      pick_push = push_um && (!um_found || !um_ahead);
    end else begin
      pick_push = push_el && (!el_found || !el_ahead);
    end

    expect_pop   = slot_pop_ok_r && (el_found || push_el);
    expect_entry = push_clamped;
    if (!pick_push) begin
      for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
        if ((um_found && um_first[idx]) || (!um_found && el_first[idx])) begin
          expect_entry = clamped[idx];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Property terms
  // ---------------------------------------------------------------------------
  // V of the slot and its window edges in the unit
  logic slot_vtime_match;

  always_comb begin
    slot_vtime_match = 1'b1;
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      slot_vtime_match = slot_vtime_match && (u_pifo.vtime_r[cls] == slot_vtime_r[cls])
          && (u_pifo.vtime_ahead_r[cls] == slot_vtime_r[cls] + WINDOW_AHEAD - 32'd1)
          && (u_pifo.vtime_behind_r[cls] == slot_vtime_r[cls] - WINDOW_BEHIND);
    end
  end

  // Pop and slot terms
  logic pop_held;
  logic pop_eligible;
  logic pop_first;
  logic slot_match;
  logic slot_inputs_match;

  assign pop_held = held_r[list_index(o_pop.list)] || (push_xfer && (i_push.list == o_pop.list));
  assign pop_eligible = phase_b_r && slot_pop_ok_r && list_known(
      o_pop.list
  ) && slot_eligible_r[class_of(
      o_pop.list
  )];
  assign pop_first = (o_pop == expect_entry);
  assign slot_match = (o_slot_end == phase_b_r);
  assign slot_inputs_match = (u_pifo.class_eligible_r == slot_eligible_r)
                             && (u_pifo.class_under_min_r == slot_under_min_r)
                             && (u_pifo.class_time_r == slot_time_r)
                             && (u_pifo.class_tag_r == slot_tag_r)
                             && (u_pifo.pop_ok_r == slot_pop_ok_r)
                             && (u_pifo.threshold_r == slot_threshold_r)
                             && (!slot_seen_r || slot_vtime_match)
                             && (!phase_b_r || (u_pifo.push_valid_r == push_sampled_r));

  // First two slots and the clamp threshold
  logic first_slots;
  logic threshold_match;

  assign first_slots = (slot_seen_r || (valid == '0 && count == '0)) && (!slot_seen_r || live_r)
                       && (clamp_seen_r || count <= CNT_W'(1)) && (!clamp_seen_r || slot_seen_r)
                       && (slot_seen_r || (slot_time_r == '0 && slot_tag_r == '0
                                           && slot_threshold_r == '0
                                           && slot_eligible_r == '0 && !slot_pop_ok_r));
  assign threshold_match = !slot_seen_r
                           || slot_threshold_r == i_now - AGE_LIMIT
                                                  - (phase_b_r ? TIME_W'(2) : TIME_W'(1));

  // Sampled programs against the class table
  // In phase A the programs were sampled in the last cycle. A busy class has
  // kept its program since then, which is what the clamp relies on.
  logic [NUM_CLASS-1:0] last_time;
  logic [NUM_CLASS-1:0] last_tag;
  logic                 slot_table_match;

  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      last_time[cls] = is_time_prog(cfg_r[cls].prog);
      last_tag[cls]  = is_tag_prog(cfg_r[cls].prog);
    end
    slot_table_match = !slot_seen_r
        || ((phase_b_r || (slot_time_r == last_time && slot_tag_r == last_tag))
            && ((slot_time_r ^ class_time) & class_held) == '0
            && ((slot_tag_r ^ class_tag) & class_held) == '0
            && (!(phase_b_r && push_sampled_r)
                || (slot_time_r[class_of(push_sampled_entry_r.list)]
                    == class_time[class_of(push_sampled_entry_r.list)]
                    && slot_tag_r[class_of(push_sampled_entry_r.list)]
                       == class_tag[class_of(push_sampled_entry_r.list)])));
  end

  // Phase A results held for phase B
  // The selection, compare and group registers of phase B must equal what
  // phase A derives from the unchanged array, class registers and sampled
  // push. Without this lemma an induction step can start from any register
  // contents.
  localparam int unsigned GRP_SIZE = 1 << (($clog2(ENTRIES) + 1) / 2);
  localparam int unsigned NUM_GRP = ENTRIES / GRP_SIZE;

  logic        [ENTRIES-1:0] held_le;
  logic        [ENTRIES-1:0] held_stale;
  logic        [ENTRIES-1:0] held_sel;
  logic        [ENTRIES-1:0] held_before;
  logic        [ENTRIES-1:0] held_raise;
  logic                      held_any_el;
  logic                      held_any_um;
  pifo_entry_t               held_cand;
  logic                      held_cand_stale;
  logic                      held_push_stale;
  pifo_entry_t               held_windowed;
  pifo_entry_t               held_push;
  logic                      group_regs_match;

  // Group stage registers, by group
  logic        [NUM_GRP-1:0][GRP_SIZE-1:0] group_stale_r;
  logic        [NUM_GRP-1:0][GRP_SIZE-1:0] group_pop_onehot_r;
  logic        [NUM_GRP-1:0][GRP_SIZE-1:0] group_raise_r;

  for (genvar grp = 0; grp < NUM_GRP; grp++) begin : g_group_regs
    assign group_stale_r[grp]      = u_pifo.g_grp[grp].u_group.stale_r;
    assign group_pop_onehot_r[grp] = u_pifo.g_grp[grp].u_group.pop_onehot_r;
    assign group_raise_r[grp]      = u_pifo.g_grp[grp].u_group.raise_ok_r;
  end

  always_comb begin
    logic [CLASS_W-1:0] push_cls;
    logic [ENTRIES-1:0] el_sel;
    logic [ENTRIES-1:0] um_sel;
    logic               reached;
    push_cls = class_of(push_sampled_entry_r.list);
    held_push_stale = slot_time_r[push_cls]
                      && !serial_lt(slot_threshold_r, push_sampled_entry_r.rank.value);
    held_windowed = push_sampled_entry_r;
    if (slot_tag_r[push_cls]) begin
      held_windowed.rank.value = window_of(push_sampled_entry_r.rank.value, slot_vtime_r[push_cls]);
    end
    held_push = held_windowed;
    if (held_push_stale) begin
      held_push.rank.value = slot_threshold_r;
    end

    held_any_el = 1'b0;
    held_any_um = 1'b0;
    el_sel      = '0;
    um_sel      = '0;
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      logic [CLASS_W-1:0] cls;
      logic               eligible;
      cls = class_of(entry[idx].list);
      held_stale[idx] = valid[idx] && slot_time_r[cls]
                        && !serial_lt(slot_threshold_r, entry[idx].rank.value);
      held_le[idx] = valid[idx]
          && (key_le(entry[idx], held_windowed, slot_tag_r)
              || (held_push_stale && held_stale[idx]
                  && entry[idx].rank.prio_inv == push_sampled_entry_r.rank.prio_inv));
      eligible = valid[idx] && slot_eligible_r[cls];
      if (eligible && !held_any_el) begin
        held_any_el = 1'b1;
        el_sel[idx] = 1'b1;
      end
      if (eligible && slot_under_min_r[cls] && !held_any_um) begin
        held_any_um = 1'b1;
        um_sel[idx] = 1'b1;
      end
    end

    held_sel        = held_any_um ? um_sel : el_sel;
    held_cand       = '0;
    held_cand_stale = 1'b0;
    reached         = 1'b0;
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      if (held_sel[idx]) begin
        held_cand       = entry[idx];
        held_cand_stale = held_stale[idx];
      end
      reached          = reached || held_sel[idx];
      held_before[idx] = !reached;
    end
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      held_raise[idx] = (entry[idx].rank.prio_inv == held_cand.rank.prio_inv)
                        && !slot_tag_r[class_of(entry[idx].list)];
    end

    group_regs_match = !phase_b_r
        || ((u_pifo.grp_le == held_le) && (group_stale_r == held_stale)
            && (group_pop_onehot_r == held_sel) && (u_pifo.grp_pop_before == held_before)
            && (group_raise_r == held_raise)
            && (u_pifo.any_el_r == held_any_el) && (u_pifo.any_um_r == held_any_um)
            && (u_pifo.cand_entry_r == held_cand) && (u_pifo.cand_stale_r == held_cand_stale)
            && (!push_sampled_r || (list_known(held_push.list)
                                    && !held_r[list_index(held_push.list)]
                                    && held_push.rank.prio_inv
                                       == class_prio_inv[class_of(held_push.list)]))
            && (!push_sampled_r || class_time[class_of(held_push.list)]
                || class_tag[class_of(held_push.list)]
                || run_window(entry, valid, push_sampled_entry_r.rank))
            && (!push_sampled_r || !slot_time_r[class_of(held_push.list)]
                || ((i_now - TIME_W'(1) + TIME_LEAD - push_sampled_entry_r.rank.value)
                    < (clamp_seen_r ? HALF_RANGE : EARLY_SPAN)))
            && live_r
            && (push_wait_r == push_sampled_r) && (push_r == push_sampled_entry_r)
            && (u_pifo.push_r == held_push)
            && (u_pifo.push_eligible_r == slot_eligible_r[class_of(held_push.list)])
            && (u_pifo.push_under_min_r == (slot_eligible_r[class_of(held_push.list)]
                                            && slot_under_min_r[class_of(held_push.list)])));
  end

  // Compare results form a prefix
  logic le_prefix;

  assign le_prefix = !phase_b_r || !push_sampled_r || ((held_le + ENTRIES'(1)) & held_le) == '0;

  // Environment terms
  logic push_window;
  logic push_recent;
  logic class_rule;
  logic class_steady;
  logic class_progs_known;

  always_comb begin
    push_window = run_window(entry, valid, i_push.rank);
    // A time value cannot predate the reset in the first two slots, because
    // the time base restarts with it. Later slots allow any age.
    if (clamp_seen_r) begin
      push_recent = (i_now + TIME_LEAD - i_push.rank.value) < HALF_RANGE;
    end else begin
      push_recent = (i_now + TIME_LEAD - i_push.rank.value) < EARLY_SPAN;
    end

    class_rule        = 1'b1;
    class_steady      = 1'b1;
    class_progs_known = 1'b1;
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      class_progs_known = class_progs_known && (i_class_cfg[cls].prog <= RANK_CONSTANT);
      if (class_fixed[cls]) begin
        class_steady = class_steady && (cfg_r[cls].prio == i_class_cfg[cls].prio)
                       && (cfg_r[cls].prog == i_class_cfg[cls].prog);
      end
      for (int unsigned other = cls + 1; other < NUM_CLASS; other++) begin
        if ((i_class_cfg[cls].enable || class_busy[cls])
            && (i_class_cfg[other].enable || class_busy[other])
            && i_class_cfg[cls].prio == i_class_cfg[other].prio
            && i_class_cfg[cls].prog != i_class_cfg[other].prog) begin
          class_rule = 1'b0;
        end
        if ((i_class_cfg[cls].enable || class_busy[cls])
            && (i_class_cfg[other].enable || class_busy[other])
            && i_class_cfg[cls].prio == i_class_cfg[other].prio
            && is_tag_prog(i_class_cfg[cls].prog)) begin
          class_rule = 1'b0;
        end
`ifdef FV_CLASS_ENV
        // The interface rule also keeps tag programs on separate priorities
        if ((i_class_cfg[cls].enable || class_busy[cls])
            && (i_class_cfg[other].enable || class_busy[other])
            && i_class_cfg[cls].prio == i_class_cfg[other].prio
            && !is_time_prog(i_class_cfg[cls].prog) && i_class_cfg[cls].prog != RANK_CONSTANT) begin
          class_rule = 1'b0;
        end
`endif
      end
    end
  end

  logic push_legal;

  assign push_legal = list_known(
      i_push.list
  ) && !held_r[list_index(
      i_push.list
  )] && (i_push.rank.prio_inv == class_prio_inv[class_of(
      i_push.list
  )]) && (class_time[class_of(
      i_push.list
  )] ? push_recent : (class_tag[class_of(
      i_push.list
  )] || push_window));

  // V of the next slot, as it is sampled in phase B, lies within the reach of
  // every held tag and of the push of the slot. Agouti-TM Interface
  // Specification, Section 6.3, derives this from two rules: a list enters
  // within [V_e - 2^30, V_e + 2^29) of the V_e it saw, and V stays below
  // V_e + 2^29 while the list is held, so a held tag lies from
  // V - 3 x 2^29 to V + 2^29 - 1. V is otherwise free, and may also move
  // backwards, which the proofs do not need to exclude.
  logic vtime_reach;

  always_comb begin
    vtime_reach = !push_sampled_r || !class_tag[class_of(held_push.list)]
        || tag_near(held_push.rank.value, i_vtime[class_of(held_push.list)]);
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      if (valid[idx] && class_tag[class_of(entry[idx].list)]) begin
        vtime_reach = vtime_reach && tag_near(
            entry[idx].rank.value, i_vtime[class_of(entry[idx].list)]
        );
      end
    end
  end

  // Cover terms
  logic               cover_raise;
  logic               cover_tie;
  logic [VALUE_W-1:0] push_lead;
  logic               cover_window_ahead;
  logic               cover_window_behind;

  assign push_lead = push_sampled_entry_r.rank.value
                     - slot_vtime_r[class_of(push_sampled_entry_r.list)];
  assign cover_window_ahead = phase_b_r && push_sampled_r && o_push_ready
                              && slot_tag_r[class_of(push_sampled_entry_r.list)]
                              && push_lead >= WINDOW_AHEAD && push_lead < HALF_RANGE;
  assign cover_window_behind = phase_b_r && push_sampled_r && o_push_ready
                               && slot_tag_r[class_of(push_sampled_entry_r.list)]
                               && push_lead >= HALF_RANGE && push_lead < KEEP_BEHIND;

  always_comb begin
    cover_raise = 1'b0;
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      if (u_pifo.pop_do && u_pifo.pop_before[idx] && valid[idx]
          && entry[idx].rank.prio_inv == o_pop.rank.prio_inv
          && entry[idx].rank.value != o_pop.rank.value) begin
        cover_raise = 1'b1;
      end
    end
    // A pop that leaves an entry of a tag program with the same rank behind
    cover_tie = 1'b0;
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      if (u_pifo.pop_do && valid[idx] && entry[idx].rank == o_pop.rank
          && entry[idx].list != o_pop.list && slot_tag_r[class_of(entry[idx].list)]) begin
        cover_tie = 1'b1;
      end
    end
  end

  // Age bound of the next phase A, where the clamp has been seen once a
  // slot has
  logic [VALUE_W-1:0] next_span;

  assign next_span = slot_seen_r ? AGE_LIMIT + TIME_LEAD + 32'd4 : EARLY_SPAN + 32'd2;

  // Raised and clamped array, and the push key against it
  // Phase B shifts these sources and the push key. Sorted sources and a
  // push key on the right side of every compare result keep the next array
  // sorted, which the case lemmas then check without the clamp arithmetic.
  pifo_entry_t [NUM_GRP-1:0][GRP_SIZE-1:0] group_src;
  pifo_entry_t [ ENTRIES-1:0]              source;
  logic        [ ENTRIES-1:0]              le_flat;
  logic                                    source_sorted;
  logic                                    source_recent;
  logic                                    source_tags;
  logic                                    push_placed;
  logic                                    push_recent_next;
  logic                                    push_tags_next;

  for (genvar grp = 0; grp < NUM_GRP; grp++) begin : g_group_src
    assign group_src[grp] = u_pifo.g_grp[grp].u_group.src;
  end

  assign source  = group_src;
  assign le_flat = u_pifo.grp_le;

  always_comb begin
    source_sorted    = 1'b1;
    source_recent    = 1'b1;
    push_placed      = 1'b1;
    push_recent_next = !push_sampled_r || !class_time[class_of(u_pifo.push_new.list)]
        || (i_now + TIME_W'(1) + TIME_LEAD - u_pifo.push_new.rank.value) < next_span;
    source_tags = 1'b1;
    push_tags_next = !push_sampled_r || !class_tag[class_of(u_pifo.push_new.list)]
        || tag_near(u_pifo.push_new.rank.value, i_vtime[class_of(u_pifo.push_new.list)]);
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      if (valid[idx] && class_time[class_of(source[idx].list)]
          && (i_now + TIME_W'(1) + TIME_LEAD - source[idx].rank.value) >= next_span) begin
        source_recent = 1'b0;
      end
      if (valid[idx] && class_tag[class_of(source[idx].list)] && !tag_near(
              source[idx].rank.value, i_vtime[class_of(source[idx].list)]
          )) begin
        source_tags = 1'b0;
      end
      for (int unsigned later = idx + 1; later < ENTRIES; later++) begin
        if (valid[later] && !key_le(source[idx], source[later], class_tag)) begin
          source_sorted = 1'b0;
        end
      end
      if (valid[idx] && push_sampled_r) begin
        if (le_flat[idx] ? !key_le(source[idx], u_pifo.push_new, class_tag)
                         : !key_le(u_pifo.push_new, source[idx], class_tag)) begin
          push_placed = 1'b0;
        end
      end
    end
  end

  // Next array, as phase B writes it
  pifo_entry_t [ENTRIES-1:0] next_entry;
  logic        [ENTRIES-1:0] next_valid;
  logic                      next_sorted;
  logic                      next_recent;
  logic                      next_tags;
  logic        [        2:0] next_case;

  assign next_entry = u_pifo.entry_nxt;
  assign next_valid = u_pifo.valid_nxt;

  always_comb begin
    next_sorted = 1'b1;
    next_recent = 1'b1;
    next_tags   = 1'b1;
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      if (next_valid[idx] && class_time[class_of(next_entry[idx].list)]
          && (i_now + TIME_W'(1) + TIME_LEAD - next_entry[idx].rank.value) >= next_span) begin
        next_recent = 1'b0;
      end
      if (next_valid[idx] && class_tag[class_of(next_entry[idx].list)] && !tag_near(
              next_entry[idx].rank.value, i_vtime[class_of(next_entry[idx].list)]
          )) begin
        next_tags = 1'b0;
      end
      for (int unsigned later = idx + 1; later < ENTRIES; later++) begin
        if (next_valid[later] && !key_le(next_entry[idx], next_entry[later], class_tag)) begin
          next_sorted = 1'b0;
        end
      end
    end
    if (!u_pifo.pop_do && !u_pifo.push_do) begin
      next_case = 3'd0;
    end else if (!u_pifo.pop_do) begin
      next_case = 3'd1;
    end else if (!u_pifo.push_do) begin
      next_case = 3'd2;
    end else if (!u_pifo.push_ahead) begin
      next_case = 3'd3;
    end else if (!u_pifo.subst) begin
      next_case = 3'd4;
    end else begin
      next_case = 3'd5;
    end
  end

`ifdef FORMAL
  // ===========================================================================
  // Formal checks
  // ===========================================================================
  // Formal traces start in reset
  logic start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  // Groups proven by another task are assumed one cycle late where the two
  // tasks rely on each other, so that neither proof rests on the other's
  // claim for the same cycle.
  logic shape_ok;
  logic order_ok;
  logic next_ok;
  logic shape_prior_r;
  logic order_prior_r;
  logic next_prior_r;
  logic le_prior_r;

  assign shape_ok = prefix && valid_count == count && list_dup == '0 && entries_known
                    && in_array == held_r && held_count == count && entries_prio;
  assign order_ok = sorted && entries_recent && entries_tags;
  assign next_ok  = !phase_b_r || (next_sorted && next_recent && next_tags);

  always_ff @(posedge i_clk) begin
    shape_prior_r <= !i_rst_n || shape_ok;
    order_prior_r <= !i_rst_n || order_ok;
    next_prior_r  <= !i_rst_n || next_ok;
    le_prior_r    <= !i_rst_n || le_prefix;
  end

  always_comb begin
    if (!start_r) begin
`ifdef FV_SHAPE_PRIOR
      am_shape_prior : assume (shape_prior_r);
`endif
`ifdef FV_ORDER_PRIOR
      am_order_prior : assume (order_prior_r);
`endif
`ifdef FV_LE_PRIOR
      am_le_prior : assume (le_prior_r);
`endif
`ifdef FV_NEXT_PRIOR
      am_next_prior : assume (next_prior_r);
`endif
    end
  end

`ifdef FV_NEXT
  // Replace cases of this task, one bit per value of next_case
  localparam logic [5:0] NEXT_CASES = `FV_CASES;
`endif

  // Assumptions
  always_comb begin
    if (start_r) begin
      am_start_in_reset : assume (!i_rst_n);
    end
    am_class_rule : assume (class_rule);
    if (live_r) begin
      am_class_steady : assume (class_steady);
    end
`ifdef FV_CLASS_ENV
    am_class_prog : assume (class_progs_known);
`endif
    if (live_r) begin
      am_time_base : assume (i_now == now_r + TIME_W'(1));
    end
    if (i_rst_n) begin
      if (push_wait_r) begin
        am_push_stable : assume (i_push_valid && i_push == push_r);
      end
      if (i_push_valid) begin
        am_push_legal : assume (push_legal);
      end
      if (phase_b_r) begin
        am_vtime_reach : assume (vtime_reach);
      end
    end
  end

  // Properties
  // Each group is asserted or assumed as its task names it (FV_PIPE,
  // FV_LEMMA, FV_ARRAY, FV_OUTPUT), and left out when not named. A task
  // assumes only groups that another task proves without them.
  always_comb begin
    if (i_rst_n) begin
`ifdef FV_PIPE
      ap_slot : `FV_PIPE (slot_match);
      ap_slot_inputs : `FV_PIPE (slot_inputs_match);
      ap_slot_table : `FV_PIPE (slot_table_match);
      ap_group_regs : `FV_PIPE (group_regs_match);
      ap_first_slots : `FV_PIPE (first_slots);
      ap_threshold : `FV_PIPE (threshold_match);
`endif
`ifdef FV_SHAPE
      ap_prefix : `FV_SHAPE (prefix && valid_count == count);
      ap_one_entry_per_list : `FV_SHAPE (list_dup == '0);
      ap_no_loss : `FV_SHAPE (entries_known && in_array == held_r);
      ap_held_count : `FV_SHAPE (held_count == count);
      ap_entry_prio : `FV_SHAPE (entries_prio);
`endif
`ifdef FV_ORDER
      ap_sorted : `FV_ORDER (sorted);
      ap_entry_recent : `FV_ORDER (entries_recent);
      ap_entry_tags : `FV_ORDER (entries_tags);
`endif
`ifdef FV_LE
      ap_le_prefix : `FV_LE (le_prefix);
`endif
`ifdef FV_SOURCE
      ap_source_sorted : `FV_SOURCE (!phase_b_r || source_sorted);
      ap_source_recent : `FV_SOURCE (!phase_b_r || source_recent);
      ap_source_tags : `FV_SOURCE (!phase_b_r || source_tags);
`endif
`ifdef FV_PLACE
      ap_push_placed : `FV_PLACE (!phase_b_r || push_placed);
      ap_push_recent : `FV_PLACE (!phase_b_r || push_recent_next);
      ap_push_tags : `FV_PLACE (!phase_b_r || push_tags_next);
`endif
`ifdef FV_NEXT
      ap_next_sorted : `FV_NEXT (!phase_b_r || !NEXT_CASES[next_case] || next_sorted);
      ap_next_recent : `FV_NEXT (!phase_b_r || !NEXT_CASES[next_case] || next_recent);
      ap_next_tags : `FV_NEXT (!phase_b_r || !NEXT_CASES[next_case] || next_tags);
`endif
`ifdef FV_CLASS_ENV
      // Order under class table changes of classes with waiting entries
      ap_sorted : assert (sorted);
`endif
`ifdef FV_OUTPUT
      ap_pop_once : `FV_OUTPUT (!o_pop_valid || pop_held);
      ap_pop_eligible : `FV_OUTPUT (!o_pop_valid || pop_eligible);
      ap_pop_first : `FV_OUTPUT (!o_pop_valid || pop_first);
      ap_pop_progress : `FV_OUTPUT (!(phase_b_r && expect_pop) || o_pop_valid);
      ap_push_taken : `FV_OUTPUT (!(phase_b_r && push_sampled_r) || o_push_ready);
      ap_push_phase : `FV_OUTPUT (!o_push_ready || (phase_b_r && push_sampled_r && i_push_valid));
`endif
    end
  end

  // Reachability
  always_comb begin
    if (i_rst_n) begin
      cp_pop : cover (u_pifo.pop_do);
      cp_bypass : cover (u_pifo.bypass_do);
      cp_push : cover (u_pifo.push_do && !u_pifo.pop_do);
      cp_replace : cover (u_pifo.pop_do && u_pifo.push_do);
      cp_raise : cover (cover_raise);
      cp_subst : cover (u_pifo.subst);
      cp_tag_tie : cover (cover_tie);
      cp_clamp : cover (phase_b_r && any_stale);
      cp_full : cover (count == CNT_W'(ENTRIES));
      cp_under_min : cover (o_pop_valid && um_found && (um_first != el_first));
      cp_paused_head : cover (o_pop_valid && valid[0] && !slot_eligible_r[class_of(entry[0].list)]);
      cp_wrap :
      cover (valid[1] && entry[0].rank.prio_inv == entry[1].rank.prio_inv
                       && entry[0].rank.value > entry[1].rank.value);
      cp_window_ahead : cover (cover_window_ahead);
      cp_window_behind : cover (cover_window_behind);
    end
  end

`else
  // ===========================================================================
  // Simulation checks
  // ===========================================================================
  // Environment
  am_class_rule :
  assume property (@(posedge i_clk) class_rule);
  am_class_steady :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) live_r |-> class_steady);
  am_time_base :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) live_r |-> i_now == now_r + TIME_W'(1));
  am_push_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push_valid && !o_push_ready |=> i_push_valid && $stable(
      i_push
  ));
  am_push_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> push_legal);
  am_vtime_reach :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) phase_b_r |-> vtime_reach);

  // Properties
  ap_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sorted);
  ap_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prefix && valid_count == count);
  ap_one_entry_per_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_dup == '0);
  ap_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entries_known && in_array == held_r);
  ap_pop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop_valid |-> pop_held);
  ap_pop_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop_valid |-> pop_eligible);
  ap_pop_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop_valid |-> pop_first);
  ap_pop_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_b_r && expect_pop |-> o_pop_valid);
  ap_push_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_slot_end && i_push_valid |=> o_push_ready);
  ap_push_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_push_ready |-> o_slot_end && i_push_valid && $past(
      i_push_valid
  ));
  ap_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_match);
  ap_entry_prio :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entries_prio);
  ap_entry_recent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entries_recent);
  ap_entry_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entries_tags);
  ap_slot_inputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_inputs_match);
  ap_slot_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_table_match);
  ap_first_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_slots);
  ap_held_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_count == count);
  ap_le_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) le_prefix);
  ap_source_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_b_r |-> source_sorted);
  ap_push_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_b_r |-> push_placed);
  ap_source_recent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_b_r |-> source_recent);
  ap_push_recent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_b_r |-> push_recent_next);
  ap_source_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_b_r |-> source_tags);
  ap_push_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_b_r |-> push_tags_next);
  ap_next_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_b_r |-> next_sorted);
  ap_next_recent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_b_r |-> next_recent);
  ap_next_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_b_r |-> next_tags);
  ap_threshold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) threshold_match);
  ap_group_regs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_regs_match);

  // Reachability
  cp_pop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_pifo.pop_do);
  cp_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_pifo.bypass_do);
  cp_replace :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_pifo.pop_do && u_pifo.push_do);
  cp_raise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_raise);
  cp_subst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) u_pifo.subst);
  cp_tag_tie :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_tie);
  cp_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) count == CNT_W'(ENTRIES));
  cp_under_min :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_valid && um_found && (um_first != el_first));
  cp_window_ahead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_window_ahead);
  cp_window_behind :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cover_window_behind);
`endif

endmodule
