// =============================================================================
// agt_admit.sv : admission, buffer accounting and XOFF
// =============================================================================

module agt_admit
  import agt_pkg::*;
#(
  parameter int unsigned FLOWS = 16384,
  parameter int unsigned CELLS = 8192
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic                                 i_init_done,
  input  logic                                 i_fatal,
  output logic                                 o_init_done,

  // Requests from ingress
  input  logic                                 i_adm_req_valid,
  input  adm_req_t                             i_adm_req,
  output logic                                 o_adm_rsp_valid,
  output adm_rsp_t                             o_adm_rsp,
  output logic [NUM_SRC-1:0][NUM_CLASS-1:0]    o_adm_hold,

  // Flow control
  output logic [NUM_SRC-1:0][NUM_CLASS-1:0]    o_src_xoff,

  // Charge release
  input  logic [NUM_REL-1:0]                   i_rel_valid,
  input  adm_charge_t [NUM_REL-1:0]            i_rel,
  output logic [NUM_REL-1:0]                   o_rel_ready,

  // Configuration
  input  class_cfg_t [NUM_CLASS-1:0]           i_class_cfg,
  input  logic [LEN_W-1:0]                     i_mtu,
  input  logic [FLOW_W:0]                      i_flow_count,
  input  logic [CELL_CNT_W-1:0]                i_shared_cells,
  input  logic                                 i_cfg_valid,
  input  cfg_req_t                             i_cfg,
  output logic                                 o_cfg_ack,
  output flow_cfg_t                            o_cfg_rdata,

  // Status
  output adm_occ_t                             o_occ,
  output logic [NUM_SRC-1:0][NUM_CLASS-1:0]    o_xoff_ev
);

endmodule
