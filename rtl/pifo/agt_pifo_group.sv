// =============================================================================
// agt_pifo_group.sv : PIFO compare, select and shift, one group
// =============================================================================

module agt_pifo_group
  import agt_pkg::*;
  import agt_pifo_pkg::*;
#(
    parameter int unsigned SIZE = 16,
    parameter bit          HEAD = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_load,

    // Entries of this group
    input pifo_entry_t [SIZE-1:0] i_entry,
    input logic        [SIZE-1:0] i_valid,

    // Push key and class state of the slot
    input logic                      i_push_valid,
    input pifo_key_t                 i_push_key,
    input logic                      i_push_stale,
    input logic      [  VALUE_W-1:0] i_threshold,
    input logic      [NUM_CLASS-1:0] i_class_eligible,
    input logic      [NUM_CLASS-1:0] i_class_under_min,
    input logic      [NUM_CLASS-1:0] i_class_time,
    input logic      [NUM_CLASS-1:0] i_class_tag,

    // First eligible and first under-minimum eligible entry of the group
    output logic        o_el_found,
    output pifo_entry_t o_el_entry,
    output logic        o_el_stale,
    output logic        o_um_found,
    output pifo_entry_t o_um_entry,
    output logic        o_um_stale,

    // Second-level result for this group
    input logic              i_any_um,
    input logic              i_grp_sel,
    input logic              i_grp_before,
    input logic [PRIO_W-1:0] i_cand_prio,

    // Per-entry results for phase B
    output logic [SIZE-1:0] o_le,
    output logic [SIZE-1:0] o_pop_before,
    output logic            o_cand_le,

    // Neighbour entries for the shift
    input  logic        i_prev_le,
    input  pifo_entry_t i_prev_src,
    input  logic        i_prev_valid,
    input  logic        i_next_le,
    input  pifo_entry_t i_next_src,
    input  logic        i_next_valid,
    output pifo_entry_t o_first_src,
    output pifo_entry_t o_last_src,

    // Replace decision of the slot
    input logic                      i_pop_do,
    input logic                      i_push_do,
    input logic                      i_subst,
    input logic                      i_push_ahead,
    input pifo_entry_t               i_push_new,
    input logic        [VALUE_W-1:0] i_pop_value,

    // Next state of the entries
    output pifo_entry_t [SIZE-1:0] o_entry_nxt,
    output logic        [SIZE-1:0] o_valid_nxt
);

  logic [SIZE-1:0] le;
  logic [SIZE-1:0] stale;
  logic [SIZE-1:0] eligible;
  logic [SIZE-1:0] under_min;
  logic [SIZE-1:0] el_onehot;
  logic [SIZE-1:0] um_onehot;
  logic [SIZE-1:0] loc_onehot;
  logic [SIZE-1:0] pop_onehot;
  logic [SIZE-1:0] pop_before;
  logic [SIZE-1:0] raise_ok;

  // ---------------------------------------------------------------------------
  // Phase A: age and eligibility
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned idx = 0; idx < SIZE; idx++) begin
      logic [CLASS_W-1:0] cls;
      cls = i_entry[idx].list[LIST_W-1-:CLASS_W];
      stale[idx] = i_valid[idx] && i_class_time[cls] &&
          !serial_lt(i_threshold, i_entry[idx].rank.value);
      eligible[idx] = i_valid[idx] && i_class_eligible[cls];
      under_min[idx] = eligible[idx] && i_class_under_min[cls];
    end
  end

  // Entries of the priority of the chosen candidate that a raise may move.
  // Entries of a tag program keep their value.
  always_comb begin
    for (int unsigned idx = 0; idx < SIZE; idx++) begin
      raise_ok[idx] = (i_entry[idx].rank.prio_inv == i_cand_prio)
          && !i_class_tag[i_entry[idx].list[LIST_W-1-:CLASS_W]];
    end
  end

  // ---------------------------------------------------------------------------
  // Phase A: first-level find-first and candidates
  // ---------------------------------------------------------------------------
  // Only the one-hot form of the result is used
  /* verilator lint_off PINCONNECTEMPTY */
  agt_find_first #(
      .N(SIZE)
  ) u_el_first (
      .i_vec   (eligible),
      .o_found (o_el_found),
      .o_idx   (),
      .o_onehot(el_onehot)
  );

  agt_find_first #(
      .N(SIZE)
  ) u_um_first (
      .i_vec   (under_min),
      .o_found (o_um_found),
      .o_idx   (),
      .o_onehot(um_onehot)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    o_el_entry = '0;
    o_um_entry = '0;
    o_el_stale = 1'b0;
    o_um_stale = 1'b0;
    for (int unsigned idx = 0; idx < SIZE; idx++) begin
      o_el_entry = o_el_entry | ({$bits(pifo_entry_t) {el_onehot[idx]}} & i_entry[idx]);
      o_um_entry = o_um_entry | ({$bits(pifo_entry_t) {um_onehot[idx]}} & i_entry[idx]);
      o_el_stale = o_el_stale | (el_onehot[idx] & stale[idx]);
      o_um_stale = o_um_stale | (um_onehot[idx] & stale[idx]);
    end
  end

  // Pop position as one-hot and thermometer codes
  assign loc_onehot = i_any_um ? um_onehot : el_onehot;
  assign pop_onehot = i_grp_sel ? loc_onehot : '0;
  assign pop_before = i_grp_before ? '1 : i_grp_sel ? (loc_onehot - SIZE'(1)) : '0;

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  logic [SIZE-1:0] stale_r;
  logic [SIZE-1:0] pop_onehot_r;
  logic [SIZE-1:0] raise_ok_r;

  // Reset as well as loaded, because a reset cycle can fall in phase B and
  // the first slot after it reads them before phase A loads them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pop_before <= '0;
      stale_r      <= '0;
      pop_onehot_r <= '0;
      raise_ok_r   <= '0;
    end else if (i_load) begin
      o_pop_before <= pop_before;
      stale_r      <= stale;
      pop_onehot_r <= pop_onehot;
      raise_ok_r   <= raise_ok;
    end
  end

  // Each group holds its own copy of the push key, so that the key drives the
  // compares of this group only. Not reset, because every compare result is
  // gated by the valid bit of its entry.
  pifo_key_t push_key_r;
  logic      push_stale_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      push_key_r   <= i_push_key;
      push_stale_r <= i_push_stale;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase B: compare with the push key
  // ---------------------------------------------------------------------------
  // A stale push is compared as if clamped to the threshold. Clamped entries
  // of its priority then tie with it, so they count as at or ahead of it.
  always_comb begin
    for (int unsigned idx = 0; idx < SIZE; idx++) begin
      logic [CLASS_W-1:0] cls;
      logic               push_prio;
      cls = i_entry[idx].list[LIST_W-1-:CLASS_W];
      push_prio = (i_entry[idx].rank.prio_inv == push_key_r.rank.prio_inv);
      le[idx] = i_valid[idx] && (key_le(key_of(i_entry[idx], i_class_tag[cls]), push_key_r) ||
                                 (push_stale_r && stale_r[idx] && push_prio));
    end
  end

  assign o_le      = le;
  assign o_cand_le = |(pop_onehot_r & o_le);

  // ---------------------------------------------------------------------------
  // Phase B: raise and clamp
  // ---------------------------------------------------------------------------
  pifo_entry_t [SIZE-1:0] src;

  always_comb begin
    for (int unsigned idx = 0; idx < SIZE; idx++) begin
      src[idx] = i_entry[idx];
      if (i_pop_do && o_pop_before[idx] && raise_ok_r[idx]) begin
        src[idx].rank.value = i_pop_value;
      end else if (stale_r[idx]) begin
        src[idx].rank.value = i_threshold;
      end
    end
  end

  assign o_first_src = src[0];
  assign o_last_src  = src[SIZE-1];

  // ---------------------------------------------------------------------------
  // Phase B: shift
  // ---------------------------------------------------------------------------
  // Insert at the first entry behind the push key, or one earlier when the
  // popped entry sits ahead of it. HEAD is a parameter, not a port, so that
  // synthesis removes the shift down into the first entry of the head group,
  // whose select would be a constant net that the layout resizer skips.
  always_comb begin
    for (int unsigned idx = 0; idx < SIZE; idx++) begin
      logic        le_prev;
      logic        le_next;
      pifo_entry_t prev_src;
      pifo_entry_t next_src;
      logic        prev_valid;
      logic        next_valid;
      logic        sel_push;
      logic        sel_up;
      logic        sel_down;

      le_prev    = (idx == 0) ? (HEAD || i_prev_le) : o_le[(idx+SIZE-1)%SIZE];
      le_next    = (idx == SIZE - 1) ? i_next_le : o_le[(idx+1)%SIZE];
      prev_src   = (idx == 0) ? i_prev_src : src[(idx+SIZE-1)%SIZE];
      next_src   = (idx == SIZE - 1) ? i_next_src : src[(idx+1)%SIZE];
      prev_valid = (idx == 0) ? i_prev_valid : i_valid[(idx+SIZE-1)%SIZE];
      next_valid = (idx == SIZE - 1) ? i_next_valid : i_valid[(idx+1)%SIZE];

      if (i_subst) begin
        sel_push = pop_onehot_r[idx];
      end else if (!i_pop_do || i_push_ahead) begin
        sel_push = i_push_do && !o_le[idx] && le_prev;
      end else begin
        sel_push = i_push_do && o_le[idx] && !le_next;
      end
      sel_up = i_pop_do && !i_subst && !o_pop_before[idx]
          && (!i_push_do || (!i_push_ahead && le_next));
      sel_down = i_push_do && !i_subst && !le_prev
          && (!i_pop_do || (i_push_ahead && (o_pop_before[idx] || pop_onehot_r[idx])));

      o_entry_nxt[idx] = src[idx];
      o_valid_nxt[idx] = i_valid[idx];
      if (sel_push) begin
        o_entry_nxt[idx] = i_push_new;
        o_valid_nxt[idx] = 1'b1;
      end else if (sel_up) begin
        o_entry_nxt[idx] = next_src;
        o_valid_nxt[idx] = next_valid;
      end else if (sel_down) begin
        o_entry_nxt[idx] = prev_src;
        o_valid_nxt[idx] = prev_valid;
      end
    end
  end

`ifndef SYNTHESIS
  ap_pop_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pop_onehot_r));
  ap_pop_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_pop_before + SIZE'(1)) & o_pop_before) == '0);
  logic push_valid_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      push_valid_r <= i_push_valid;
    end
  end

  // The compare results of a sorted group form a prefix
  ap_le_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_load && push_valid_r |-> (((le + SIZE'(1)) & le) == '0));
`endif

endmodule
