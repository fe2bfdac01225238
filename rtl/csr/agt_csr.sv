// =============================================================================
// agt_csr.sv : APB4 registers, tables and counters
// =============================================================================

module agt_csr
  import agt_pkg::*;
#(
  parameter int unsigned FLOWS = 16384,
  parameter int unsigned CELLS = 8192,
  parameter int unsigned TIERS = 32
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // APB4 slave
  input  logic                                 i_apb_psel,
  input  logic                                 i_apb_penable,
  input  logic                                 i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0]                i_apb_paddr,
  input  logic [APB_DATA_W-1:0]                i_apb_pwdata,
  input  logic [APB_DATA_W/8-1:0]              i_apb_pstrb,
  input  logic [2:0]                           i_apb_pprot,
  output logic                                 o_apb_pready,
  output logic [APB_DATA_W-1:0]                o_apb_prdata,
  output logic                                 o_apb_pslverr,
  output logic                                 o_irq,

  // Time base and status
  output logic [TIME_W-1:0]                    o_now,
  input  logic [NUM_INIT-1:0]                  i_init_done,
  output logic                                 o_init_done,
  output logic                                 o_fatal,

  // Tables
  output class_cfg_t [NUM_CLASS-1:0]           o_class_cfg,
  output logic [MAX_LISTS-1:0][WEIGHT_W-1:0]   o_inv_weight,
  output logic [LEN_W-1:0]                     o_mtu,
  output logic [FLOW_W:0]                      o_flow_count,
  output logic [CELL_CNT_W-1:0]                o_shared_cells,
  output port_cfg_t                            o_port_cfg,

  // Flow table copies
  output logic                                 o_cfg_valid,
  output cfg_req_t                             o_cfg,
  input  logic [NUM_CFG-1:0]                   i_cfg_ack,
  input  flow_cfg_t [NUM_CFG-1:0]              i_cfg_rdata,

  // Flush
  output logic                                 o_flush_valid,
  output flush_req_t                           o_flush,
  input  logic                                 i_flush_ready,
  input  logic                                 i_flush_done,

  // Statistics and status inputs
  input  logic                                 i_in_stat_valid,
  input  in_stat_t                             i_in_stat,
  input  logic                                 i_out_stat_valid,
  input  out_stat_t                            i_out_stat,
  input  logic [NUM_SRC-1:0][NUM_CLASS-1:0]    i_xoff_ev,
  input  adm_occ_t                             i_occ,
  input  logic [CELL_CNT_W-1:0]                i_free_count,
  input  logic [NUM_ECC-1:0]                   i_ecc_corr,
  input  logic [NUM_ECC-1:0]                   i_ecc_fatal
);

endmodule
