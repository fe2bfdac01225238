// =============================================================================
// agt_flowq.sv : per-flow packet lists and flush engine
// =============================================================================

module agt_flowq
  import agt_pkg::*;
#(
  parameter int unsigned FLOWS = 16384,
  parameter int unsigned CELLS = 8192
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic [TIME_W-1:0]                    i_now,
  output logic                                 o_init_done,

  // Enqueue from ingress
  input  logic                                 i_enq_valid,
  input  enq_req_t                             i_enq,
  output logic                                 o_enq_ready,

  // Dequeue from the tier lists
  input  logic                                 i_deq_valid,
  input  deq_req_t                             i_deq,
  output logic                                 o_deq_ready,

  // Decisions to egress
  output logic                                 o_egr_valid,
  output egr_desc_t                            o_egr,
  input  logic                                 i_egr_ready,
  output logic                                 o_refund_valid,
  output refund_t                              o_refund,

  // Flow events to pacing
  output logic                                 o_fev_valid,
  output flow_ev_t                             o_fev,
  input  logic                                 i_fev_ready,

  // Flush
  input  logic                                 i_flush_valid,
  input  flush_req_t                           i_flush,
  output logic                                 o_flush_ready,
  output logic                                 o_flush_done,
  output logic [FLOW_W-1:0]                    o_flush_query_flow,
  input  logic                                 i_flush_busy,
  output logic                                 o_free_valid,
  output free_pkt_t                            o_free,
  input  logic                                 i_free_ready,
  output logic                                 o_rel_valid,
  output adm_charge_t                          o_rel,
  input  logic                                 i_rel_ready,

  // Status
  output logic                                 o_ecc_corr,
  output logic                                 o_ecc_fatal
);

endmodule
