// =============================================================================
// agt_flowq_pipe.sv : flow record pipeline with forwarding
// =============================================================================

module agt_flowq_pipe
  import agt_pkg::*;
  import agt_flowq_pkg::*;
#(
    parameter int unsigned FLOWS = 16384,
    parameter int unsigned CELLS = 8192
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,
    output logic o_slot_start,

    // Requests of one slot, taken in o_slot_start cycles
    input logic                   i_enq_take,
    input enq_req_t               i_enq,
    input fq_op_t                 i_dop,
    input logic     [CLASS_W-1:0] i_deq_cls,
    input logic     [  LEN_W-1:0] i_deq_charged,

    // Flush engine
    input  logic i_flush_run,
    output logic o_flush_hit,
    output logic o_flush_inflight,
    output logic o_flush_release,

    // Dequeue results
    output logic        o_egr_push,
    output egr_desc_t   o_egr,
    output logic        o_egr_release,
    output logic        o_refund_valid,
    output refund_t     o_refund,
    output logic        o_free_push,
    output free_pkt_t   o_free,
    output adm_charge_t o_rel,

    // Flow events before aging
    output logic     o_ev_push,
    output logic     o_ev_reserved,
    output flow_ev_t o_ev,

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
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned FLOW_AW = $clog2(FLOWS);
  localparam int unsigned CELL_AW = $clog2(CELLS);
  localparam int unsigned REC_W = 2 * CELL_AW + 2;
  localparam int unsigned REC_CODE_W = agt_secded_pkg::code_bits(REC_W);
  localparam int unsigned NEXT_CODE_W = agt_secded_pkg::code_bits(CELL_AW);
  localparam int unsigned REC_PAR_W = agt_secded_pkg::par_bits(REC_W);
  localparam int unsigned NEXT_PAR_W = agt_secded_pkg::par_bits(CELL_AW);
  localparam int unsigned INFO_W = $bits(pkt_info_t);

  function automatic logic [REC_W-1:0] rec_pack(input fq_rec_t rec);
    return {rec.head[CELL_AW-1:0], rec.tail[CELL_AW-1:0], rec.nonempty, rec.sched};
  endfunction

  function automatic fq_rec_t rec_unpack(input logic [REC_W-1:0] word);
    fq_rec_t rec;
    rec.head     = CELL_W'(word[REC_W-1-:CELL_AW]);
    rec.tail     = CELL_W'(word[2+:CELL_AW]);
    rec.nonempty = word[1];
    rec.sched    = word[0];
    return rec;
  endfunction

  // ---------------------------------------------------------------------------
  // Initialization sweep and slot phase
  // ---------------------------------------------------------------------------
  fq_state_e               state_r;
  logic      [FLOW_AW-1:0] sweep_r;
  logic                    phase_r;
  logic                    slot_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FQ_INIT;
      sweep_r <= '0;
      phase_r <= 1'b0;
    end else if (state_r == FQ_INIT) begin
      sweep_r <= sweep_r + FLOW_AW'(1);
      if (32'(sweep_r) == FLOWS - 1) begin
        state_r <= FQ_RUN;
      end
    end else begin
      phase_r <= !phase_r;
    end
  end

  assign slot_start   = (state_r == FQ_RUN) && !phase_r;
  assign o_slot_start = slot_start;
  assign o_init_done  = (state_r == FQ_RUN);

  // ---------------------------------------------------------------------------
  // Operation stream
  // ---------------------------------------------------------------------------
  // The enqueue of a slot reads its flow record in the cycle after the slot
  // starts and the dequeue or flush op in the cycle after that, so exactly one
  // op resolves per cycle and the enqueue of a slot is ordered first.
  fq_op_t                  dpend_r;
  fq_op_t                  iss_r;
  fq_op_t                  rs_r;
  logic      [ CELL_W-1:0] enq_cell_r;
  pkt_info_t               enq_info_r;
  logic      [CLASS_W-1:0] deq_cls1_r;
  logic      [  LEN_W-1:0] deq_charged1_r;
  logic      [CLASS_W-1:0] deq_cls_r;
  logic      [  LEN_W-1:0] deq_charged_r;
  fq_op_t                  enq_op;
  fq_op_t                  iss_nxt;

  always_comb begin
    enq_op         = '0;
    enq_op.kind    = i_enq_take ? OP_ENQ : OP_NONE;
    enq_op.flow    = i_enq.flow;
    enq_op.mode    = FLUSH_DISCARD;
    enq_op.busy_ok = 1'b0;
  end

  // Issue register input, also the flow record read
  always_comb begin
    if (!i_rst_n) begin
      iss_nxt = '0;
    end else if (slot_start) begin
      iss_nxt = enq_op;
    end else begin
      iss_nxt = dpend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dpend_r <= '0;
      iss_r   <= '0;
      rs_r    <= '0;
    end else begin
      iss_r <= iss_nxt;
      if (slot_start) begin
        dpend_r <= i_dop;
      end else begin
        dpend_r.kind <= OP_NONE;
      end
      rs_r <= iss_r;
    end
  end

  // Payloads
  always_ff @(posedge i_clk) begin
    if (slot_start) begin
      enq_cell_r     <= i_enq.head;
      enq_info_r     <= i_enq.info;
      deq_cls1_r     <= i_deq_cls;
      deq_charged1_r <= i_deq_charged;
      deq_cls_r      <= deq_cls1_r;
      deq_charged_r  <= deq_charged1_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------
  logic                        rec_re;
  logic      [    FLOW_AW-1:0] rec_raddr;
  logic      [ REC_CODE_W-1:0] rec_rcode;
  logic                        rec_we;
  logic      [    FLOW_AW-1:0] rec_waddr;
  logic      [      REC_W-1:0] rec_wdata;
  logic      [ REC_CODE_W-1:0] rec_wcode;
  logic      [ REC_CODE_W-1:0] rec_wcode_inj;
  logic                        rec_inject_done;
  logic      [  REC_PAR_W-1:0] rec_syndrome;

  logic                        next_re;
  logic      [    CELL_AW-1:0] next_raddr;
  logic      [NEXT_CODE_W-1:0] next_rcode;
  logic                        next_we_r;
  logic      [    CELL_AW-1:0] next_waddr_r;
  logic      [    CELL_AW-1:0] next_wcell_r;
  logic      [NEXT_CODE_W-1:0] next_wcode;
  logic      [NEXT_CODE_W-1:0] next_wcode_inj;
  logic                        next_inject_done;
  logic      [ NEXT_PAR_W-1:0] next_syndrome;

  logic                        info_re;
  logic      [    CELL_AW-1:0] info_raddr;
  pkt_info_t                   info_rdata;

  agt_secded_enc #(
      .DATA_W(REC_W)
  ) u_rec_enc (
      .i_data(rec_wdata),
      .o_code(rec_wcode)
  );

  agt_secded_inject #(
      .CODE_W(REC_CODE_W),
      .MEM   (MEM_FLOW_RECORD)
  ) u_rec_inject (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_inject (i_ecc_inject),
      .i_we     (rec_we),
      .i_code   (rec_wcode),
      .o_code   (rec_wcode_inj),
      .o_applied(rec_inject_done)
  );

  agt_ram_1r1w #(
      .DEPTH       (FLOWS),
      .WIDTH       (REC_CODE_W),
      .READ_LATENCY(2)
  ) u_rec_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (rec_re),
      .i_raddr(rec_raddr),
      .o_rdata(rec_rcode),
      .i_we   (rec_we),
      .i_waddr(rec_waddr),
      .i_wdata(rec_wcode_inj)
  );

  agt_secded_enc #(
      .DATA_W(CELL_AW)
  ) u_next_enc (
      .i_data(next_wcell_r),
      .o_code(next_wcode)
  );

  agt_secded_inject #(
      .CODE_W(NEXT_CODE_W),
      .MEM   (MEM_PACKET_NEXT)
  ) u_next_inject (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_inject (i_ecc_inject),
      .i_we     (next_we_r),
      .i_code   (next_wcode),
      .o_code   (next_wcode_inj),
      .o_applied(next_inject_done)
  );

  assign o_injected = rec_inject_done || next_inject_done;

  agt_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(NEXT_CODE_W)
  ) u_next_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (next_re),
      .i_raddr(next_raddr),
      .o_rdata(next_rcode),
      .i_we   (next_we_r),
      .i_waddr(next_waddr_r),
      .i_wdata(next_wcode_inj)
  );

  agt_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(INFO_W)
  ) u_info_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (info_re),
      .i_raddr(info_raddr),
      .o_rdata(info_rdata),
      .i_we   (rs_r.kind == OP_ENQ),
      .i_waddr(enq_cell_r[CELL_AW-1:0]),
      .i_wdata(enq_info_r)
  );

  // ---------------------------------------------------------------------------
  // Flow record read and forwarding window
  // ---------------------------------------------------------------------------
  // The record RAM (read latency 2) is read in the cycle before the op is
  // issued, with the value iss_r takes, so its data meets the op in resolve.
  // A record is written two cycles after its op resolves, and a read misses
  // the write of its own cycle, so the four ops resolved before the current
  // one are forwarded. Only the newest (result1) can still wait for its head
  // from the packet-next memory.
  fq_result_t              result1_r;
  fq_result_t              result2_r;
  logic                    result3_valid_r;
  logic       [FLOW_W-1:0] result3_flow_r;
  fq_rec_t                 result3_rec_r;
  fq_rec_t                 result4_rec_r;
  logic                    match1_r;
  logic                    match2_r;
  logic                    match3_r;
  logic                    match4_r;
  logic                    iss_valid;
  logic                    rs_valid;

  assign iss_valid = (iss_r.kind != OP_NONE);
  assign rs_valid  = (rs_r.kind != OP_NONE);
  assign rec_re    = (iss_nxt.kind != OP_NONE);
  assign rec_raddr = iss_nxt.flow[FLOW_AW-1:0];

  always_ff @(posedge i_clk) begin
    match1_r <= iss_valid && rs_valid && (iss_r.flow == rs_r.flow);
    match2_r <= iss_valid && result1_r.valid && (iss_r.flow == result1_r.flow);
    match3_r <= iss_valid && result2_r.valid && (iss_r.flow == result2_r.flow);
    match4_r <= iss_valid && result3_valid_r && (iss_r.flow == result3_flow_r);
  end

  // Record decode
  logic [REC_W-1:0] rec_rword;
  logic             rec_corr;
  logic             rec_fatal;

  agt_secded_dec #(
      .DATA_W(REC_W)
  ) u_rec_dec (
      .i_code         (rec_rcode),
      .o_data         (rec_rword),
      .o_corrected    (rec_corr),
      .o_uncorrectable(rec_fatal),
      .o_syndrome     (rec_syndrome)
  );

  // New head of the last pop
  logic [CELL_AW-1:0] next_rword;
  logic               next_corr;
  logic               next_fatal;
  logic               pop1_next_fwd_r;
  logic [CELL_AW-1:0] pop1_next_cell_r;
  logic [ CELL_W-1:0] new_head;

  agt_secded_dec #(
      .DATA_W(CELL_AW)
  ) u_next_dec (
      .i_code         (next_rcode),
      .o_data         (next_rword),
      .o_corrected    (next_corr),
      .o_uncorrectable(next_fatal),
      .o_syndrome     (next_syndrome)
  );

  assign new_head = CELL_W'(pop1_next_fwd_r ? pop1_next_cell_r : next_rword);

  // Current record of the resolving op
  fq_rec_t forward1;
  fq_rec_t cur;
  logic    use_ram;

  always_comb begin
    forward1 = result1_r.rec;
    if (result1_r.head_pending) begin
      forward1.head = new_head;
    end
    use_ram = rs_valid && !match1_r && !match2_r && !match3_r && !match4_r;
    if (match1_r) begin
      cur = forward1;
    end else if (match2_r) begin
      cur = result2_r.rec;
    end else if (match3_r) begin
      cur = result3_rec_r;
    end else if (match4_r) begin
      cur = result4_rec_r;
    end else begin
      cur = rec_unpack(rec_rword);
    end
  end

  // ---------------------------------------------------------------------------
  // Resolve
  // ---------------------------------------------------------------------------
  logic    pop;
  logic    last;
  logic    activate;
  logic    flush_active;
  logic    flush_hit;
  fq_rec_t nxt;

  always_comb begin
    flush_active = (rs_r.kind == OP_FLUSH) && i_flush_run;
    last = (cur.head == cur.tail);
    activate = (rs_r.kind == OP_ENQ) && !cur.nonempty && !cur.sched;
    flush_hit = flush_active && rs_r.busy_ok && !cur.nonempty && !cur.sched;
    pop = cur.nonempty && ((rs_r.kind == OP_DEQ) || (flush_active && (rs_r.mode == FLUSH_DISCARD)));
    nxt = cur;
    unique case (rs_r.kind)
      OP_ENQ: begin
        if (!cur.nonempty) begin
          nxt.head = enq_cell_r;
        end
        nxt.tail     = enq_cell_r;
        nxt.nonempty = 1'b1;
        nxt.sched    = cur.sched || activate;
      end
      OP_DEQ: begin
        if (!pop || last) begin
          nxt.nonempty = 1'b0;
          nxt.sched    = 1'b0;
        end
      end
      OP_FLUSH: begin
        if (pop && last) begin
          nxt.nonempty = 1'b0;
        end
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result1_r <= '0;
      result2_r <= '0;
    end else begin
      result1_r.valid        <= rs_valid;
      result1_r.flow         <= rs_r.flow;
      result1_r.rec          <= nxt;
      result1_r.head_pending <= pop && !last;
      result2_r              <= result1_r;
      result2_r.rec          <= forward1;
      result2_r.head_pending <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result3_valid_r <= 1'b0;
    end else begin
      result3_valid_r <= result2_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    result3_flow_r <= result2_r.flow;
    result3_rec_r  <= result2_r.rec;
    result4_rec_r  <= result3_rec_r;
  end

  // Record write: sweep or write-back
  always_comb begin
    if (state_r == FQ_INIT) begin
      rec_we    = 1'b1;
      rec_waddr = sweep_r;
      rec_wdata = '0;
    end else begin
      rec_we    = result2_r.valid;
      rec_waddr = result2_r.flow[FLOW_AW-1:0];
      rec_wdata = rec_pack(result2_r.rec);
    end
  end

  // Append link, written in the cycle after the enqueue resolves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_we_r <= 1'b0;
    end else begin
      next_we_r <= (rs_r.kind == OP_ENQ) && cur.nonempty;
    end
  end

  always_ff @(posedge i_clk) begin
    next_waddr_r <= cur.tail[CELL_AW-1:0];
    next_wcell_r <= enq_cell_r[CELL_AW-1:0];
  end

  // ---------------------------------------------------------------------------
  // Pop stage (one cycle after resolve)
  // ---------------------------------------------------------------------------
  fq_op_e                   pop1_kind_r;
  logic        [FLOW_W-1:0] pop1_flow_r;
  flush_mode_e              pop1_mode_r;
  logic                     pop1_pop_r;
  logic                     pop1_last_r;
  logic        [CELL_W-1:0] pop1_head_r;
  logic                     pop1_next_read;

  assign next_re    = pop && !last;
  assign next_raddr = cur.head[CELL_AW-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop1_kind_r <= OP_NONE;
      pop1_pop_r  <= 1'b0;
    end else begin
      pop1_kind_r <= rs_r.kind;
      pop1_pop_r  <= pop;
    end
  end

  // A link written in the cycle it is read comes from the write register
  always_ff @(posedge i_clk) begin
    pop1_flow_r      <= rs_r.flow;
    pop1_mode_r      <= rs_r.mode;
    pop1_last_r      <= last;
    pop1_head_r      <= cur.head;
    pop1_next_fwd_r  <= next_we_r && (next_waddr_r == cur.head[CELL_AW-1:0]);
    pop1_next_cell_r <= next_wcell_r;
  end

  assign pop1_next_read = pop1_pop_r && !pop1_last_r;

  // The head is read in the resolve cycle and the new head in the next one;
  // the two never meet because an enqueue resolves between two pops.
  always_comb begin
    info_re    = pop || ((pop1_kind_r == OP_DEQ) && pop1_next_read);
    info_raddr = pop ? cur.head[CELL_AW-1:0] : new_head[CELL_AW-1:0];
  end

  // Egress, refund and flush outputs
  always_comb begin
    o_egr_push      = (pop1_kind_r == OP_DEQ) && pop1_pop_r;
    o_egr.flow      = pop1_flow_r;
    o_egr.head      = pop1_head_r;
    o_egr.info      = info_rdata;
    o_egr_release   = (pop1_kind_r == OP_DEQ);

    o_free_push     = (pop1_kind_r == OP_FLUSH) && pop1_pop_r;
    o_free.head     = pop1_head_r;
    o_free.cells    = len_cells(info_rdata.len);
    o_rel           = info_rdata.charge;
    o_flush_release = (pop1_kind_r == OP_FLUSH) && (pop1_mode_r == FLUSH_DISCARD);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_refund_valid <= 1'b0;
    end else begin
      o_refund_valid <= (pop1_kind_r == OP_DEQ);
    end
  end

  always_ff @(posedge i_clk) begin
    o_refund.cls         <= deq_cls_r;
    o_refund.charged_len <= deq_charged_r;
    o_refund.actual_len  <= pop1_pop_r ? info_rdata.len : '0;
    o_refund.empty       <= !pop1_pop_r;
  end

  // ---------------------------------------------------------------------------
  // Event pipeline
  // ---------------------------------------------------------------------------
  // Events leave in resolve order, so an idle event always goes out ahead of
  // the activation of the same flow that follows it.
  fq_ev_stage_t ev1_r;
  fq_ev_stage_t ev2_r;
  logic         ev3_push_r;
  logic         ev3_reserved_r;
  flow_ev_t     ev3_r;
  fq_ev_stage_t ev1_nxt;
  fq_ev_stage_t ev2_nxt;
  flow_ev_t     ev3_nxt;

  always_comb begin
    ev1_nxt                 = '0;
    ev1_nxt.reserved        = (rs_r.kind == OP_ENQ) || (rs_r.kind == OP_DEQ);
    ev1_nxt.from_deq        = (rs_r.kind == OP_DEQ);
    ev1_nxt.ev.flow         = rs_r.flow;
    ev1_nxt.ev.kind         = FEV_ACTIVATE;
    ev1_nxt.ev.head_len     = enq_info_r.len;
    ev1_nxt.ev.head_arrival = enq_info_r.arrival;
    if (rs_r.kind == OP_ENQ) begin
      ev1_nxt.push = activate;
    end else if (rs_r.kind == OP_DEQ) begin
      ev1_nxt.push    = pop;
      ev1_nxt.ev.kind = last ? FEV_IDLE : FEV_CONTINUE;
    end

    ev2_nxt = ev1_r;
    if (ev1_r.from_deq) begin
      ev2_nxt.ev.dep_len      = info_rdata.len;
      ev2_nxt.ev.head_len     = '0;
      ev2_nxt.ev.head_arrival = '0;
    end

    ev3_nxt = ev2_r.ev;
    if (ev2_r.from_deq && (ev2_r.ev.kind == FEV_CONTINUE)) begin
      ev3_nxt.head_len     = info_rdata.len;
      ev3_nxt.head_arrival = info_rdata.arrival;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev1_r          <= '0;
      ev2_r          <= '0;
      ev3_push_r     <= 1'b0;
      ev3_reserved_r <= 1'b0;
    end else begin
      ev1_r          <= ev1_nxt;
      ev2_r          <= ev2_nxt;
      ev3_push_r     <= ev2_r.push;
      ev3_reserved_r <= ev2_r.reserved;
    end
  end

  always_ff @(posedge i_clk) begin
    ev3_r <= ev3_nxt;
  end

  assign o_ev_push     = ev3_push_r;
  assign o_ev_reserved = ev3_reserved_r;
  assign o_ev          = ev3_r;

  // ---------------------------------------------------------------------------
  // Flush status
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_flush_hit <= 1'b0;
    end else begin
      o_flush_hit <= flush_hit;
    end
  end

  assign o_flush_inflight = (dpend_r.kind == OP_FLUSH) || (iss_r.kind == OP_FLUSH) ||
                            (rs_r.kind == OP_FLUSH) || (pop1_kind_r == OP_FLUSH);

  // ---------------------------------------------------------------------------
  // SECDED status
  // ---------------------------------------------------------------------------
  logic next_used;

  assign next_used = pop1_next_read && !pop1_next_fwd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc_corr  <= 1'b0;
      o_ecc_fatal <= 1'b0;
    end else begin
      o_ecc_corr  <= (use_ram && rec_corr) || (next_used && next_corr);
      o_ecc_fatal <= (use_ram && rec_fatal) || (next_used && next_fatal);
    end
  end

  // Error capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc_capt_rec  <= '0;
      o_ecc_capt_next <= '0;
    end else begin
      o_ecc_capt_rec.corr      <= use_ram && rec_corr;
      o_ecc_capt_rec.fatal     <= use_ram && rec_fatal;
      o_ecc_capt_rec.addr      <= ECC_ADDR_W'(rs_r.flow[FLOW_AW-1:0]);
      o_ecc_capt_rec.syndrome  <= ECC_SYND_W'(rec_syndrome);
      o_ecc_capt_next.corr     <= next_used && next_corr;
      o_ecc_capt_next.fatal    <= next_used && next_fatal;
      o_ecc_capt_next.addr     <= ECC_ADDR_W'(pop1_head_r[CELL_AW-1:0]);
      o_ecc_capt_next.syndrome <= ECC_SYND_W'(next_syndrome);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Ops alternate enqueue and dequeue position
  ap_enq_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (iss_r.kind == OP_ENQ) |-> phase_r);
  ap_deq_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (iss_r.kind == OP_DEQ || iss_r.kind == OP_FLUSH) |-> !phase_r);
  ap_info_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pop && (pop1_kind_r == OP_DEQ) && pop1_next_read));
  ap_no_op_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == FQ_INIT) |-> !result2_r.valid && !iss_valid);
  ap_pending_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !result2_r.head_pending);
  ap_pending_into_enq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (match1_r && result1_r.head_pending) |-> (rs_r.kind == OP_ENQ));
  ap_nonempty_scheduled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rs_valid && !o_ecc_fatal && !(use_ram && rec_fatal)) |-> (!nxt.nonempty || nxt.sched));
  ap_flow_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) iss_valid |-> (32'(iss_r.flow) < FLOWS));
  ap_cell_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (slot_start && i_enq_take) |-> (32'(i_enq.head) < CELLS));
`endif

endmodule
