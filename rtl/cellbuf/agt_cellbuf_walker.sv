// =============================================================================
// agt_cellbuf_walker.sv : packet free by cell-link walk
// =============================================================================

module agt_cellbuf_walker
  import agt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Packet free requests
    input  logic      [NUM_FREE_PKT-1:0] i_free_pkt_valid,
    input  free_pkt_t [NUM_FREE_PKT-1:0] i_free_pkt,
    output logic      [NUM_FREE_PKT-1:0] o_free_pkt_ready,

    // Link reads
    output logic              o_link_rd_valid,
    output logic [CELL_W-1:0] o_link_rd_cell,
    input  logic              i_link_rd_ready,
    input  logic              i_link_res_valid,
    input  logic [CELL_W-1:0] i_link_res_next,
    input  logic              i_link_res_uncorr,

    // Cell frees
    output logic              o_free_valid,
    output logic [CELL_W-1:0] o_free_cell,
    input  logic              i_free_ready
);

  localparam int unsigned PORT_W = $clog2(NUM_FREE_PKT);

  typedef enum logic {
    WALK_IDLE = 1'b0,
    WALK_RUN  = 1'b1
  } walk_state_e;

  walk_state_e                   state_r;
  logic        [     PORT_W-1:0] turn_r;
  logic        [     CELL_W-1:0] cell_r;
  logic        [PKT_CELLS_W-1:0] left_r;
  logic                          link_sent_r;
  logic                          link_back_r;
  logic        [     CELL_W-1:0] link_next_r;
  logic                          link_bad_r;
  logic                          freed_r;

  logic                          accept;
  free_pkt_t                     request;
  logic                          need_link;
  logic                          link_issue;
  logic                          free_fire;
  logic                          cell_freed;
  logic                          link_known;
  logic        [     CELL_W-1:0] next_cell;
  logic                          next_bad;
  logic                          advance;

  // ---------------------------------------------------------------------------
  // Request ports
  // ---------------------------------------------------------------------------
  // The two ports take turns at being ready, so ready never depends on valid.
  always_comb begin
    for (int unsigned port = 0; port < NUM_FREE_PKT; port++) begin
      o_free_pkt_ready[port] = i_enable && (state_r == WALK_IDLE) && (turn_r == PORT_W'(port));
    end
  end

  assign accept = |(i_free_pkt_valid & o_free_pkt_ready);
  assign request = i_free_pkt[turn_r];

  // ---------------------------------------------------------------------------
  // Walk step
  // ---------------------------------------------------------------------------
  // The link of a cell is read before or in the cycle of its free, so a
  // reallocated cell can never have its link rewritten before it is read.
  assign need_link = left_r != PKT_CELLS_W'(1);
  assign link_issue = (state_r == WALK_RUN) && need_link && !link_sent_r;
  assign o_link_rd_valid = link_issue;
  assign o_link_rd_cell = cell_r;

  assign o_free_valid = (state_r == WALK_RUN) && !freed_r
                     && (!need_link || link_sent_r || (link_issue && i_link_rd_ready));
  assign o_free_cell = cell_r;
  assign free_fire = o_free_valid && i_free_ready;
  assign cell_freed = freed_r || free_fire;

  assign link_known = link_back_r || i_link_res_valid;
  assign next_cell = link_back_r ? link_next_r : i_link_res_next;
  assign next_bad = link_back_r ? link_bad_r : i_link_res_uncorr;
  assign advance = (state_r == WALK_RUN) && cell_freed && (!need_link || link_known);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= WALK_IDLE;
      turn_r      <= '0;
      link_sent_r <= 1'b0;
      link_back_r <= 1'b0;
      freed_r     <= 1'b0;
    end else begin
      if (state_r == WALK_IDLE) begin
        turn_r <= (32'(turn_r) == NUM_FREE_PKT - 1) ? '0 : turn_r + PORT_W'(1);
      end

      if (state_r == WALK_IDLE) begin
        if (accept) begin
          state_r     <= WALK_RUN;
          link_sent_r <= 1'b0;
          link_back_r <= 1'b0;
          freed_r     <= 1'b0;
        end
      end else if (advance) begin
        link_sent_r <= 1'b0;
        link_back_r <= 1'b0;
        freed_r     <= 1'b0;
        // An uncorrectable link ends the walk; the cells behind it are lost.
        if (!need_link || next_bad) begin
          state_r <= WALK_IDLE;
        end
      end else begin
        if (link_issue && i_link_rd_ready) begin
          link_sent_r <= 1'b1;
        end
        if (i_link_res_valid) begin
          link_back_r <= 1'b1;
        end
        if (free_fire) begin
          freed_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == WALK_IDLE) begin
      cell_r <= request.head;
      left_r <= request.cells;
    end else if (advance) begin
      cell_r <= next_cell;
      left_r <= left_r - PKT_CELLS_W'(1);
    end
    if (i_link_res_valid) begin
      link_next_r <= i_link_res_next;
      link_bad_r  <= i_link_res_uncorr;
    end
  end

`ifndef SYNTHESIS
  ap_cells_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> request.cells != '0);
  ap_one_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_free_pkt_valid & o_free_pkt_ready
  ));
  ap_res_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_link_res_valid |-> (state_r == WALK_RUN) && link_sent_r && !link_back_r);
  ap_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      o_free_cell
  ));
  for (genvar port = 0; port < NUM_FREE_PKT; port++) begin : g_port_assert
    ap_pkt_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_pkt_valid[port] && !o_free_pkt_ready[port]
      |=> i_free_pkt_valid[port] && $stable(
        i_free_pkt[port]
    ));
  end
`endif

endmodule
