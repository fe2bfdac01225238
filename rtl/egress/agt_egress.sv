// =============================================================================
// agt_egress.sv : cell fetch, beat budget and MAC master
// =============================================================================

module agt_egress
  import agt_pkg::*;
(
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic                                 i_fatal,

  // Decisions
  input  logic                                 i_egr_valid,
  input  egr_desc_t                            i_egr,
  output logic                                 o_egr_ready,
  input  logic                                 i_refund_valid,
  input  refund_t                              i_refund,
  input  logic                                 i_pop_ev_valid,
  input  pop_ev_t                              i_pop_ev,
  output logic                                 o_budget_ok,

  // Cell buffer reads
  output logic                                 o_rd_valid,
  output cb_rd_t                               o_rd,
  input  logic                                 i_rd_valid,
  input  logic [DATA_W-1:0]                    i_rd_data,
  output logic                                 o_link_rd_valid,
  output logic [CELL_W-1:0]                    o_link_rd_cell,
  input  logic                                 i_link_rd_valid,
  input  logic [CELL_W-1:0]                    i_link_rd_next,
  input  logic                                 i_link_rd_uncorr,

  // Cell free and charge release
  output logic                                 o_free_valid,
  output logic [CELL_W-1:0]                    o_free_cell,
  output logic                                 o_rel_valid,
  output adm_charge_t                          o_rel,
  input  logic                                 i_rel_ready,

  // MAC
  output logic                                 o_mac_tvalid,
  input  logic                                 i_mac_tready,
  output logic                                 o_mac_tlast,
  output logic [DATA_W-1:0]                    o_mac_tdata,
  output logic [KEEP_W-1:0]                    o_mac_tkeep,
  output mac_user_t                            o_mac_tuser,

  // Statistics
  output logic                                 o_stat_valid,
  output out_stat_t                            o_stat
);

endmodule
