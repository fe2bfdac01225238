// =============================================================================
// agt_pifo_cover.sv : PIFO cover points, bound into agt_pifo
// =============================================================================

module agt_pifo_cover
  import agt_pkg::*;
#(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned CNT_W   = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ports of agt_pifo
    input logic                       i_push_valid,
    input pifo_entry_t                i_push,
    input logic                       o_push_ready,
    input logic                       o_pop_valid,
    input pifo_entry_t                o_pop,
    input logic                       o_slot_end,
    input logic       [NUM_CLASS-1:0] i_class_paused,
    input logic       [NUM_CLASS-1:0] i_class_over_max,
    input logic       [NUM_CLASS-1:0] i_class_under_min,
    input logic                       i_port_over_max,
    input class_cfg_t [NUM_CLASS-1:0] i_class_cfg,
    input logic       [    CNT_W-1:0] o_count,

    // Array and phase B decision
    input pifo_entry_t [ENTRIES-1:0] entry_r,
    input logic        [ENTRIES-1:0] valid_r,
    input logic        [ENTRIES-1:0] pop_before,
    input pifo_entry_t               cand_entry,
    input logic                      pop_do,
    input logic                      push_do,
    input logic                      subst,

    // Push of phase B and the virtual time of the slot
    input pifo_entry_t                              push_r,
    input logic                                     push_tag_r,
    input logic        [NUM_CLASS-1:0][VALUE_W-1:0] vtime_r
);

  // ---------------------------------------------------------------------------
  // Terms
  // ---------------------------------------------------------------------------
  function automatic logic [CLASS_W-1:0] class_of(input logic [LIST_W-1:0] list);
    return list[LIST_W-1-:CLASS_W];
  endfunction

  function automatic logic is_time_prog(input rank_prog_e prog);
    return (prog == RANK_ARRIVAL) || (prog == RANK_PACING);
  endfunction

  logic bypass;
  logic replace;
  logic raise;
  logic full;
  logic head_paused;
  logic shared_blocked;
  logic [VALUE_W-1:0] push_lead;
  logic window_ahead;
  logic window_behind;

  assign bypass  = o_pop_valid && o_push_ready && (o_pop.list == i_push.list);
  assign replace = o_pop_valid && o_push_ready && (o_pop.list != i_push.list);
  assign full    = (32'(o_count) == ENTRIES);

  // An entry ahead of the popped one, of its priority, takes a new value
  always_comb begin
    raise = 1'b0;
    for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
      if (valid_r[idx] && pop_before[idx]
          && (entry_r[idx].rank.prio_inv == cand_entry.rank.prio_inv)
          && (entry_r[idx].rank.value != o_pop.rank.value)) begin
        raise = 1'b1;
      end
    end
  end

  assign head_paused = valid_r[0] && i_class_paused[class_of(entry_r[0].list)];

  // A time-program class is popped while a paused class shares its priority
  always_comb begin
    logic [CLASS_W-1:0] cls;
    cls = class_of(o_pop.list);
    shared_blocked = 1'b0;
    for (int unsigned other = 0; other < NUM_CLASS; other++) begin
      if (CLASS_W'(other) != cls && i_class_paused[other]
          && i_class_cfg[other].prio == i_class_cfg[cls].prio) begin
        shared_blocked = o_pop_valid && is_time_prog(i_class_cfg[cls].prog);
      end
    end
  end

  // A push of a tag class taken with its tag 2^29 or more ahead of V, or
  // more than 2^30 behind it. The push is stable from phase A, so its tag is
  // the one before the window.
  assign push_lead     = i_push.rank.value - vtime_r[class_of(push_r.list)];
  assign window_ahead  = o_push_ready && push_tag_r && (push_lead >= 32'h2000_0000)
                         && (push_lead < 32'h8000_0000);
  assign window_behind = o_push_ready && push_tag_r && (push_lead >= 32'h8000_0000)
                         && (push_lead < 32'hC000_0000);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bypass);
  cp_replace_raise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) replace && pop_do && push_do && raise);
  cp_replace_no_raise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) replace && pop_do && push_do && !raise);
  cp_replace_subst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) replace && subst);
  cp_pop_raise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pop_do && !push_do && raise);
  cp_push_full_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slot_end && i_push_valid && !o_push_ready && full);
  cp_push_full_replace :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) replace && full);
  cp_head_paused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) head_paused && o_pop_valid);
  cp_shared_prio_blocked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) shared_blocked);
  cp_under_min_pop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_valid && i_class_under_min[class_of(o_pop.list)]);
  cp_class_over_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_class_over_max != '0);
  cp_port_over_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_port_over_max);
  cp_window_ahead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) window_ahead);
  cp_window_behind :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) window_behind);

endmodule

bind agt_pifo agt_pifo_cover #(
    .ENTRIES(ENTRIES),
    .CNT_W  ($clog2(ENTRIES + 1))
) u_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_push_valid     (i_push_valid),
    .i_push           (i_push),
    .o_push_ready     (o_push_ready),
    .o_pop_valid      (o_pop_valid),
    .o_pop            (o_pop),
    .o_slot_end       (o_slot_end),
    .i_class_paused   (i_class_paused),
    .i_class_over_max (i_class_over_max),
    .i_class_under_min(i_class_under_min),
    .i_port_over_max  (i_port_over_max),
    .i_class_cfg      (i_class_cfg),
    .o_count          (o_count),
    .entry_r          (entry_r),
    .valid_r          (valid_r),
    .pop_before       (pop_before),
    .cand_entry       (cand_entry_r),
    .pop_do           (pop_do),
    .push_do          (push_do),
    .subst            (subst),
    .push_r           (push_r),
    .push_tag_r       (push_tag_r),
    .vtime_r          (vtime_r)
);
