// =============================================================================
// agt_cellbuf.sv : cell data banks, free list and cell links
// =============================================================================

module agt_cellbuf
  import agt_pkg::*;
#(
  parameter int unsigned CELLS = 8192
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  output logic                                 o_init_done,

  // Allocation
  output logic                                 o_alloc_valid,
  output logic [CELL_W-1:0]                    o_alloc_cell,
  input  logic                                 i_alloc_take,

  // Writes
  input  logic                                 i_wr_valid,
  input  cb_wr_t                               i_wr,
  output logic                                 o_wr_ready,
  output logic [WR_SEQ_W-1:0]                  o_wr_done_seq,
  input  logic                                 i_link_wr_valid,
  input  cb_link_t                             i_link_wr,

  // Reads
  input  logic                                 i_rd_valid,
  input  cb_rd_t                               i_rd,
  output logic                                 o_rd_valid,
  output logic [DATA_W-1:0]                    o_rd_data,
  input  logic                                 i_link_rd_valid,
  input  logic [CELL_W-1:0]                    i_link_rd_cell,
  output logic                                 o_link_rd_valid,
  output logic [CELL_W-1:0]                    o_link_rd_next,
  output logic                                 o_link_rd_uncorr,

  // Frees
  input  logic                                 i_free_valid,
  input  logic [CELL_W-1:0]                    i_free_cell,
  input  logic [NUM_FREE_PKT-1:0]              i_free_pkt_valid,
  input  free_pkt_t [NUM_FREE_PKT-1:0]         i_free_pkt,
  output logic [NUM_FREE_PKT-1:0]              o_free_pkt_ready,

  // Status
  output logic [CELL_CNT_W-1:0]                o_free_count,
  output logic                                 o_ecc_corr,
  output logic                                 o_ecc_fatal
);

endmodule
