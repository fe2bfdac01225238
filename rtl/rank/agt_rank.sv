// =============================================================================
// agt_rank.sv : virtual time, flow tags and rank programs
// =============================================================================

module agt_rank
  import agt_pkg::*;
#(
  parameter int unsigned FLOWS = 16384,
  parameter int unsigned TIERS = 32
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic [TIME_W-1:0]                    i_now,
  output logic                                 o_init_done,

  // Requests from pacing
  input  logic                                 i_req_valid,
  input  rank_req_t                            i_req,
  output logic                                 o_req_ready,

  // Appends to the tier lists
  output logic                                 o_app_valid,
  output tier_app_t                            o_app,
  input  logic                                 i_app_ready,

  // Pops, for virtual time
  input  logic                                 i_pop_ev_valid,
  input  pop_ev_t                              i_pop_ev,

  // Configuration
  input  class_cfg_t [NUM_CLASS-1:0]           i_class_cfg,
  input  logic [MAX_LISTS-1:0][WEIGHT_W-1:0]   i_inv_weight,
  input  logic                                 i_cfg_valid,
  input  cfg_req_t                             i_cfg,
  output logic                                 o_cfg_ack,
  output flow_cfg_t                            o_cfg_rdata
);

endmodule
