// =============================================================================
// agt_pifo.sv : sorted register array of tier lists
// =============================================================================

module agt_pifo
  import agt_pkg::*;
#(
  parameter int unsigned ENTRIES = 256
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic [TIME_W-1:0]                    i_now,

  // Push
  input  logic                                 i_push_valid,
  input  pifo_entry_t                          i_push,
  output logic                                 o_push_ready,

  // Pop
  output logic                                 o_pop_valid,
  output pifo_entry_t                          o_pop,
  input  logic                                 i_pop_ready,

  // Eligibility
  input  logic [NUM_CLASS-1:0]                 i_class_paused,
  input  logic [NUM_CLASS-1:0]                 i_class_over_max,
  input  logic [NUM_CLASS-1:0]                 i_class_under_min,
  input  logic                                 i_port_over_max,
  input  logic                                 i_budget_ok,
  input  class_cfg_t [NUM_CLASS-1:0]           i_class_cfg,

  // Status
  output logic [$clog2(ENTRIES+1)-1:0]         o_count
);

endmodule
