// =============================================================================
// agt_ingress.sv : source ports, beat merge and write contexts
// =============================================================================

module agt_ingress
  import agt_pkg::*;
#(
    parameter int unsigned FLOWS = 16384,
    parameter int unsigned CELLS = 8192
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_init_done,
    input logic              i_fatal,
    input logic [TIME_W-1:0] i_now,

    // Sources
    input  logic [NUM_SRC-1:0]                 i_src_tvalid,
    output logic [NUM_SRC-1:0]                 o_src_tready,
    input  logic [NUM_SRC-1:0]                 i_src_tlast,
    input  logic [NUM_SRC-1:0][    DATA_W-1:0] i_src_tdata,
    input  logic [NUM_SRC-1:0][    KEEP_W-1:0] i_src_tkeep,
    input  logic [NUM_SRC-1:0][TUSER_IN_W-1:0] i_src_tuser,

    // Admission
    output logic                                  o_adm_req_valid,
    output adm_req_t                              o_adm_req,
    input  logic                                  i_adm_rsp_valid,
    input  adm_rsp_t                              i_adm_rsp,
    input  logic     [NUM_SRC-1:0][NUM_CLASS-1:0] i_adm_hold,

    // Staged beats for the admission hold
    output logic [NUM_SRC-1:0]              o_stage_valid,
    output logic [NUM_SRC-1:0][CLASS_W-1:0] o_stage_cls,
    output logic [NUM_SRC-1:0][  LEN_W-1:0] o_stage_len,
    output logic [NUM_SRC-1:0]              o_stage_next_valid,
    output logic [NUM_SRC-1:0][CLASS_W-1:0] o_stage_next_cls,
    output logic [NUM_SRC-1:0][  LEN_W-1:0] o_stage_next_len,
    output logic [NUM_SRC-1:0]              o_stage_pop,

    // Cell allocation
    input  logic              i_alloc_valid,
    input  logic [CELL_W-1:0] i_alloc_cell,
    output logic              o_alloc_take,

    // Cell writes
    output logic                    o_cb_wr_valid,
    output cb_wr_t                  o_cb_wr,
    input  logic                    i_cb_wr_ready,
    input  logic     [WR_SEQ_W-1:0] i_cb_wr_done_seq,
    output logic                    o_cb_link_wr_valid,
    output cb_link_t                o_cb_link_wr,

    // Error drops
    output logic        o_free_valid,
    output free_pkt_t   o_free,
    input  logic        i_free_ready,
    output logic        o_rel_valid,
    output adm_charge_t o_rel,
    input  logic        i_rel_ready,

    // Enqueue
    output logic     o_enq_valid,
    output enq_req_t o_enq,
    input  logic     i_enq_ready,

    // Flush query
    input  logic [FLOW_W-1:0] i_flush_query_flow,
    output logic              o_flush_busy,

    // Statistics
    output logic     o_stat_valid,
    output in_stat_t o_stat
);

  import agt_ingress_pkg::*;

  // ---------------------------------------------------------------------------
  // Staging
  // ---------------------------------------------------------------------------
  logic                                       accept_en;
  logic        [     NUM_SRC-1:0]             stage_valid;
  stage_beat_t [     NUM_SRC-1:0]             stage_head;
  logic        [     NUM_SRC-1:0][SLOT_W-1:0] stage_slot;
  logic        [     NUM_SRC-1:0]             stage_pop;
  logic        [     NUM_SRC-1:0]             stage_next_valid;
  src_desc_t   [     NUM_SRC-1:0]             stage_next;
  logic                                       data_re;
  logic        [STAGE_ADDR_W-1:0]             data_raddr;
  logic        [      DATA_W-1:0]             data;

  assign accept_en = i_init_done && !i_fatal;

  agt_ingress_stage u_stage (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_accept_en (accept_en),
      .i_src_tvalid(i_src_tvalid),
      .o_src_tready(o_src_tready),
      .i_src_tlast (i_src_tlast),
      .i_src_tdata (i_src_tdata),
      .i_src_tkeep (i_src_tkeep),
      .i_src_tuser (i_src_tuser),
      .o_head_valid(stage_valid),
      .o_head      (stage_head),
      .o_head_slot (stage_slot),
      .i_head_pop  (stage_pop),
      .o_next_valid(stage_next_valid),
      .o_next_desc (stage_next),
      .i_data_re   (data_re),
      .i_data_raddr(data_raddr),
      .o_data      (data)
  );

  // Staged descriptors for the hold
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      o_stage_cls[s]      = stage_head[s].desc.cls;
      o_stage_len[s]      = stage_head[s].desc.len;
      o_stage_next_cls[s] = stage_next[s].cls;
      o_stage_next_len[s] = stage_next[s].len;
    end
  end

  assign o_stage_valid      = stage_valid;
  assign o_stage_next_valid = stage_next_valid;
  assign o_stage_pop        = stage_pop;

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------
  logic         [NUM_SRC-1:0] in_pkt_r;
  logic         [NUM_SRC-1:0] merge_req;
  logic         [NUM_SRC-1:0] merge_grant;
  logic         [  SRC_W-1:0] merge_src;
  logic                       merge_valid;
  logic                       merge_first;
  merged_beat_t               merged;
  logic                       beatq_ready;

  // A source at a packet boundary waits while its next class is held
  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      merge_req[s] = stage_valid[s] && beatq_ready &&
          (in_pkt_r[s] || !i_adm_hold[s][stage_head[s].desc.cls]);
    end
  end

  agt_rr_arb #(
      .N(NUM_SRC)
  ) u_merge_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (merge_req),
      .i_advance  (1'b1),
      .o_valid    (merge_valid),
      .o_grant    (merge_grant),
      .o_grant_idx(merge_src)
  );

  assign stage_pop    = merge_grant;
  assign merge_first  = !in_pkt_r[merge_src];
  assign merged.src   = merge_src;
  assign merged.slot  = stage_slot[merge_src];
  assign merged.first = merge_first;
  assign merged.stamp = i_now;
  assign merged.beat  = stage_head[merge_src];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pkt_r <= '0;
    end else if (merge_valid) begin
      in_pkt_r[merge_src] <= !merged.beat.last;
    end
  end

  // ---------------------------------------------------------------------------
  // Admission request
  // ---------------------------------------------------------------------------
  logic     adm_req_valid_r;
  adm_req_t adm_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_req_valid_r <= 1'b0;
    end else begin
      adm_req_valid_r <= merge_valid && merge_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (merge_valid && merge_first) begin
      adm_req_r.src  <= merge_src;
      adm_req_r.desc <= merged.beat.desc;
    end
  end

  assign o_adm_req_valid = adm_req_valid_r;
  assign o_adm_req       = adm_req_r;

  // ---------------------------------------------------------------------------
  // Merged beat queue and pending verdicts
  // ---------------------------------------------------------------------------
  logic                                     beat_valid;
  merged_beat_t                             beat_head;
  logic                                     beat_pop;
  logic                                     rsp_valid;
  adm_rsp_t                                 rsp_head;
  logic                                     rsp_pop;
  logic                                     pend_hit;
  // Fill level is not needed, ready covers it
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [$clog2(BEATQ_DEPTH+1)-1:0] beatq_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  agt_fifo #(
      .T    (merged_beat_t),
      .DEPTH(BEATQ_DEPTH)
  ) u_beatq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(merge_valid),
      .o_wr_ready(beatq_ready),
      .i_wr_data (merged),
      .o_rd_valid(beat_valid),
      .i_rd_ready(beat_pop),
      .o_rd_data (beat_head),
      .o_count   (beatq_fill)
  );

  agt_ingress_pend #(
      .DEPTH(BEATQ_DEPTH)
  ) u_pend (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (merge_valid && merge_first),
      .i_push_flow (merged.beat.desc.flow),
      .i_rsp_valid (i_adm_rsp_valid),
      .i_rsp       (i_adm_rsp),
      .o_head_valid(rsp_valid),
      .o_head_rsp  (rsp_head),
      .i_pop       (rsp_pop),
      .i_query_flow(i_flush_query_flow),
      .o_query_hit (pend_hit)
  );

  // ---------------------------------------------------------------------------
  // Write contexts
  // ---------------------------------------------------------------------------
  logic      cq_push;
  cq_entry_t cq_entry;
  logic      cq_ready;
  logic      ctx_hit;
  logic      cq_hit;

  agt_ingress_wr u_wr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_beat_valid      (beat_valid),
      .i_beat            (beat_head),
      .o_beat_pop        (beat_pop),
      .i_rsp_valid       (rsp_valid),
      .i_rsp             (rsp_head),
      .o_rsp_pop         (rsp_pop),
      .i_alloc_valid     (i_alloc_valid),
      .i_alloc_cell      (i_alloc_cell),
      .o_alloc_take      (o_alloc_take),
      .o_data_re         (data_re),
      .o_data_raddr      (data_raddr),
      .i_data            (data),
      .o_cb_wr_valid     (o_cb_wr_valid),
      .o_cb_wr           (o_cb_wr),
      .i_cb_wr_ready     (i_cb_wr_ready),
      .o_cb_link_wr_valid(o_cb_link_wr_valid),
      .o_cb_link_wr      (o_cb_link_wr),
      .o_cq_push         (cq_push),
      .o_cq_entry        (cq_entry),
      .i_cq_ready        (cq_ready),
      .i_query_flow      (i_flush_query_flow),
      .o_query_hit       (ctx_hit)
  );

  // ---------------------------------------------------------------------------
  // Completion queue
  // ---------------------------------------------------------------------------
  agt_ingress_cq #(
      .DEPTH(CQ_DEPTH)
  ) u_cq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (cq_push),
      .i_entry      (cq_entry),
      .o_ready      (cq_ready),
      .i_wr_done_seq(i_cb_wr_done_seq),
      .o_enq_valid  (o_enq_valid),
      .o_enq        (o_enq),
      .i_enq_ready  (i_enq_ready),
      .o_free_valid (o_free_valid),
      .o_free       (o_free),
      .i_free_ready (i_free_ready),
      .o_rel_valid  (o_rel_valid),
      .o_rel        (o_rel),
      .i_rel_ready  (i_rel_ready),
      .o_stat_valid (o_stat_valid),
      .o_stat       (o_stat),
      .i_query_flow (i_flush_query_flow),
      .o_query_hit  (cq_hit)
  );

  // ---------------------------------------------------------------------------
  // Flush query
  // ---------------------------------------------------------------------------
  logic flush_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_busy_r <= 1'b0;
    end else begin
      flush_busy_r <= pend_hit || ctx_hit || cq_hit;
    end
  end

  assign o_flush_busy = flush_busy_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_no_accept_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !accept_en |-> (o_src_tready == '0));
  ap_merge_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(merge_grant));
  ap_hold_honored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    merge_valid && merge_first |-> !i_adm_hold[merge_src][merged.beat.desc.cls]);
  ap_cells_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_take |-> (32'(i_alloc_cell) < CELLS));
  ap_flow_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_enq_valid |-> (32'(o_enq.flow) < FLOWS));

  // Data slots in use per source, from the staging write until the cell
  // buffer takes the beat or the beat is discarded. A merged beat is written
  // when the data read in its cycle is its own.
  logic [NUM_SRC-1:0][SLOT_W:0] slot_use_r;
  logic [  SRC_W-1:0]           held_src_r;
  logic                         beat_written;

  assign beat_written = beat_pop && data_re && (data_raddr == {beat_head.src, beat_head.slot});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_use_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        slot_use_r[s] <= slot_use_r[s]
            + (SLOT_W + 1)'(i_src_tvalid[s] && o_src_tready[s])
            - (SLOT_W + 1)'(beat_pop && !beat_written && (beat_head.src == SRC_W'(s)))
            - (SLOT_W + 1)'(o_cb_wr_valid && i_cb_wr_ready && (held_src_r == SRC_W'(s)));
      end
    end
    if (beat_written) begin
      held_src_r <= beat_head.src;
    end
  end

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_slot_check
    ap_slot_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_src_tvalid[s] && o_src_tready[s] |-> (32'(slot_use_r[s]) < SLOTS));
  end
`endif

endmodule
