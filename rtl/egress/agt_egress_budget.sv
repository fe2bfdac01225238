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
    input  logic [LEN_W-1:0] i_mtu,
    output logic             o_budget_ok,
    output logic             o_budget_near
);

  typedef logic signed [BUDGET_W-1:0] count_t;

  count_t unsent_r;
  count_t credit_r;
  count_t limit_r;
  count_t charge;
  count_t credit_nxt;
  count_t unsent_nxt;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // Pop charges count in the cycle they arrive, because the scheduler samples
  // the flags in that cycle. Refunds and sent beats only give budget back, so
  // they are registered first.
  always_comb begin
    charge     = '0;
    credit_nxt = count_t'(i_beat_sent);
    if (i_pop_valid) begin
      charge = count_t'(len_beats(i_pop_len));
    end
    if (i_refund_valid) begin
      credit_nxt = credit_nxt + count_t'(len_beats(i_refund_charged_len)) -
          count_t'(len_beats(i_refund_actual_len));
    end
  end

  // ---------------------------------------------------------------------------
  // Unsent beats
  // ---------------------------------------------------------------------------
  assign unsent_nxt = unsent_r + charge - credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unsent_r <= '0;
      credit_r <= '0;
      limit_r  <= count_t'(BUDGET_BEATS);
    end else begin
      unsent_r <= unsent_nxt;
      credit_r <= credit_nxt;
      limit_r  <= count_t'(len_beats(i_mtu)) + count_t'(BUDGET_BEATS);
    end
  end

  // ---------------------------------------------------------------------------
  // Flags
  // ---------------------------------------------------------------------------
  // Near means one packet of MTU size could use up the budget, so a pop in the
  // sampling cycle holds the next slot.
  assign o_budget_ok   = unsent_nxt < limit_r;
  assign o_budget_near = unsent_nxt >= count_t'(BUDGET_BEATS);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_unsent_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (unsent_r >= count_t'(0)) && (unsent_r < limit_r + count_t'(2 ** PKT_BEATS_W)));
  ap_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (BUDGET_W + 2)'(unsent_nxt) == (BUDGET_W + 2)'(unsent_r) + (BUDGET_W + 2)'(charge)
        - (BUDGET_W + 2)'(credit_r));
`endif

endmodule
