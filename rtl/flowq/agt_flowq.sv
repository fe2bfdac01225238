// =============================================================================
// agt_flowq.sv : per-flow packet lists and flush engine
// =============================================================================

module agt_flowq
  import agt_pkg::*;
  import agt_flowq_pkg::*;
#(
    parameter int unsigned FLOWS = 16384,
    parameter int unsigned CELLS = 8192
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [TIME_W-1:0] i_now,
    output logic              o_init_done,

    // Enqueue from ingress
    input  logic     i_enq_valid,
    input  enq_req_t i_enq,
    output logic     o_enq_ready,

    // Dequeue from the tier lists
    input  logic     i_deq_valid,
    input  deq_req_t i_deq,
    output logic     o_deq_ready,

    // Decisions to egress
    output logic      o_egr_valid,
    output egr_desc_t o_egr,
    input  logic      i_egr_ready,
    output logic      o_refund_valid,
    output refund_t   o_refund,

    // Flow events to pacing
    output logic     o_fev_valid,
    output flow_ev_t o_fev,
    input  logic     i_fev_ready,

    // Flush
    input  logic                     i_flush_valid,
    input  flush_req_t               i_flush,
    output logic                     o_flush_ready,
    output logic                     o_flush_done,
    output logic        [FLOW_W-1:0] o_flush_query_flow,
    input  logic                     i_flush_busy,
    output logic                     o_free_valid,
    output free_pkt_t                o_free,
    input  logic                     i_free_ready,
    output logic                     o_rel_valid,
    output adm_charge_t              o_rel,
    input  logic                     i_rel_ready,

    // Status
    output logic o_ecc_corr,
    output logic o_ecc_fatal,

    // Error injection and capture
    input  ecc_inject_t i_ecc_inject,
    output logic        o_injected,
    output ecc_capt_t   o_ecc_capt_rec,
    output ecc_capt_t   o_ecc_capt_next
);

  // ---------------------------------------------------------------------------
  // Slot acceptance
  // ---------------------------------------------------------------------------
  logic   slot_start;
  logic   enq_take;
  logic   deq_take;
  logic   fev_room;
  logic   egr_room;
  logic   pop_room;
  logic   flush_issue;
  fq_op_t flush_op;
  fq_op_t dop;

  assign o_enq_ready = slot_start && fev_room;
  assign o_deq_ready = slot_start && fev_room && egr_room;
  assign enq_take    = i_enq_valid && o_enq_ready;
  assign deq_take    = i_deq_valid && o_deq_ready;

  always_comb begin
    dop = '0;
    if (deq_take) begin
      dop.kind = OP_DEQ;
      dop.flow = i_deq.flow;
    end else if (flush_issue) begin
      dop = flush_op;
    end
  end

  // ---------------------------------------------------------------------------
  // Record pipeline
  // ---------------------------------------------------------------------------
  logic        flush_run;
  logic        flush_hit;
  logic        flush_inflight;
  logic        flush_release;
  logic        egr_push;
  egr_desc_t   egr_data;
  logic        egr_release;
  logic        free_push;
  free_pkt_t   free_data;
  adm_charge_t rel_data;
  logic        ev_push;
  logic        ev_reserved;
  flow_ev_t    ev;

  agt_flowq_pipe #(
      .FLOWS(FLOWS),
      .CELLS(CELLS)
  ) u_pipe (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (o_init_done),
      .o_slot_start    (slot_start),
      .i_enq_take      (enq_take),
      .i_enq           (i_enq),
      .i_dop           (dop),
      .i_deq_cls       (i_deq.cls),
      .i_deq_charged   (i_deq.charged_len),
      .i_flush_run     (flush_run),
      .o_flush_hit     (flush_hit),
      .o_flush_inflight(flush_inflight),
      .o_flush_release (flush_release),
      .o_egr_push      (egr_push),
      .o_egr           (egr_data),
      .o_egr_release   (egr_release),
      .o_refund_valid  (o_refund_valid),
      .o_refund        (o_refund),
      .o_free_push     (free_push),
      .o_free          (free_data),
      .o_rel           (rel_data),
      .o_ev_push       (ev_push),
      .o_ev_reserved   (ev_reserved),
      .o_ev            (ev),
      .o_ecc_corr      (o_ecc_corr),
      .o_ecc_fatal     (o_ecc_fatal),
      .i_ecc_inject    (i_ecc_inject),
      .o_injected      (o_injected),
      .o_ecc_capt_rec  (o_ecc_capt_rec),
      .o_ecc_capt_next (o_ecc_capt_next)
  );

  // ---------------------------------------------------------------------------
  // Flush engine
  // ---------------------------------------------------------------------------
  logic out_idle;

  agt_flowq_flush u_flush (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (o_init_done),
      .i_flush_valid     (i_flush_valid),
      .i_flush           (i_flush),
      .o_flush_ready     (o_flush_ready),
      .o_flush_done      (o_flush_done),
      .o_flush_query_flow(o_flush_query_flow),
      .i_flush_busy      (i_flush_busy),
      .i_slot_start      (slot_start),
      .i_deq_take        (deq_take),
      .i_pop_room        (pop_room),
      .o_issue           (flush_issue),
      .o_op              (flush_op),
      .o_run             (flush_run),
      .i_hit             (flush_hit),
      .i_inflight        (flush_inflight),
      .i_out_idle        (out_idle)
  );

  // ---------------------------------------------------------------------------
  // Arrival aging
  // ---------------------------------------------------------------------------
  flow_ev_t              fev_data;
  logic     [TIME_W-1:0] age;

  always_comb begin
    fev_data = ev;
    age      = i_now - ev.head_arrival;
    if ((ev.kind != FEV_IDLE) && (age > AGE_LIMIT)) begin
      fev_data.head_arrival = i_now - AGE_LIMIT;
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFOs
  // ---------------------------------------------------------------------------
  localparam int unsigned EGR_CNT_W = $clog2(EGR_DEPTH + 1);
  localparam int unsigned FEV_CNT_W = $clog2(FEV_DEPTH + 1);
  localparam int unsigned FLUSH_CNT_W = $clog2(FLUSH_DEPTH + 1);

  logic                   egr_wr_ready;
  logic [  EGR_CNT_W-1:0] egr_count;
  logic                   fev_wr_ready;
  logic [  FEV_CNT_W-1:0] fev_count;
  logic                   free_wr_ready;
  logic [FLUSH_CNT_W-1:0] free_count;
  logic                   rel_wr_ready;
  logic [FLUSH_CNT_W-1:0] rel_count;

  agt_fifo #(
      .T    (egr_desc_t),
      .DEPTH(EGR_DEPTH)
  ) u_egr_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(egr_push),
      .o_wr_ready(egr_wr_ready),
      .i_wr_data (egr_data),
      .o_rd_valid(o_egr_valid),
      .i_rd_ready(i_egr_ready),
      .o_rd_data (o_egr),
      .o_count   (egr_count)
  );

  agt_fifo #(
      .T    (flow_ev_t),
      .DEPTH(FEV_DEPTH)
  ) u_fev_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(ev_push),
      .o_wr_ready(fev_wr_ready),
      .i_wr_data (fev_data),
      .o_rd_valid(o_fev_valid),
      .i_rd_ready(i_fev_ready),
      .o_rd_data (o_fev),
      .o_count   (fev_count)
  );

  agt_fifo #(
      .T    (free_pkt_t),
      .DEPTH(FLUSH_DEPTH)
  ) u_free_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(free_push),
      .o_wr_ready(free_wr_ready),
      .i_wr_data (free_data),
      .o_rd_valid(o_free_valid),
      .i_rd_ready(i_free_ready),
      .o_rd_data (o_free),
      .o_count   (free_count)
  );

  agt_fifo #(
      .T    (adm_charge_t),
      .DEPTH(FLUSH_DEPTH)
  ) u_rel_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(free_push),
      .o_wr_ready(rel_wr_ready),
      .i_wr_data (rel_data),
      .o_rd_valid(o_rel_valid),
      .i_rd_ready(i_rel_ready),
      .o_rd_data (o_rel),
      .o_count   (rel_count)
  );

  // ---------------------------------------------------------------------------
  // Output credits
  // ---------------------------------------------------------------------------
  // Each accepted request reserves its FIFO entries until it reaches the push
  // stage, so a request is only taken when its outputs can never be dropped.
  logic [CREDIT_W-1:0] egr_credit_r;
  logic [CREDIT_W-1:0] fev_credit_r;
  logic [CREDIT_W-1:0] pop_credit_r;
  logic [CREDIT_W-1:0] flush_count;
  logic                pop_reserve;

  assign pop_reserve = flush_issue && (flush_op.mode == FLUSH_DISCARD);
  assign flush_count = (free_count > rel_count) ? CREDIT_W'(free_count) : CREDIT_W'(rel_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      egr_credit_r <= '0;
      fev_credit_r <= '0;
      pop_credit_r <= '0;
    end else begin
      egr_credit_r <= egr_credit_r + CREDIT_W'(deq_take) - CREDIT_W'(egr_release);
      fev_credit_r <= fev_credit_r + CREDIT_W'(enq_take) + CREDIT_W'(deq_take) -
                      CREDIT_W'(ev_reserved);
      pop_credit_r <= pop_credit_r + CREDIT_W'(pop_reserve) - CREDIT_W'(flush_release);
    end
  end

  assign egr_room = (CREDIT_W'(egr_count) + egr_credit_r) < CREDIT_W'(EGR_DEPTH);
  assign fev_room = (CREDIT_W'(fev_count) + fev_credit_r + CREDIT_W'(2)) <= CREDIT_W'(FEV_DEPTH);
  assign pop_room = (flush_count + pop_credit_r) < CREDIT_W'(FLUSH_DEPTH);
  // Every discard pop ahead of the op that found the flow idle has been
  // pushed by the time that op reports, and flush ops behind it no longer
  // pop, so empty FIFOs mean every free and release has been handed over.
  assign out_idle = (free_count == '0) && (rel_count == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_egr_no_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) egr_push |-> egr_wr_ready);
  ap_fev_no_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_push |-> fev_wr_ready);
  ap_free_no_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_push |-> (free_wr_ready && rel_wr_ready));
  ap_egr_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(egr_count) + 32'(egr_credit_r)) <= EGR_DEPTH);
  ap_fev_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(fev_count) + 32'(fev_credit_r)) <= FEV_DEPTH);
  ap_pop_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(flush_count) + 32'(pop_credit_r)) <= FLUSH_DEPTH);
  ap_egr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_egr_valid && !i_egr_ready) |=> (o_egr_valid && $stable(
      o_egr
  )));
  ap_fev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_fev_valid && !i_fev_ready) |=> (o_fev_valid && $stable(
      o_fev
  )));
  ap_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_free_valid && !i_free_ready) |=> (o_free_valid && $stable(
      o_free
  )));
  ap_rel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rel_valid && !i_rel_ready) |=> (o_rel_valid && $stable(
      o_rel
  )));
  ap_enq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_enq_valid && !o_enq_ready) |=> i_enq_valid);
  ap_deq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_deq_valid && !o_deq_ready) |=> i_deq_valid);
  ap_no_take_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_init_done |-> (!o_enq_ready && !o_deq_ready && !o_flush_ready));
`endif

endmodule
