// =============================================================================
// agt_pifo.sv : sorted register array of tier lists
// =============================================================================

module agt_pifo
  import agt_pkg::*;
  import agt_pifo_pkg::*;
#(
    parameter int unsigned ENTRIES = 256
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

    // Virtual time of every class, for the tag window
    input logic [NUM_CLASS-1:0][VALUE_W-1:0] i_vtime,

    // Status
    output logic [$clog2(ENTRIES+1)-1:0] o_count
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned LOG2_ENTRIES = $clog2(ENTRIES);
  localparam int unsigned GRP_SIZE = 1 << ((LOG2_ENTRIES + 1) / 2);
  localparam int unsigned NUM_GRP = ENTRIES / GRP_SIZE;
  localparam int unsigned CNT_W = $clog2(ENTRIES + 1);

  if ((1 << LOG2_ENTRIES) != ENTRIES || ENTRIES < 4) begin : g_bad_size
    $error("agt_pifo: ENTRIES must be a power of two, at least 4");
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  pifo_phase_e                 phase_r;
  pifo_entry_t [  ENTRIES-1:0] entry_r;
  logic        [  ENTRIES-1:0] valid_r;
  logic        [    CNT_W-1:0] count_r;

  // Slot inputs, sampled in the last cycle of the previous slot
  logic        [NUM_CLASS-1:0] class_eligible_r;
  logic        [NUM_CLASS-1:0] class_under_min_r;
  logic        [NUM_CLASS-1:0] class_time_r;
  logic        [NUM_CLASS-1:0] class_tag_r;
  logic                        pop_ok_r;
  logic        [  VALUE_W-1:0] threshold_r;

  // Push, sampled in phase A
  logic                        push_valid_r;
  pifo_entry_t                 push_r;
  logic                        push_eligible_r;
  logic                        push_under_min_r;
  logic                        push_tag_r;

  // ---------------------------------------------------------------------------
  // Phase A: push key
  // ---------------------------------------------------------------------------
  // Formed below the push state, with its tag taken against the window of
  // its class
  logic        [  CLASS_W-1:0] push_class;
  logic                        push_stale;
  window_e                     push_side;
  pifo_entry_t                 push_windowed;
  pifo_key_t                   push_key;
  pifo_entry_t                 push_clamped;

  assign push_class = i_push.list[LIST_W-1-:CLASS_W];

  // ---------------------------------------------------------------------------
  // Groups
  // ---------------------------------------------------------------------------
  // Each group selects over its entries and registers the push key in phase
  // A, and compares the key with its entries and shifts them in phase B. The
  // compare is left to phase B because the window makes the key late in
  // phase A. The second-level select and the replace decision below join the
  // groups.
  logic        [NUM_GRP-1:0]               grp_el_found;
  pifo_entry_t [NUM_GRP-1:0]               grp_el_entry;
  logic        [NUM_GRP-1:0]               grp_el_stale;
  logic        [NUM_GRP-1:0]               grp_um_found;
  pifo_entry_t [NUM_GRP-1:0]               grp_um_entry;
  logic        [NUM_GRP-1:0]               grp_um_stale;
  logic        [NUM_GRP-1:0][GRP_SIZE-1:0] grp_le;
  logic        [NUM_GRP-1:0][GRP_SIZE-1:0] grp_pop_before;
  logic        [NUM_GRP-1:0]               grp_cand_le;
  pifo_entry_t [NUM_GRP-1:0]               grp_first_src;
  pifo_entry_t [NUM_GRP-1:0]               grp_last_src;
  pifo_entry_t [NUM_GRP-1:0][GRP_SIZE-1:0] grp_entry_nxt;
  logic        [NUM_GRP-1:0][GRP_SIZE-1:0] grp_valid_nxt;

  logic                                    any_el;
  logic                                    any_um;
  logic        [NUM_GRP-1:0]               el_grp_onehot;
  logic        [NUM_GRP-1:0]               um_grp_onehot;
  logic        [NUM_GRP-1:0]               sel_grp_onehot;
  logic        [NUM_GRP-1:0]               sel_grp_before;
  pifo_entry_t                             cand_entry;
  logic                                    cand_stale;
  pifo_entry_t                             cand_entry_r;
  rank_t                                   pop_rank;

  logic                                    phase_b;
  logic                                    pop_do;
  logic                                    push_do;
  logic                                    push_ahead;
  logic                                    subst;
  pifo_entry_t                             push_new;

  assign phase_b = (phase_r == PHASE_B);

  for (genvar grp = 0; grp < NUM_GRP; grp++) begin : g_grp
    localparam int unsigned PREV = (grp == 0) ? 0 : grp - 1;
    localparam int unsigned NEXT = (grp == NUM_GRP - 1) ? grp : grp + 1;
    localparam bit HEAD = (grp == 0);
    localparam bit TAIL = (grp == NUM_GRP - 1);

    agt_pifo_group #(
        .SIZE(GRP_SIZE),
        .HEAD(HEAD)
    ) u_group (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_load           (!phase_b),
        .i_entry          (entry_r[grp*GRP_SIZE+:GRP_SIZE]),
        .i_valid          (valid_r[grp*GRP_SIZE+:GRP_SIZE]),
        .i_push_valid     (i_push_valid),
        .i_push_key       (push_key),
        .i_push_stale     (push_stale),
        .i_threshold      (threshold_r),
        .i_class_eligible (class_eligible_r),
        .i_class_under_min(class_under_min_r),
        .i_class_time     (class_time_r),
        .i_class_tag      (class_tag_r),
        .o_el_found       (grp_el_found[grp]),
        .o_el_entry       (grp_el_entry[grp]),
        .o_el_stale       (grp_el_stale[grp]),
        .o_um_found       (grp_um_found[grp]),
        .o_um_entry       (grp_um_entry[grp]),
        .o_um_stale       (grp_um_stale[grp]),
        .i_any_um         (any_um),
        .i_grp_sel        (sel_grp_onehot[grp]),
        .i_grp_before     (sel_grp_before[grp]),
        .i_cand_prio      (cand_entry.rank.prio_inv),
        .o_le             (grp_le[grp]),
        .o_pop_before     (grp_pop_before[grp]),
        .o_cand_le        (grp_cand_le[grp]),
        .i_prev_le        (grp_le[PREV][GRP_SIZE-1]),
        .i_prev_src       (grp_last_src[PREV]),
        .i_prev_valid     (valid_r[PREV*GRP_SIZE+GRP_SIZE-1]),
        .i_next_le        (!TAIL && grp_le[NEXT][0]),
        .i_next_src       (TAIL ? grp_last_src[grp] : grp_first_src[NEXT]),
        .i_next_valid     (!TAIL && valid_r[NEXT*GRP_SIZE]),
        .o_first_src      (grp_first_src[grp]),
        .o_last_src       (grp_last_src[grp]),
        .i_pop_do         (pop_do),
        .i_push_do        (push_do),
        .i_subst          (subst),
        .i_push_ahead     (push_ahead),
        .i_push_new       (push_new),
        .i_pop_value      (pop_rank.value),
        .o_entry_nxt      (grp_entry_nxt[grp]),
        .o_valid_nxt      (grp_valid_nxt[grp])
    );
  end

  // Push state for phase B
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_valid_r <= 1'b0;
    end else if (!phase_b) begin
      push_valid_r <= i_push_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!phase_b) begin
      push_r           <= push_clamped;
      push_eligible_r  <= class_eligible_r[push_class];
      push_under_min_r <= class_eligible_r[push_class] && class_under_min_r[push_class];
      push_tag_r       <= class_tag_r[push_class];
    end
  end

  // ---------------------------------------------------------------------------
  // Phase A: push key, tag window and age clamp
  // ---------------------------------------------------------------------------
  assign push_stale = class_time_r[push_class] && !serial_lt(threshold_r, i_push.rank.value);

  // V and the window edges of every class for the slot
  logic [NUM_CLASS-1:0][VALUE_W-1:0] vtime_r;
  logic [NUM_CLASS-1:0][VALUE_W-1:0] vtime_ahead_r;
  logic [NUM_CLASS-1:0][VALUE_W-1:0] vtime_behind_r;

  assign push_side = window_side(i_push.rank.value, vtime_r[push_class]);

  always_comb begin
    push_windowed = i_push;
    if (class_tag_r[push_class]) begin
      case (push_side)
        WINDOW_AHEAD:  push_windowed.rank.value = vtime_ahead_r[push_class];
        WINDOW_BEHIND: push_windowed.rank.value = vtime_behind_r[push_class];
        default:       push_windowed.rank.value = i_push.rank.value;
      endcase
    end
  end

  assign push_key = key_of(push_windowed, class_tag_r[push_class]);

  // Age clamp, for time programs only, so never together with the window
  always_comb begin
    push_clamped = push_windowed;
    if (push_stale) begin
      push_clamped.rank.value = threshold_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase A: second-level select
  // ---------------------------------------------------------------------------
  // The selection does not depend on the push key, so it is made in phase A
  // and only its compare with the push key is left to phase B.
  /* verilator lint_off PINCONNECTEMPTY */
  agt_find_first #(
      .N(NUM_GRP)
  ) u_el_grp_first (
      .i_vec   (grp_el_found),
      .o_found (any_el),
      .o_idx   (),
      .o_onehot(el_grp_onehot)
  );

  agt_find_first #(
      .N(NUM_GRP)
  ) u_um_grp_first (
      .i_vec   (grp_um_found),
      .o_found (any_um),
      .o_idx   (),
      .o_onehot(um_grp_onehot)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // An eligible entry of an under-minimum class wins over the first eligible
  assign sel_grp_onehot = any_um ? um_grp_onehot : el_grp_onehot;
  assign sel_grp_before = sel_grp_onehot - NUM_GRP'(1);

  always_comb begin
    cand_entry = '0;
    cand_stale = 1'b0;
    for (int unsigned grp = 0; grp < NUM_GRP; grp++) begin
      if (any_um) begin
        cand_entry = cand_entry | ({$bits(pifo_entry_t) {um_grp_onehot[grp]}} & grp_um_entry[grp]);
        cand_stale = cand_stale | (um_grp_onehot[grp] & grp_um_stale[grp]);
      end else begin
        cand_entry = cand_entry | ({$bits(pifo_entry_t) {el_grp_onehot[grp]}} & grp_el_entry[grp]);
        cand_stale = cand_stale | (el_grp_onehot[grp] & grp_el_stale[grp]);
      end
    end
  end

  // Selection registers
  logic any_el_r;
  logic any_um_r;
  logic cand_stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_el_r <= 1'b0;
      any_um_r <= 1'b0;
    end else if (!phase_b) begin
      any_el_r <= any_el;
      any_um_r <= any_um;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!phase_b) begin
      cand_entry_r <= cand_entry;
      cand_stale_r <= cand_stale;
    end
  end

  always_comb begin
    pop_rank = cand_entry_r.rank;
    if (cand_stale_r) begin
      pop_rank.value = threshold_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase B: replace decision
  // ---------------------------------------------------------------------------
  logic                      cand_le;
  logic                      bypass;
  logic                      bypass_do;
  logic        [ENTRIES-1:0] pop_before;
  pifo_entry_t [ENTRIES-1:0] entry_nxt;
  logic        [ENTRIES-1:0] valid_nxt;

  assign cand_le    = |grp_cand_le;
  assign pop_before = grp_pop_before;
  assign entry_nxt  = grp_entry_nxt;
  assign valid_nxt  = grp_valid_nxt;

  // The push key is popped itself when the selection over the array and the
  // push key together picks it. It lands behind entries of an equal key. The
  // candidate is the first under-minimum entry when there is one, so its
  // compare stands for the compare of whichever candidate the rule needs.
  always_comb begin
    if (push_under_min_r) begin
      bypass = !any_um_r || !cand_le;
    end else begin
      bypass = !any_um_r && (!any_el_r || !cand_le);
    end
    bypass = bypass && push_valid_r && push_eligible_r;
  end

  assign bypass_do = phase_b && pop_ok_r && bypass;
  assign pop_do = phase_b && pop_ok_r && !bypass && any_el_r;
  assign push_do    = phase_b && push_valid_r && !bypass_do
                      && ((count_r != CNT_W'(ENTRIES)) || pop_do);
  assign push_ahead = !cand_le;

  // A push of the popped priority that lands ahead of the popped entry takes
  // its value and its place, because the entries ahead of it are raised. Tag
  // programs are never raised, because a raised entry would keep its own
  // list as the tie and could pass an entry behind the popped one.
  assign subst = pop_do && push_do && !push_tag_r
                 && (push_r.rank.prio_inv == cand_entry_r.rank.prio_inv) && push_ahead;

  always_comb begin
    push_new = push_r;
    if (subst) begin
      push_new.rank.value = pop_rank.value;
    end
  end

  // ---------------------------------------------------------------------------
  // Charge hold
  // ---------------------------------------------------------------------------
  // The shaper and budget flags of this cycle include every earlier pop but
  // not this one. A class or the port within one packet of its limit, or the
  // budget one beat short of its lead, is held for the next slot, by when
  // this pop's charge has reached the flags.
  logic [NUM_CLASS-1:0] pop_class;
  logic [NUM_CLASS-1:0] class_hold;
  logic                 port_hold;

  always_comb begin
    pop_class = '0;
    pop_class[o_pop.list[LIST_W-1-:CLASS_W]] = o_pop_valid;
  end

  assign class_hold = i_class_max_short | (i_class_max_near & pop_class);
  assign port_hold  = i_port_max_short || ((i_port_max_near || i_budget_near) && o_pop_valid);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r           <= PHASE_A;
      valid_r           <= '0;
      count_r           <= '0;
      class_eligible_r  <= '0;
      class_under_min_r <= '0;
      class_time_r      <= '0;
      class_tag_r       <= '0;
      pop_ok_r          <= 1'b0;
      threshold_r       <= '0;
    end else begin
      phase_r <= phase_b ? PHASE_A : PHASE_B;
      if (phase_b) begin
        valid_r           <= valid_nxt;
        count_r           <= count_r + CNT_W'(push_do) - CNT_W'(pop_do);
        class_eligible_r  <= ~i_class_paused & ~i_class_over_max & ~class_hold;
        class_under_min_r <= i_class_under_min;
        pop_ok_r          <= i_pop_ready && i_budget_ok && !i_port_over_max && !port_hold;
        threshold_r       <= age_threshold(i_now);
        for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
          class_time_r[cls] <= (i_class_cfg[cls].prog == RANK_ARRIVAL)
                               || (i_class_cfg[cls].prog == RANK_PACING);
          class_tag_r[cls] <= is_tag_prog(i_class_cfg[cls].prog);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_b) begin
      entry_r <= entry_nxt;
    end
  end

  // Not reset, because no class is on a tag program in the first slot
  always_ff @(posedge i_clk) begin
    if (phase_b) begin
      for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
        vtime_r[cls]        <= i_vtime[cls];
        vtime_ahead_r[cls]  <= window_ahead_edge(i_vtime[cls]);
        vtime_behind_r[cls] <= window_behind_edge(i_vtime[cls]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_push_ready = push_valid_r && (bypass_do || push_do);
  assign o_pop_valid  = bypass_do || pop_do;
  assign o_pop        = bypass_do ? push_r : '{rank: pop_rank, list: cand_entry_r.list};
  assign o_slot_end   = phase_b;
  assign o_count      = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [MAX_LISTS-1:0] list_seen;
  logic                 list_dup;
  logic [    CNT_W-1:0] valid_count;
  logic [  ENTRIES-1:0] sorted_ok;
  logic [  VALUE_W-1:0] push_past_edge;

  always_comb begin
    list_seen   = '0;
    list_dup    = 1'b0;
    valid_count = '0;
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      if (valid_r[idx]) begin
        list_dup                     = list_dup | list_seen[entry_r[idx].list];
        list_seen[entry_r[idx].list] = 1'b1;
        valid_count                  = valid_count + CNT_W'(1);
      end
    end
  end

  // One flag per neighbour pair, so one assertion covers the whole array
  always_comb begin
    sorted_ok = '1;
    for (int unsigned idx = 0; idx + 1 < ENTRIES; idx++) begin
      sorted_ok[idx] = !valid_r[idx+1] || key_le(
        key_of(
          entry_r[idx], class_tag_r[entry_r[idx].list[LIST_W-1-:CLASS_W]]
        ),
        key_of(
          entry_r[idx+1], class_tag_r[entry_r[idx+1].list[LIST_W-1-:CLASS_W]])
      );
    end
  end

  // A tag taken is at most 2^30 behind V and less than 2^29 ahead of it
  assign push_past_edge = push_r.rank.value - vtime_r[push_r.list[LIST_W-1-:CLASS_W]]
                          + (VALUE_W'(1) << WINDOW_BEHIND_LOG2);

  ap_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &sorted_ok);
  ap_valid_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((valid_r + ENTRIES'(1)) & valid_r) == '0);
  ap_one_entry_per_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !list_dup);
  ap_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_count == count_r);
  ap_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= ENTRIES);
  ap_push_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push_valid && !o_push_ready |=> i_push_valid && $stable(
      i_push
  ));
  ap_pop_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop_valid |-> phase_b && pop_ok_r);
  ap_push_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_push_ready |-> phase_b && i_push_valid);
  ap_pop_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_valid |-> class_eligible_r[o_pop.list[LIST_W-1-:CLASS_W]]);
  ap_hold_after_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_valid && i_class_max_near[o_pop.list[LIST_W-1-:CLASS_W]] |=> ##1
    !(o_pop_valid && (o_pop.list[LIST_W-1-:CLASS_W] == $past(
      o_pop.list[LIST_W-1-:CLASS_W], 2
  ))));
  ap_pop_behind_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_do |-> (pop_before & ~valid_r) == '0);
  ap_one_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bypass_do && (pop_do || push_do)));
  ap_push_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_push_ready && push_tag_r |-> push_past_edge < (VALUE_W'(3) << WINDOW_AHEAD_LOG2));
`endif

endmodule
