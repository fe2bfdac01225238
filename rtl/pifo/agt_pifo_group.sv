// =============================================================================
// agt_pifo_group.sv : PIFO compare and first-level select, one group
// =============================================================================

module agt_pifo_group
  import agt_pkg::*;
  import agt_pifo_pkg::*;
#(
    parameter int unsigned SIZE = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_load,

    // Entries of this group
    input pifo_entry_t [SIZE-1:0] i_entry,
    input logic        [SIZE-1:0] i_valid,

    // Push key and class state of the slot
    input logic                  i_push_valid,
    input rank_t                 i_push_rank,
    input logic                  i_push_stale,
    input logic  [  VALUE_W-1:0] i_threshold,
    input logic  [NUM_CLASS-1:0] i_class_eligible,
    input logic  [NUM_CLASS-1:0] i_class_under_min,
    input logic  [NUM_CLASS-1:0] i_class_time,

    // Registered per-entry results
    output logic [SIZE-1:0] o_le,
    output logic [SIZE-1:0] o_stale,

    // Registered first eligible entry
    output logic                   o_el_found,
    output logic        [SIZE-1:0] o_el_onehot,
    output pifo_entry_t            o_el_entry,
    output logic                   o_el_stale,
    output logic                   o_el_le,

    // Registered first under-minimum eligible entry
    output logic                   o_um_found,
    output logic        [SIZE-1:0] o_um_onehot,
    output pifo_entry_t            o_um_entry,
    output logic                   o_um_stale,
    output logic                   o_um_le
);

  logic        [SIZE-1:0] le;
  logic        [SIZE-1:0] stale;
  logic        [SIZE-1:0] eligible;
  logic        [SIZE-1:0] under_min;
  logic                   el_found;
  logic        [SIZE-1:0] el_onehot;
  logic                   um_found;
  logic        [SIZE-1:0] um_onehot;
  pifo_entry_t            el_entry;
  pifo_entry_t            um_entry;
  logic                   el_stale;
  logic                   um_stale;
  logic                   el_le;
  logic                   um_le;

  // ---------------------------------------------------------------------------
  // Per-entry compare, age and eligibility
  // ---------------------------------------------------------------------------
  // A stale push is compared as if clamped to the threshold. Clamped entries
  // of its priority then tie with it, so they count as at or ahead of it.
  always_comb begin
    for (int unsigned idx = 0; idx < SIZE; idx++) begin
      logic [CLASS_W-1:0] cls;
      logic               same_prio;
      cls = i_entry[idx].list[LIST_W-1-:CLASS_W];
      same_prio = (i_entry[idx].rank.prio_inv == i_push_rank.prio_inv);
      stale[idx] = i_valid[idx] && i_class_time[cls] &&
          !serial_lt(i_threshold, i_entry[idx].rank.value);
      le[idx] = i_valid[idx] &&
          (key_le(i_entry[idx].rank, i_push_rank) || (i_push_stale && stale[idx] && same_prio));
      eligible[idx] = i_valid[idx] && i_class_eligible[cls];
      under_min[idx] = eligible[idx] && i_class_under_min[cls];
    end
  end

  // ---------------------------------------------------------------------------
  // First-level find-first
  // ---------------------------------------------------------------------------
  // Only the one-hot form of the result is used
  /* verilator lint_off PINCONNECTEMPTY */
  agt_find_first #(
      .N(SIZE)
  ) u_el_first (
      .i_vec   (eligible),
      .o_found (el_found),
      .o_idx   (),
      .o_onehot(el_onehot)
  );

  agt_find_first #(
      .N(SIZE)
  ) u_um_first (
      .i_vec   (under_min),
      .o_found (um_found),
      .o_idx   (),
      .o_onehot(um_onehot)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Candidate muxes
  always_comb begin
    el_entry = '0;
    um_entry = '0;
    el_stale = 1'b0;
    um_stale = 1'b0;
    el_le    = 1'b0;
    um_le    = 1'b0;
    for (int unsigned idx = 0; idx < SIZE; idx++) begin
      el_entry = el_entry | ({$bits(pifo_entry_t){el_onehot[idx]}} & i_entry[idx]);
      um_entry = um_entry | ({$bits(pifo_entry_t){um_onehot[idx]}} & i_entry[idx]);
      el_stale = el_stale | (el_onehot[idx] & stale[idx]);
      um_stale = um_stale | (um_onehot[idx] & stale[idx]);
      el_le    = el_le | (el_onehot[idx] & le[idx]);
      um_le    = um_le | (um_onehot[idx] & le[idx]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_el_found <= 1'b0;
      o_um_found <= 1'b0;
    end else if (i_load) begin
      o_el_found <= el_found;
      o_um_found <= um_found;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      o_le        <= le;
      o_stale     <= stale;
      o_el_onehot <= el_onehot;
      o_um_onehot <= um_onehot;
      o_el_entry  <= el_entry;
      o_um_entry  <= um_entry;
      o_el_stale  <= el_stale;
      o_um_stale  <= um_stale;
      o_el_le     <= el_le;
      o_um_le     <= um_le;
    end
  end

`ifndef SYNTHESIS
  ap_el_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_el_onehot));
  ap_um_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_um_onehot));
  ap_um_in_el :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_um_found |-> o_el_found);
  // The compare results of a sorted group form a prefix
  ap_le_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load && i_push_valid |-> (((le + SIZE'(1)) & le) == '0));
`endif

endmodule
