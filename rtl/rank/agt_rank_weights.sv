// =============================================================================
// agt_rank_weights.sv : inverse tier weight table
// =============================================================================

module agt_rank_weights
  import agt_pkg::*;
#(
    parameter int unsigned TIERS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Writes from the register block
    input logic                i_wr_valid,
    input logic [  LIST_W-1:0] i_wr_list,
    input logic [WEIGHT_W-1:0] i_wr_value,

    // Register reads
    input  logic [  LIST_W-1:0] i_rd_list,
    output logic [WEIGHT_W-1:0] o_rd_value,

    // Weight of a popped list as at its decision
    input  logic [  LIST_W-1:0] i_pop_list,
    output logic [WEIGHT_W-1:0] o_pop_value,

    // Table, indexed by list {class, tier}
    output logic [MAX_LISTS-1:0][WEIGHT_W-1:0] o_inv_weight
);

  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = WEIGHT_W'(1);

  logic [NUM_CLASS-1:0][TIERS-1:0][WEIGHT_W-1:0] weight_r;
  logic [WEIGHT_W-1:0] rd_value_r;

  logic [CLASS_W-1:0] wr_cls;
  logic [TIER_W-1:0] wr_tier;

  assign wr_cls  = i_wr_list[LIST_W-1:TIER_W];
  assign wr_tier = i_wr_list[TIER_W-1:0];

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  // Only TIERS weights per class are stored, the rest read as the reset value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned c = 0; c < NUM_CLASS; c++) begin
        for (int unsigned t = 0; t < TIERS; t++) begin
          weight_r[c][t] <= WEIGHT_RESET;
        end
      end
    end else if (i_wr_valid && (32'(wr_tier) < TIERS)) begin
      weight_r[wr_cls][wr_tier] <= i_wr_value;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASS; c++) begin
      for (int unsigned t = 0; t < MAX_TIERS; t++) begin
        if (t < TIERS) begin
          o_inv_weight[c*MAX_TIERS+t] = weight_r[c][t];
        end else begin
          o_inv_weight[c*MAX_TIERS+t] = WEIGHT_RESET;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register read
  // ---------------------------------------------------------------------------
  // The index is held from the address phase of the access, so the value is
  // registered here and is ready when the register block returns it.
  always_ff @(posedge i_clk) begin
    rd_value_r <= o_inv_weight[i_rd_list];
  end

  assign o_rd_value = rd_value_r;

  // ---------------------------------------------------------------------------
  // Weight at the decision
  // ---------------------------------------------------------------------------
  // A pop event arrives two cycles after its decision, and a write is used by
  // decisions from the next cycle on. The old values of the writes of the
  // last two cycles are kept and given back for a pop of their list, the
  // older write last so that its old value wins.
  localparam int unsigned UNDO_DEPTH = 2;

  logic [UNDO_DEPTH-1:0]               undo_valid_r;
  logic [UNDO_DEPTH-1:0][  LIST_W-1:0] undo_list_r;
  logic [UNDO_DEPTH-1:0][WEIGHT_W-1:0] undo_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      undo_valid_r <= '0;
    end else begin
      undo_valid_r <= {undo_valid_r[UNDO_DEPTH-2:0], i_wr_valid && (32'(wr_tier) < TIERS)};
    end
  end

  always_ff @(posedge i_clk) begin
    undo_list_r  <= {undo_list_r[UNDO_DEPTH-2:0], i_wr_list};
    undo_value_r <= {undo_value_r[UNDO_DEPTH-2:0], o_inv_weight[i_wr_list]};
  end

  always_comb begin
    o_pop_value = o_inv_weight[i_pop_list];
    for (int unsigned age = 0; age < UNDO_DEPTH; age++) begin
      if (undo_valid_r[age] && (undo_list_r[age] == i_pop_list)) begin
        o_pop_value = undo_value_r[age];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Table as it stood two cycles ago, every entry 1 after reset
  logic [MAX_LISTS-1:0][WEIGHT_W-1:0] table_late_r[UNDO_DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_late_r[0] <= {MAX_LISTS{WEIGHT_RESET}};
      table_late_r[1] <= {MAX_LISTS{WEIGHT_RESET}};
    end else begin
      table_late_r[0] <= o_inv_weight;
      table_late_r[1] <= table_late_r[0];
    end
  end

  ap_pop_at_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pop_value == table_late_r[UNDO_DEPTH-1][i_pop_list]);
  ap_write_tier_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> 32'(wr_tier) < TIERS);
  ap_write_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |=> o_inv_weight[$past(
      i_wr_list
  )] == $past(
      i_wr_value
  ));
`endif

endmodule
