// =============================================================================
// agt_cellbuf.sv : cell data banks, free list and cell links
// =============================================================================

module agt_cellbuf
  import agt_pkg::*;
#(
    parameter int unsigned CELLS      = 8192,
    parameter int unsigned SKID_DEPTH = 4
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Allocation
    output logic              o_alloc_valid,
    output logic [CELL_W-1:0] o_alloc_cell,
    input  logic              i_alloc_take,

    // Writes
    input  logic                    i_wr_valid,
    input  cb_wr_t                  i_wr,
    output logic                    o_wr_ready,
    output logic     [WR_SEQ_W-1:0] o_wr_done_seq,
    input  logic                    i_link_wr_valid,
    input  cb_link_t                i_link_wr,

    // Reads
    input  logic                i_rd_valid,
    input  cb_rd_t              i_rd,
    output logic                o_rd_valid,
    output logic   [DATA_W-1:0] o_rd_data,
    input  logic                i_link_rd_valid,
    input  logic   [CELL_W-1:0] i_link_rd_cell,
    output logic                o_link_rd_valid,
    output logic   [CELL_W-1:0] o_link_rd_next,
    output logic                o_link_rd_uncorr,

    // Frees
    input  logic                         i_free_valid,
    input  logic      [      CELL_W-1:0] i_free_cell,
    input  logic      [NUM_FREE_PKT-1:0] i_free_pkt_valid,
    input  free_pkt_t [NUM_FREE_PKT-1:0] i_free_pkt,
    output logic      [NUM_FREE_PKT-1:0] o_free_pkt_ready,

    // Status
    output logic [CELL_CNT_W-1:0] o_free_count,
    output logic                  o_ecc_corr,
    output logic                  o_ecc_fatal,

    // Error injection, capture and audit
    input  ecc_inject_t i_ecc_inject,
    output logic        o_injected,
    output ecc_capt_t   o_ecc_capt_list,
    output ecc_capt_t   o_ecc_capt_link,
    output audit_rpt_t  o_audit
);

  localparam int unsigned PF_DEPTH = 16;
  localparam int unsigned ADDR_W = $clog2(CELLS);

  logic                  init_done;
  logic                  list_init_done;
  logic                  audit_init_done;
  logic                  walk_rd_valid;
  // Ids stay below CELLS, so their top bits are unused at reduced sizes.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    CELL_W-1:0] walk_rd_cell;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  walk_rd_ready;
  logic                  walk_res_valid;
  logic                  walk_free_valid;
  logic [    CELL_W-1:0] walk_free_cell;
  logic                  walk_free_ready;
  logic                  list_ecc_corr;
  logic                  list_ecc_fatal;
  logic                  link_ecc_corr;
  logic                  link_ecc_fatal;
  logic                  list_inject_done;
  logic                  link_inject_done;
  logic                  push_valid;
  logic [    CELL_W-1:0] push_cell;
  logic [CELL_CNT_W-1:0] list_cells;

  assign init_done   = list_init_done && audit_init_done;
  assign o_init_done = init_done;

  // ---------------------------------------------------------------------------
  // Data banks
  // ---------------------------------------------------------------------------
  agt_cellbuf_data #(
      .CELLS     (CELLS),
      .SKID_DEPTH(SKID_DEPTH)
  ) u_data (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (init_done),
      .i_wr_valid   (i_wr_valid),
      .i_wr         (i_wr),
      .o_wr_ready   (o_wr_ready),
      .o_wr_done_seq(o_wr_done_seq),
      .i_rd_valid   (i_rd_valid),
      .i_rd         (i_rd),
      .o_rd_valid   (o_rd_valid),
      .o_rd_data    (o_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------
  agt_cellbuf_freelist #(
      .CELLS   (CELLS),
      .PF_DEPTH(PF_DEPTH)
  ) u_freelist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (list_init_done),
      .o_alloc_valid(o_alloc_valid),
      .o_alloc_cell (o_alloc_cell),
      .i_alloc_take (i_alloc_take),
      .i_free_valid (i_free_valid),
      .i_free_cell  (i_free_cell),
      .i_walk_valid (walk_free_valid),
      .i_walk_cell  (walk_free_cell),
      .o_walk_ready (walk_free_ready),
      .o_push_valid (push_valid),
      .o_push_cell  (push_cell),
      .o_list_cells (list_cells),
      .o_free_count (o_free_count),
      .o_ecc_corr   (list_ecc_corr),
      .o_ecc_fatal  (list_ecc_fatal),
      .i_ecc_inject (i_ecc_inject),
      .o_injected   (list_inject_done),
      .o_ecc_capt   (o_ecc_capt_list)
  );

  // ---------------------------------------------------------------------------
  // Ownership audit
  // ---------------------------------------------------------------------------
  agt_cellbuf_audit #(
      .CELLS(CELLS)
  ) u_audit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (audit_init_done),
      .i_alloc_valid(o_alloc_valid && i_alloc_take),
      .i_alloc_cell (o_alloc_cell),
      .i_push_valid (push_valid),
      .i_push_cell  (push_cell),
      .i_list_cells (list_cells),
      .o_report     (o_audit)
  );

  // ---------------------------------------------------------------------------
  // Cell links
  // ---------------------------------------------------------------------------
  agt_cellbuf_links #(
      .CELLS(CELLS)
  ) u_links (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_link_wr_valid (i_link_wr_valid),
      .i_link_wr       (i_link_wr),
      .i_link_rd_valid (i_link_rd_valid),
      .i_link_rd_cell  (i_link_rd_cell),
      .o_link_rd_valid (o_link_rd_valid),
      .o_link_rd_next  (o_link_rd_next),
      .o_link_rd_uncorr(o_link_rd_uncorr),
      .i_walk_rd_valid (walk_rd_valid),
      .i_walk_rd_cell  (ADDR_W'(walk_rd_cell)),
      .o_walk_rd_ready (walk_rd_ready),
      .o_walk_res_valid(walk_res_valid),
      .o_ecc_corr      (link_ecc_corr),
      .o_ecc_fatal     (link_ecc_fatal),
      .i_ecc_inject    (i_ecc_inject),
      .o_injected      (link_inject_done),
      .o_ecc_capt      (o_ecc_capt_link)
  );

  // ---------------------------------------------------------------------------
  // Packet free walker
  // ---------------------------------------------------------------------------
  agt_cellbuf_walker u_walker (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (init_done),
      .i_free_pkt_valid (i_free_pkt_valid),
      .i_free_pkt       (i_free_pkt),
      .o_free_pkt_ready (o_free_pkt_ready),
      .o_link_rd_valid  (walk_rd_valid),
      .o_link_rd_cell   (walk_rd_cell),
      .i_link_rd_ready  (walk_rd_ready),
      .i_link_res_valid (walk_res_valid),
      .i_link_res_next  (o_link_rd_next),
      .i_link_res_uncorr(o_link_rd_uncorr),
      .o_free_valid     (walk_free_valid),
      .o_free_cell      (walk_free_cell),
      .i_free_ready     (walk_free_ready)
  );

  // ---------------------------------------------------------------------------
  // ECC status
  // ---------------------------------------------------------------------------
  assign o_ecc_corr  = list_ecc_corr || link_ecc_corr;
  assign o_ecc_fatal = list_ecc_fatal || link_ecc_fatal;
  assign o_injected  = list_inject_done || link_inject_done;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Single ownership is asserted in the audit. Here every cell is either in
  // the free list or owned, from three cycles after the sweep, until a list
  // entry is dropped for an uncorrectable error.
  logic [2:0] settled_r;
  logic       dropped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
      dropped_r <= 1'b0;
    end else begin
      settled_r <= {settled_r[1:0], init_done};
      if (list_ecc_fatal) begin
        dropped_r <= 1'b1;
      end
    end
  end

  ap_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    settled_r[2] && !dropped_r |-> 32'(o_audit.list_cells) + 32'(o_audit.owned_cells) == CELLS);
  ap_two_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid && walk_free_valid && walk_free_ready |-> i_free_cell != walk_free_cell);
  ap_alloc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid |-> 32'(o_alloc_cell) < CELLS);
  ap_free_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> 32'(i_free_cell) < CELLS);
  ap_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> 32'(i_rd.cell_id) < CELLS);
  ap_wr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> 32'(i_wr.cell_id) < CELLS);
  ap_quiet_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !init_done |-> !i_rd_valid && !i_link_rd_valid && !i_free_valid);
`endif

endmodule
