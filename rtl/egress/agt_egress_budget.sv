// =============================================================================
// agt_egress_budget.sv : beat budget for decided but unsent work
// =============================================================================

module agt_egress_budget
  import agt_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_pop_valid,
    input  logic [LEN_W-1:0] i_pop_len,
    input  logic             i_refund_valid,
    input  logic [LEN_W-1:0] i_refund_charged_len,
    input  logic [LEN_W-1:0] i_refund_actual_len,
    input  logic             i_beat_sent,
    output logic             o_budget_ok
);

  typedef logic signed [BUDGET_W-1:0] budget_t;
  typedef logic signed [BUDGET_W+1:0] sum_t;

  budget_t budget_r;
  budget_t charge_r;
  budget_t refund_r;
  logic    sent_r;
  budget_t charge_nxt;
  budget_t refund_nxt;
  sum_t    budget_sum;

  // ---------------------------------------------------------------------------
  // Event stage
  // ---------------------------------------------------------------------------
  always_comb begin
    charge_nxt = '0;
    refund_nxt = '0;
    if (i_pop_valid) begin
      charge_nxt = budget_t'(len_beats(i_pop_len));
    end
    if (i_refund_valid) begin
      refund_nxt = budget_t'(len_beats(i_refund_charged_len)) -
          budget_t'(len_beats(i_refund_actual_len));
    end
  end

  // ---------------------------------------------------------------------------
  // Budget
  // ---------------------------------------------------------------------------
  assign budget_sum = sum_t'(budget_r) - sum_t'(charge_r) + sum_t'(refund_r) + sum_t'({1'b0, sent_r});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_r <= '0;
      refund_r <= '0;
      sent_r   <= 1'b0;
      budget_r <= budget_t'(BUDGET_BEATS);
    end else begin
      charge_r <= charge_nxt;
      refund_r <= refund_nxt;
      sent_r   <= i_beat_sent;
      budget_r <= budget_t'(budget_sum);
    end
  end

  assign o_budget_ok = budget_r > budget_t'(0);

`ifndef SYNTHESIS
  // The budget goes below zero by at most the pops in flight and must never
  // wrap.
  ap_budget_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    budget_sum == sum_t'(budget_t'(budget_sum)));
`endif

endmodule
