// =============================================================================
// agt_pace.sv : flow pacing, timing wheel and shapers
// =============================================================================

module agt_pace
  import agt_pkg::*;
#(
  parameter int unsigned FLOWS       = 16384,
  parameter int unsigned WHEEL_SLOTS = 4096,
  parameter int unsigned SLOT_CYCLES = 256
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic [TIME_W-1:0]                    i_now,
  output logic                                 o_init_done,

  // Flow events
  input  logic                                 i_fev_valid,
  input  flow_ev_t                             i_fev,
  output logic                                 o_fev_ready,

  // Requests to rank
  output logic                                 o_req_valid,
  output rank_req_t                            o_req,
  input  logic                                 i_req_ready,

  // Shaper charges and refunds
  input  logic                                 i_pop_ev_valid,
  input  pop_ev_t                              i_pop_ev,
  input  logic                                 i_refund_valid,
  input  refund_t                              i_refund,
  output logic [NUM_CLASS-1:0]                 o_class_over_max,
  output logic [NUM_CLASS-1:0]                 o_class_under_min,
  output logic                                 o_port_over_max,

  // Configuration
  input  class_cfg_t [NUM_CLASS-1:0]           i_class_cfg,
  input  port_cfg_t                            i_port_cfg,
  input  logic                                 i_cfg_valid,
  input  cfg_req_t                             i_cfg,
  output logic                                 o_cfg_ack,
  output flow_cfg_t                            o_cfg_rdata,

  // Status
  output logic                                 o_ecc_corr,
  output logic                                 o_ecc_fatal
);

endmodule
