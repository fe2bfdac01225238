// =============================================================================
// agt_ingress_wr.sv : per-source write contexts and beat checks
// =============================================================================

module agt_ingress_wr
  import agt_pkg::*;
  import agt_ingress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Merged beats
    input  logic         i_beat_valid,
    input  merged_beat_t i_beat,
    output logic         o_beat_pop,

    // Admission verdict of the oldest first beat
    input  logic     i_rsp_valid,
    input  adm_rsp_t i_rsp,
    output logic     o_rsp_pop,

    // Cell allocation
    input  logic              i_alloc_valid,
    input  logic [CELL_W-1:0] i_alloc_cell,
    output logic              o_alloc_take,

    // Staged data
    output logic                    o_data_re,
    output logic [STAGE_ADDR_W-1:0] o_data_raddr,
    input  logic [      DATA_W-1:0] i_data,

    // Cell writes
    output logic     o_cb_wr_valid,
    output cb_wr_t   o_cb_wr,
    input  logic     i_cb_wr_ready,
    output logic     o_cb_link_wr_valid,
    output cb_link_t o_cb_link_wr,

    // Completion queue
    output logic      o_cq_push,
    output cq_entry_t o_cq_entry,
    input  logic      i_cq_ready,

    // Flush query
    input  logic [FLOW_W-1:0] i_query_flow,
    output logic              o_query_hit
);

  // ---------------------------------------------------------------------------
  // Write context
  // ---------------------------------------------------------------------------
  ctx_state_e  [    NUM_SRC-1:0] state_r;
  ctx_t        [    NUM_SRC-1:0] ctx_r;

  // ---------------------------------------------------------------------------
  // Beat decode
  // ---------------------------------------------------------------------------
  logic        [      SRC_W-1:0] src;
  stage_beat_t                   beat;
  ctx_state_e                    state;
  ctx_t                          ctx;
  logic                          first;
  logic        [PKT_BEATS_W-1:0] beat_num;
  logic        [PKT_BEATS_W-1:0] exp_beats;
  logic        [      LEN_W-1:0] len;
  logic                          last_keep_ok;
  logic                          keep_ok;
  logic                          admitted;
  logic                          dropped;
  err_e                          beat_err;

  assign src = i_beat.src;
  assign beat = i_beat.beat;
  assign state = state_r[src];
  assign ctx = ctx_r[src];
  assign first = (state == CTX_IDLE);

  assign beat_num = first ? PKT_BEATS_W'(1) : ctx.beats + PKT_BEATS_W'(1);
  assign exp_beats = first ? len_beats(beat.desc.len) : ctx.exp_beats;
  assign len = first ? beat.desc.len : ctx.len;
  assign admitted = first ? (i_rsp.verdict == ADM_ACCEPT) : (state == CTX_WRITE);
  assign dropped = first && (i_rsp.verdict != ADM_ACCEPT);

  assign last_keep_ok = (len[BYTE_SEL_W-1:0] == '0) ? beat.keep.full :
      (beat.keep.prefix && (beat.keep.bytes == len[BYTE_SEL_W-1:0]));
  assign keep_ok = (beat_num < exp_beats) ? beat.keep.full : last_keep_ok;

  always_comb begin
    if (!first && (ctx.beats == ctx.exp_beats)) begin
      beat_err = ERR_OVERLENGTH;
    end else if (beat.last && (beat_num < exp_beats)) begin
      beat_err = ERR_EARLY_LAST;
    end else if (!keep_ok) begin
      beat_err = ERR_KEEP;
    end else begin
      beat_err = ERR_NONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Actions
  // ---------------------------------------------------------------------------
  logic do_write;
  logic new_cell;
  logic do_bad;
  logic do_good;
  logic need_rsp;
  logic need_cq;
  logic wr_free;
  logic [STAGE_ADDR_W-1:0] wr_raddr_r;
  logic wr_held_src;
  logic stall;
  logic fire;

  assign do_write = admitted && (beat_err == ERR_NONE);
  assign new_cell = do_write && (first || (ctx.offset == '0));
  assign do_bad = admitted && (beat_err != ERR_NONE);
  assign do_good = do_write && beat.last;
  assign need_rsp = first;
  assign need_cq = dropped || do_bad || do_good;
  assign wr_free = !o_cb_wr_valid || i_cb_wr_ready;

  // A discard waits behind a held write of its source, to free slots in order
  assign stall = (need_rsp && !i_rsp_valid) ||
      (!need_rsp || i_rsp_valid) && ((new_cell && !i_alloc_valid) || (do_write && !wr_free) ||
      wr_held_src || (need_cq && !i_cq_ready));
  assign fire = i_beat_valid && !stall;

  assign o_beat_pop = fire;
  assign o_rsp_pop = fire && first;
  assign o_alloc_take = fire && new_cell;

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------
  ctx_state_e state_nxt;

  always_comb begin
    if (beat.last) begin
      state_nxt = CTX_IDLE;
    end else if (do_write) begin
      state_nxt = CTX_WRITE;
    end else begin
      state_nxt = CTX_DISCARD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {NUM_SRC{CTX_IDLE}};
    end else if (fire) begin
      state_r[src] <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire && first) begin
      ctx_r[src].head      <= i_alloc_cell;
      ctx_r[src].exp_beats <= exp_beats;
      ctx_r[src].len       <= beat.desc.len;
      ctx_r[src].flow      <= beat.desc.flow;
      ctx_r[src].ce        <= i_rsp.ce;
      ctx_r[src].charge    <= i_rsp.charge;
      ctx_r[src].cells     <= '0;
      ctx_r[src].beats     <= '0;
      ctx_r[src].offset    <= '0;
    end
    if (fire && do_write) begin
      ctx_r[src].beats  <= beat_num;
      ctx_r[src].offset <= (first ? '0 : ctx.offset) + BEAT_SEL_W'(1);
      if (new_cell) begin
        ctx_r[src].cur_cell <= i_alloc_cell;
        ctx_r[src].cells <= (first ? '0 : ctx.cells) + PKT_CELLS_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Staged data read
  // ---------------------------------------------------------------------------
  // Read again while the write waits, so the RAM output keeps its data
  assign o_data_re    = (fire && do_write) || !wr_free;
  assign o_data_raddr = (fire && do_write) ? {src, i_beat.slot} : wr_raddr_r;
  assign wr_held_src  = !wr_free && (wr_raddr_r[STAGE_ADDR_W-1:SLOT_W] == src);

  // ---------------------------------------------------------------------------
  // Cell and link writes
  // ---------------------------------------------------------------------------
  logic                      wr_valid_r;
  logic     [    CELL_W-1:0] wr_cell_r;
  logic     [BEAT_SEL_W-1:0] wr_beat_r;
  logic     [  WR_SEQ_W-1:0] wr_seq_r;
  logic                      link_valid_r;
  cb_link_t                  link_r;

  // wr_seq_r is the number the cell buffer gives the next write it accepts,
  // because writes leave this register in the order they are loaded.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r   <= 1'b0;
      wr_seq_r     <= '0;
      link_valid_r <= 1'b0;
    end else begin
      if (fire && do_write) begin
        wr_valid_r <= 1'b1;
        wr_seq_r   <= wr_seq_r + WR_SEQ_W'(1);
      end else if (i_cb_wr_ready) begin
        wr_valid_r <= 1'b0;
      end
      link_valid_r <= fire && new_cell && !first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire && do_write) begin
      wr_cell_r  <= new_cell ? i_alloc_cell : ctx.cur_cell;
      wr_beat_r  <= first ? '0 : ctx.offset;
      wr_raddr_r <= {src, i_beat.slot};
    end
    if (fire && new_cell) begin
      link_r.cell_id <= ctx.cur_cell;
      link_r.next    <= i_alloc_cell;
    end
  end

  assign o_cb_wr_valid      = wr_valid_r;
  assign o_cb_wr.cell_id    = wr_cell_r;
  assign o_cb_wr.beat       = wr_beat_r;
  assign o_cb_wr.data       = i_data;
  assign o_cb_link_wr_valid = link_valid_r;
  assign o_cb_link_wr       = link_r;

  // ---------------------------------------------------------------------------
  // Completion entry
  // ---------------------------------------------------------------------------
  always_comb begin
    o_cq_entry              = '0;
    o_cq_entry.last_seq     = wr_seq_r;
    o_cq_entry.flow         = first ? beat.desc.flow : ctx.flow;
    o_cq_entry.head         = first ? i_alloc_cell : ctx.head;
    o_cq_entry.cells        = first ? PKT_CELLS_W'(do_write) : ctx.cells + PKT_CELLS_W'(new_cell);
    o_cq_entry.src          = src;
    o_cq_entry.cls          = beat.desc.cls;
    o_cq_entry.info.len     = len;
    o_cq_entry.info.ce      = first ? i_rsp.ce : ctx.ce;
    o_cq_entry.info.arrival = i_beat.stamp;
    o_cq_entry.info.charge  = first ? i_rsp.charge : ctx.charge;
    if (dropped) begin
      o_cq_entry.kind    = CQ_DROP;
      o_cq_entry.outcome = (i_rsp.verdict == ADM_DROP_CONGESTION) ? IN_DROP_CONG : IN_DROP_ERROR;
      o_cq_entry.err     = i_rsp.err;
      o_cq_entry.cells   = '0;
    end else if (do_bad) begin
      // The cells go back only after the packet's earlier writes are in
      o_cq_entry.last_seq = wr_seq_r - WR_SEQ_W'(1);
      o_cq_entry.kind     = CQ_BAD;
      o_cq_entry.outcome  = IN_DROP_ERROR;
      o_cq_entry.err      = beat_err;
      o_cq_entry.cells    = first ? '0 : ctx.cells;
    end else begin
      o_cq_entry.kind    = CQ_ENQ;
      o_cq_entry.outcome = IN_ENQUEUED;
      o_cq_entry.err     = ERR_NONE;
    end
    if (!first) begin
      o_cq_entry.cls = ctx.charge.cls;
    end
  end

  assign o_cq_push = fire && need_cq;

  // ---------------------------------------------------------------------------
  // Flush query
  // ---------------------------------------------------------------------------
  always_comb begin
    o_query_hit = 1'b0;
    for (int s = 0; s < NUM_SRC; s++) begin
      o_query_hit = o_query_hit || ((state_r[s] == CTX_WRITE) && (ctx_r[s].flow == i_query_flow));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_first_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid |-> (i_beat.first == first));
  ap_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cb_wr_valid && !i_cb_wr_ready |=> o_cb_wr_valid && $stable(
      o_cb_wr
  ));
  ap_alloc_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_take |-> i_alloc_valid);
  ap_cells_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire && do_write |-> (beat_num <= exp_beats));
  ap_cq_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cq_push |-> i_cq_ready);
`endif

endmodule
