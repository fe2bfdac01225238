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
    output logic             o_budget_ok,
    output logic             o_budget_near
);

  // Largest charge of one pop event, in beats
  localparam int unsigned POP_MAX_BEATS = (2 ** LEN_W + BEAT_BYTES - 2) / BEAT_BYTES;

  typedef logic signed [BUDGET_W-1:0] count_t;

  count_t unsent_r;
  count_t credit_r;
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
    end else begin
      unsent_r <= unsent_nxt;
      credit_r <= credit_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Flags
  // ---------------------------------------------------------------------------
  // The pop of the sampling cycle is not yet counted. Near holds the next slot
  // after it, so that pop is taken as one beat, its least length.
  assign o_budget_ok   = unsent_nxt < count_t'(BUDGET_LEAD);
  assign o_budget_near = unsent_nxt >= count_t'(BUDGET_LEAD - 1);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    if (BUDGET_LEAD < 1 || BUDGET_LEAD + 2 * POP_MAX_BEATS >= 2 ** (BUDGET_W - 1)) begin
      $error("agt_egress_budget: BUDGET_LEAD out of range for BUDGET_W");
    end
  end

  // Two pops can follow a count just under the lead: the one the flags have
  // not seen and the one they allow.
  ap_unsent_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (unsent_r >= count_t'(0)) && (unsent_r < count_t'(BUDGET_LEAD - 1 + 2 * POP_MAX_BEATS)));
  ap_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (BUDGET_W + 2)'(unsent_nxt) == (BUDGET_W + 2)'(unsent_r) + (BUDGET_W + 2)'(charge)
        - (BUDGET_W + 2)'(credit_r));
`endif

endmodule
