// =============================================================================
// agt_ingress_cq.sv : completion queue, enqueue and error-drop retire
// =============================================================================

module agt_ingress_cq
  import agt_pkg::*;
  import agt_ingress_pkg::*;
#(
    parameter  int unsigned DEPTH = 8,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Completed packets
    input  logic                     i_push,
    input  cq_entry_t                i_entry,
    output logic                     o_ready,
    input  logic      [WR_SEQ_W-1:0] i_wr_done_seq,

    // Enqueue
    output logic     o_enq_valid,
    output enq_req_t o_enq,
    input  logic     i_enq_ready,

    // Error drops
    output logic        o_free_valid,
    output free_pkt_t   o_free,
    input  logic        i_free_ready,
    output logic        o_rel_valid,
    output adm_charge_t o_rel,
    input  logic        i_rel_ready,

    // Statistics
    output logic     o_stat_valid,
    output in_stat_t o_stat,

    // Flush query
    input  logic [FLOW_W-1:0] i_query_flow,
    output logic              o_query_hit
);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  cq_entry_t [DEPTH-1:0] entry_r;
  logic      [DEPTH-1:0] valid_r;
  logic      [PTR_W-1:0] wr_ptr_r;
  logic      [PTR_W-1:0] rd_ptr_r;
  logic      [CNT_W-1:0] count_r;
  logic                  free_done_r;
  logic                  rel_done_r;
  logic                  written_r;
  cq_entry_t             head;
  logic                  head_valid;
  logic                  pop;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign o_ready    = (count_r != CNT_W'(DEPTH));
  assign head       = entry_r[rd_ptr_r];
  assign head_valid = valid_r[rd_ptr_r];

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[wr_ptr_r] <= i_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Retire
  // ---------------------------------------------------------------------------
  logic head_written;
  logic need_free;
  logic free_ok;
  logic rel_ok;

  // An enqueue or an error drop waits until its last written beat is in the
  // SRAM, so no cell is freed or handed on with a write outstanding. The flag
  // keeps the result once seen so that a long wait for a ready cannot outlast
  // the serial-number window.
  assign head_written = written_r || seq_before(head.last_seq, i_wr_done_seq);
  assign need_free = (head.cells != '0);

  assign o_enq_valid = head_valid && (head.kind == CQ_ENQ) && head_written;
  assign o_enq.flow = head.flow;
  assign o_enq.head = head.head;
  assign o_enq.info = head.info;

  assign o_free_valid = head_valid && (head.kind == CQ_BAD) && head_written && need_free &&
      !free_done_r;
  assign o_free.head = head.head;
  assign o_free.cells = head.cells;
  assign o_rel_valid = head_valid && (head.kind == CQ_BAD) && head_written && !rel_done_r;
  assign o_rel = head.info.charge;

  assign free_ok = !need_free || free_done_r || (o_free_valid && i_free_ready);
  assign rel_ok = rel_done_r || (o_rel_valid && i_rel_ready);

  always_comb begin
    pop = 1'b0;
    if (head_valid) begin
      case (head.kind)
        CQ_ENQ:  pop = o_enq_valid && i_enq_ready;
        CQ_BAD:  pop = free_ok && rel_ok;
        default: pop = 1'b1;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      free_done_r <= 1'b0;
      rel_done_r  <= 1'b0;
      written_r   <= 1'b0;
    end else begin
      if (i_push) begin
        valid_r[wr_ptr_r] <= 1'b1;
        wr_ptr_r          <= ptr_inc(wr_ptr_r);
      end
      if (pop) begin
        valid_r[rd_ptr_r] <= 1'b0;
        rd_ptr_r          <= ptr_inc(rd_ptr_r);
        free_done_r       <= 1'b0;
        rel_done_r        <= 1'b0;
        written_r         <= 1'b0;
      end else begin
        free_done_r <= free_done_r || (o_free_valid && i_free_ready);
        rel_done_r  <= rel_done_r || (o_rel_valid && i_rel_ready);
        written_r   <= head_valid && head_written;
      end
      count_r <= count_r + CNT_W'(i_push) - CNT_W'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  logic     stat_valid_r;
  in_stat_t stat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_valid_r <= 1'b0;
    end else begin
      stat_valid_r <= pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      stat_r.outcome <= head.outcome;
      stat_r.err     <= head.err;
      stat_r.ce      <= head.info.ce;
      stat_r.src     <= head.src;
      stat_r.cls     <= head.cls;
      stat_r.len     <= head.info.len;
    end
  end

  assign o_stat_valid = stat_valid_r;
  assign o_stat       = stat_r;

  // ---------------------------------------------------------------------------
  // Flush query
  // ---------------------------------------------------------------------------
  always_comb begin
    o_query_hit = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      o_query_hit = o_query_hit ||
          (valid_r[e] && (entry_r[e].kind == CQ_ENQ) && (entry_r[e].flow == i_query_flow));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_ready);
  ap_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) == 32'($countones(
      valid_r
  )));
  ap_enq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_enq_valid && !i_enq_ready |=> o_enq_valid && $stable(
      o_enq
  ));
  ap_free_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      o_free
  ));
  ap_rel_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
      o_rel
  ));
`endif

endmodule
