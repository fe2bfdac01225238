// =============================================================================
// agt_tiers.sv : tier lists of backlogged flows
// =============================================================================

module agt_tiers
  import agt_pkg::*;
#(
  parameter int unsigned FLOWS = 16384,
  parameter int unsigned TIERS = 32
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic [TIME_W-1:0]                    i_now,
  output logic                                 o_init_done,

  // Appends from rank
  input  logic                                 i_app_valid,
  input  tier_app_t                            i_app,
  output logic                                 o_app_ready,

  // PIFO
  output logic                                 o_push_valid,
  output pifo_entry_t                          o_push,
  input  logic                                 i_push_ready,
  input  logic                                 i_pop_valid,
  input  pifo_entry_t                          i_pop,
  output logic                                 o_pop_ready,

  // Dequeues
  output logic                                 o_deq_valid,
  output deq_req_t                             o_deq,
  input  logic                                 i_deq_ready,
  output logic                                 o_pop_ev_valid,
  output pop_ev_t                              o_pop_ev,

  // Configuration
  input  class_cfg_t [NUM_CLASS-1:0]           i_class_cfg,

  // Status
  output logic                                 o_ecc_corr,
  output logic                                 o_ecc_fatal
);

endmodule
