// =============================================================================
// agt_rank_vtime.sv : per-class virtual time and lap count
// =============================================================================

module agt_rank_vtime
  import agt_pkg::*;
  import agt_rank_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decisions, their dequeue results and packet starts
    input logic    i_pop_ev_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The popped flow id does not move virtual time.
    input pop_ev_t i_pop_ev,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    i_refund_valid,
    input logic    i_refund_empty,
    input logic    i_pkt_start,

    // Configuration
    input class_cfg_t [NUM_CLASS-1:0] i_class_cfg,
    input logic       [ WEIGHT_W-1:0] i_pop_weight,

    // Virtual time, and its move at the end of this cycle
    output logic [NUM_CLASS-1:0][VALUE_W-1:0] o_vtime,
    output logic [NUM_CLASS-1:0][  LAP_W-1:0] o_lap,
    output logic                              o_move_valid,
    output logic [  CLASS_W-1:0]              o_move_cls,
    output logic                              o_move_lap
);

  // ---------------------------------------------------------------------------
  // Stage 1: capture pop and weight
  // ---------------------------------------------------------------------------
  logic                      capture_valid_r;
  logic                      capture_has_tag_r;
  logic       [ CLASS_W-1:0] capture_cls_r;
  logic                      capture_finish_r;
  logic       [ VALUE_W-1:0] capture_value_r;
  logic       [   LEN_W-1:0] capture_len_r;
  logic       [WEIGHT_W-1:0] capture_weight_r;

  logic       [ CLASS_W-1:0] pop_cls;
  rank_prog_e                pop_prog;

  assign pop_cls  = i_pop_ev.list[LIST_W-1-:CLASS_W];
  assign pop_prog = i_class_cfg[pop_cls].prog;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_valid_r <= 1'b0;
    end else begin
      capture_valid_r <= i_pop_ev_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    capture_has_tag_r <= is_tag_prog(pop_prog);
    capture_cls_r    <= pop_cls;
    capture_finish_r <= (pop_prog == RANK_FINISH_TAG);
    capture_value_r  <= i_pop_ev.value;
    capture_len_r    <= i_pop_ev.len;
    capture_weight_r <= i_pop_weight;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: packet span L x inv_weight
  // ---------------------------------------------------------------------------
  logic               span_valid_r;
  logic               span_has_tag_r;
  logic [CLASS_W-1:0] span_cls_r;
  logic [VALUE_W-1:0] span_value_r;
  logic [ SPAN_W-1:0] span_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_valid_r <= 1'b0;
    end else begin
      span_valid_r <= capture_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    span_has_tag_r <= capture_has_tag_r;
    span_cls_r     <= capture_cls_r;
    span_value_r   <= capture_value_r;
    span_r         <= capture_finish_r ? SPAN_W'(capture_len_r) * SPAN_W'(capture_weight_r) : '0;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: start tag of the decision
  // ---------------------------------------------------------------------------
  logic       decided_push_r;
  start_rec_t decided_rec_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decided_push_r <= 1'b0;
    end else begin
      decided_push_r <= span_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    decided_rec_r.has_tag <= span_has_tag_r;
    decided_rec_r.cls     <= span_cls_r;
    decided_rec_r.start   <= span_value_r - VALUE_W'(span_r);
  end

  // ---------------------------------------------------------------------------
  // Start tag queues
  // ---------------------------------------------------------------------------
  // Dequeue results come in decision order, one per decision, and packets
  // start in the order of the decisions that found one. A decision waits in
  // the first queue for its result, and an empty one is dropped there. Every
  // entry of the second queue is then met by exactly its own packet start.
  localparam int unsigned START_CNT_W = $clog2(START_DEPTH + 1);

  logic                         decided_room;
  logic                         decided_valid;
  start_rec_t                   decided_head;
  logic       [START_CNT_W-1:0] decided_count;
  logic                         sent_push;
  logic                         sent_room;
  logic                         sent_valid;
  start_rec_t                   sent_head;
  logic       [START_CNT_W-1:0] sent_count;

  agt_fifo #(
      .T    (start_rec_t),
      .DEPTH(START_DEPTH)
  ) u_decided_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(decided_push_r),
      .o_wr_ready(decided_room),
      .i_wr_data (decided_rec_r),
      .o_rd_valid(decided_valid),
      .i_rd_ready(i_refund_valid),
      .o_rd_data (decided_head),
      .o_count   (decided_count)
  );

  assign sent_push = i_refund_valid && decided_valid && !i_refund_empty;

  agt_fifo #(
      .T    (start_rec_t),
      .DEPTH(START_DEPTH)
  ) u_sent_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(sent_push),
      .o_wr_ready(sent_room),
      .i_wr_data (decided_head),
      .o_rd_valid(sent_valid),
      .i_rd_ready(i_pkt_start),
      .o_rd_data (sent_head),
      .o_count   (sent_count)
  );

  // ---------------------------------------------------------------------------
  // Forward-only update at packet start
  // ---------------------------------------------------------------------------
  logic [NUM_CLASS-1:0][VALUE_W-1:0] vtime_r;
  logic [NUM_CLASS-1:0][  LAP_W-1:0] lap_r;
  logic                              advance;
  logic [    LAP_W-1:0]              advance_laps;

  assign advance = i_pkt_start && sent_valid && sent_head.has_tag && serial_lt(
      vtime_r[sent_head.cls], sent_head.start
  );
  assign advance_laps = lap_step(
      vtime_r[sent_head.cls][VALUE_W-1-:QUARTER_W], sent_head.start[VALUE_W-1-:QUARTER_W]
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vtime_r <= '0;
      lap_r   <= '0;
    end else if (advance) begin
      vtime_r[sent_head.cls] <= sent_head.start;
      lap_r[sent_head.cls]   <= lap_r[sent_head.cls] + advance_laps;
    end
  end

  assign o_vtime      = vtime_r;
  assign o_lap        = lap_r;
  assign o_move_valid = advance;
  assign o_move_cls   = sent_head.cls;
  assign o_move_lap   = (advance_laps != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The lead bounds the decisions that wait for their first beat.
  ap_decided_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decided_push_r |-> decided_room);
  ap_sent_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sent_push |-> sent_room);
  ap_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(decided_count) + 32'(sent_count) <= START_DEPTH);
  ap_refund_has_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_refund_valid |-> decided_valid);
  ap_start_has_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pkt_start |-> sent_valid);
  ap_moves_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pkt_start |=> $stable(
      vtime_r
  ) && $stable(
      lap_r
  ));

  for (genvar cls = 0; cls < NUM_CLASS; cls++) begin : g_check
    ap_never_back :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> !serial_lt(
        vtime_r[cls], $past(vtime_r[cls])
    ));
    ap_lap_quarter :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lap_r[cls][QUARTER_W-1:0] == vtime_r[cls][VALUE_W-1-:QUARTER_W]);
  end
`endif

endmodule
