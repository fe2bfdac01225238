// =============================================================================
// agt_ingress.sv : source ports, beat merge and write contexts
// =============================================================================

module agt_ingress
  import agt_pkg::*;
#(
  parameter int unsigned FLOWS = 16384,
  parameter int unsigned CELLS = 8192
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic                                 i_init_done,
  input  logic                                 i_fatal,
  input  logic [TIME_W-1:0]                    i_now,

  // Sources
  input  logic [NUM_SRC-1:0]                   i_src_tvalid,
  output logic [NUM_SRC-1:0]                   o_src_tready,
  input  logic [NUM_SRC-1:0]                   i_src_tlast,
  input  logic [NUM_SRC-1:0][DATA_W-1:0]       i_src_tdata,
  input  logic [NUM_SRC-1:0][KEEP_W-1:0]       i_src_tkeep,
  input  logic [NUM_SRC-1:0][TUSER_IN_W-1:0]   i_src_tuser,

  // Admission
  output logic                                 o_adm_req_valid,
  output adm_req_t                             o_adm_req,
  input  logic                                 i_adm_rsp_valid,
  input  adm_rsp_t                             i_adm_rsp,
  input  logic [NUM_SRC-1:0][NUM_CLASS-1:0]    i_adm_hold,

  // Cell allocation
  input  logic                                 i_alloc_valid,
  input  logic [CELL_W-1:0]                    i_alloc_cell,
  output logic                                 o_alloc_take,

  // Cell writes
  output logic                                 o_cb_wr_valid,
  output cb_wr_t                               o_cb_wr,
  input  logic                                 i_cb_wr_ready,
  input  logic [WR_SEQ_W-1:0]                  i_cb_wr_done_seq,
  output logic                                 o_cb_link_wr_valid,
  output cb_link_t                             o_cb_link_wr,

  // Error drops
  output logic                                 o_free_valid,
  output free_pkt_t                            o_free,
  input  logic                                 i_free_ready,
  output logic                                 o_rel_valid,
  output adm_charge_t                          o_rel,
  input  logic                                 i_rel_ready,

  // Enqueue
  output logic                                 o_enq_valid,
  output enq_req_t                             o_enq,
  input  logic                                 i_enq_ready,

  // Flush query
  input  logic [FLOW_W-1:0]                    i_flush_query_flow,
  output logic                                 o_flush_busy,

  // Statistics
  output logic                                 o_stat_valid,
  output in_stat_t                             o_stat
);

endmodule
