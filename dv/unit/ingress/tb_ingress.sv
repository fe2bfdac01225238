// =============================================================================
// tb_ingress.sv : agt_ingress unit testbench with buffer and queue models
// =============================================================================

module tb_ingress;
  import agt_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned FLOWS = 1024;
  localparam int unsigned CELLS = 1024;
  localparam int unsigned POOL = 384;
  localparam int unsigned PKTS = 160;
  localparam int unsigned MAX_LEN = 2500;
  localparam int unsigned ORDER_FLOW = 200;
  localparam int unsigned WATCHDOG = 300000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                       clk;
  logic                                       rst_n;
  logic                                       init_done;
  logic                                       fatal;
  logic        [  TIME_W-1:0]                 now;
  logic        [ NUM_SRC-1:0]                 src_tvalid;
  logic        [ NUM_SRC-1:0]                 src_tready;
  logic        [ NUM_SRC-1:0]                 src_tlast;
  logic        [ NUM_SRC-1:0][    DATA_W-1:0] src_tdata;
  logic        [ NUM_SRC-1:0][    KEEP_W-1:0] src_tkeep;
  logic        [ NUM_SRC-1:0][TUSER_IN_W-1:0] src_tuser;
  logic                                       adm_req_valid;
  adm_req_t                                   adm_req;
  logic                                       adm_rsp_valid;
  adm_rsp_t                                   adm_rsp;
  logic        [ NUM_SRC-1:0][ NUM_CLASS-1:0] adm_hold;
  logic        [ NUM_SRC-1:0]                 stage_valid;
  logic        [ NUM_SRC-1:0][   CLASS_W-1:0] stage_cls;
  logic        [ NUM_SRC-1:0][     LEN_W-1:0] stage_len;
  logic        [ NUM_SRC-1:0]                 stage_next_valid;
  logic        [ NUM_SRC-1:0][   CLASS_W-1:0] stage_next_cls;
  logic        [ NUM_SRC-1:0][     LEN_W-1:0] stage_next_len;
  logic        [ NUM_SRC-1:0]                 stage_pop;
  logic                                       alloc_valid;
  logic        [  CELL_W-1:0]                 alloc_cell;
  logic                                       alloc_take;
  logic                                       cb_wr_valid;
  cb_wr_t                                     cb_wr;
  logic                                       cb_wr_ready;
  logic        [WR_SEQ_W-1:0]                 cb_wr_done_seq;
  logic                                       link_valid;
  cb_link_t                                   link;
  logic                                       free_valid;
  free_pkt_t                                  free_pkt;
  logic                                       free_ready;
  logic                                       rel_valid;
  adm_charge_t                                rel;
  logic                                       rel_ready;
  logic                                       enq_valid;
  enq_req_t                                   enq;
  logic                                       enq_ready;
  logic        [  FLOW_W-1:0]                 query_flow;
  logic                                       flush_busy;
  logic                                       stat_valid;
  in_stat_t                                   stat;

  agt_ingress #(
      .FLOWS(FLOWS),
      .CELLS(CELLS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_init_done       (init_done),
      .i_fatal           (fatal),
      .i_now             (now),
      .i_src_tvalid      (src_tvalid),
      .o_src_tready      (src_tready),
      .i_src_tlast       (src_tlast),
      .i_src_tdata       (src_tdata),
      .i_src_tkeep       (src_tkeep),
      .i_src_tuser       (src_tuser),
      .o_adm_req_valid   (adm_req_valid),
      .o_adm_req         (adm_req),
      .i_adm_rsp_valid   (adm_rsp_valid),
      .i_adm_rsp         (adm_rsp),
      .i_adm_hold        (adm_hold),
      .o_stage_valid     (stage_valid),
      .o_stage_cls       (stage_cls),
      .o_stage_len       (stage_len),
      .o_stage_next_valid(stage_next_valid),
      .o_stage_next_cls  (stage_next_cls),
      .o_stage_next_len  (stage_next_len),
      .o_stage_pop       (stage_pop),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_cell      (alloc_cell),
      .o_alloc_take      (alloc_take),
      .o_cb_wr_valid     (cb_wr_valid),
      .o_cb_wr           (cb_wr),
      .i_cb_wr_ready     (cb_wr_ready),
      .i_cb_wr_done_seq  (cb_wr_done_seq),
      .o_cb_link_wr_valid(link_valid),
      .o_cb_link_wr      (link),
      .o_free_valid      (free_valid),
      .o_free            (free_pkt),
      .i_free_ready      (free_ready),
      .o_rel_valid       (rel_valid),
      .o_rel             (rel),
      .i_rel_ready       (rel_ready),
      .o_enq_valid       (enq_valid),
      .o_enq             (enq),
      .i_enq_ready       (enq_ready),
      .i_flush_query_flow(query_flow),
      .o_flush_busy      (flush_busy),
      .o_stat_valid      (stat_valid),
      .o_stat            (stat)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned cycle = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, msg);
    if (errors > 10) $fatal(1, "FAIL too many errors");
  endfunction

  function automatic int rnd(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + 1;
    if (cycle > WATCHDOG) $fatal(1, "FAIL watchdog at cycle %0d", cycle);
  end

  // ---------------------------------------------------------------------------
  // Packets
  // ---------------------------------------------------------------------------
  typedef enum {
    K_GOOD,
    K_ADM_DROP,
    K_OVER,
    K_NO_LAST,
    K_EARLY,
    K_KEEP
  } kind_e;

  typedef struct {
    int          uid;
    int          src;
    int flow;
    int          cls;
    int          len;
    bit          ecn;
    kind_e       kind;
    int          beats;
    adm_rsp_t    rsp;
    // Expected result
    in_outcome_e outcome;
    err_e        err;
    int          cells;
    int          last_idx;
  } pkt_t;

  pkt_t pkts  [      $];
  int   src_q [NUM_SRC] [$];  // uids per source in send order
  int   req_q [NUM_SRC] [$];  // uids awaiting their admission request
  int   stat_q[NUM_SRC] [$];  // uids awaiting their statistics event

  function automatic logic [KEEP_W-1:0] keep_of(input int len, input int k);
    int exp;
    exp = (len + 63) / 64;
    if (k < exp) return '1;
    if (len % 64 == 0) return '1;
    return (KEEP_W'(1) << (len % 64)) - KEEP_W'(1);
  endfunction

  function automatic logic [DATA_W-1:0] data_of(input int uid, input int k);
    logic [DATA_W-1:0] d;
    for (int w = 0; w < DATA_W / 32; w++) d[w*32+:32] = $urandom;
    d[31:0]  = uid;
    d[47:32] = 16'(k);
    return d;
  endfunction

  logic [DATA_W-1:0] sent_data[int][int];
  logic [KEEP_W-1:0] sent_keep[int][int];
  int bad_keep_beat[int];

  // Outcome from the beat rules
  function automatic void expect_outcome(ref pkt_t p);
    int exp;
    exp = (p.len + 63) / 64;
    p.last_idx = -1;
    if (p.rsp.verdict != ADM_ACCEPT) begin
      p.outcome = (p.rsp.verdict == ADM_DROP_CONGESTION) ? IN_DROP_CONG : IN_DROP_ERROR;
      p.err     = p.rsp.err;
      p.cells   = 0;
      return;
    end
    for (int k = 1; k <= p.beats; k++) begin
      bit last;
      last = (k == p.beats);
      if (k > exp) begin
        p.outcome = IN_DROP_ERROR;
        p.err     = ERR_OVERLENGTH;
        p.cells   = (k - 1 + 3) / 4;
        return;
      end
      if (last && k < exp) begin
        p.outcome = IN_DROP_ERROR;
        p.err     = ERR_EARLY_LAST;
        p.cells   = (k - 1 + 3) / 4;
        return;
      end
      if (sent_keep[p.uid][k-1] != keep_of(p.len, k)) begin
        p.outcome = IN_DROP_ERROR;
        p.err     = ERR_KEEP;
        p.cells   = (k - 1 + 3) / 4;
        return;
      end
      if (last) begin
        p.outcome  = IN_ENQUEUED;
        p.err      = ERR_NONE;
        p.cells    = (exp + 3) / 4;
        p.last_idx = k - 1;
        return;
      end
    end
  endfunction

  int order_share;

  function automatic void make_packet(input int s);
    pkt_t p;
    int   exp;
    int   pick;
    p.uid  = pkts.size();
    p.src  = s;
    p.flow = (rnd(0, 99) < order_share && s < 2) ? ORDER_FLOW : s * 8 + rnd(0, 7);
    p.cls  = rnd(0, NUM_CLASS - 1);
    p.len  = (rnd(0, 3) == 0) ? rnd(1, 64) : rnd(1, MAX_LEN);
    p.ecn  = 1'(rnd(0, 1));
    exp    = (p.len + 63) / 64;
    pick   = rnd(0, 99);
    if (p.flow == ORDER_FLOW) pick = 0;
    p.kind = (pick < 66) ? K_GOOD : (pick < 76) ? K_ADM_DROP : (pick < 82) ? K_OVER :
        (pick < 86) ? K_NO_LAST : (pick < 93) ? K_EARLY : K_KEEP;
    if (p.kind == K_EARLY && exp < 2) p.kind = K_OVER;
    case (p.kind)
      K_OVER:    p.beats = exp + rnd(1, 4);
      K_NO_LAST: p.beats = exp + rnd(24, 60);
      K_EARLY:   p.beats = rnd(1, exp - 1);
      default:   p.beats = exp;
    endcase
    for (int k = 0; k < p.beats; k++) begin
      sent_data[p.uid][k] = data_of(p.uid, k);
      sent_keep[p.uid][k] = keep_of(p.len, k + 1);
    end
    if (p.kind == K_KEEP) begin
      int k;
      int bit_idx;
      logic [KEEP_W-1:0] bad;
      k = rnd(0, exp - 1);
      bit_idx = rnd(0, KEEP_W - 1);
      bad = sent_keep[p.uid][k];
      bad[bit_idx] = !bad[bit_idx];
      sent_keep[p.uid][k] = bad;
    end
    // Scripted admission verdict
    p.rsp              = '0;
    p.rsp.verdict      = ADM_ACCEPT;
    p.rsp.ce           = 1'(rnd(0, 1));
    p.rsp.charge.pool  = pool_e'(rnd(0, 3));
    p.rsp.charge.src   = SRC_W'(s);
    p.rsp.charge.cls   = CLASS_W'(p.cls);
    p.rsp.charge.cells = PKT_CELLS_W'((p.len + 255) / 256);
    if (p.kind == K_ADM_DROP) begin
      p.rsp.charge.cells = '0;
      p.rsp.ce           = 1'b0;
      if (rnd(0, 1) == 0) begin
        p.rsp.verdict = ADM_DROP_CONGESTION;
      end else begin
        p.rsp.verdict = ADM_DROP_ERROR;
        p.rsp.err     = err_e'(rnd(1, 6));
      end
    end
    expect_outcome(p);
    pkts.push_back(p);
    src_q[s].push_back(p.uid);
    req_q[s].push_back(p.uid);
    stat_q[s].push_back(p.uid);
  endfunction

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------
  int gap_rate;
  int src_beat[NUM_SRC];
  int src_done;
  logic [TIME_W-1:0] last_accept[int];
  int first_accept_pending[int];  // flow -> packets whose first beat went in

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    always @(posedge clk) begin
      if (!rst_n) begin
        src_tvalid[s] <= 1'b0;
        src_beat[s] = 0;
      end else begin
        if (src_tvalid[s] && src_tready[s]) begin
          int uid;
          uid = src_q[s][0];
          if (src_beat[s] == 0) first_accept_pending[pkts[uid].flow]++;
          src_beat[s]++;
          if (src_beat[s] == pkts[uid].beats) begin
            last_accept[uid] = now;
            void'(src_q[s].pop_front());
            src_beat[s] = 0;
          end
        end
        if (!(src_tvalid[s] && !src_tready[s])) begin
          if (src_q[s].size() > 0 && rnd(0, 99) >= gap_rate) begin
            int uid;
            src_desc_t d;
            uid = src_q[s][0];
            d.flow = FLOW_W'(pkts[uid].flow);
            d.cls = CLASS_W'(pkts[uid].cls);
            d.len = LEN_W'(pkts[uid].len);
            d.ecn = pkts[uid].ecn;
            src_tvalid[s] <= 1'b1;
            src_tdata[s]  <= sent_data[uid][src_beat[s]];
            src_tkeep[s]  <= sent_keep[uid][src_beat[s]];
            src_tlast[s]  <= (src_beat[s] == pkts[uid].beats - 1);
            src_tuser[s]  <= (src_beat[s] == 0) ? TUSER_IN_W'(d) : TUSER_IN_W'($urandom);
          end else begin
            src_tvalid[s] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Staging seen by the admission hold
  // ---------------------------------------------------------------------------
  // Every transferred beat enters its source's staging with its TUSER as a
  // descriptor, and leaves at a pop. The head and the beat behind it must be
  // shown, and a pop of a first beat must be requested in the next cycle.
  typedef struct {
    src_desc_t desc;
    bit        first;
    bit        last;
  } staged_beat_t;

  staged_beat_t stage_m        [NUM_SRC] [$];
  bit           stage_first_m  [NUM_SRC];
  int           pop_req_src;
  src_desc_t    pop_req_desc;
  int unsigned  cov_stage_next;
  int unsigned  cov_stage_full;
  int unsigned  cov_stage_pops;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        stage_m[s].delete();
        stage_first_m[s] = 1;
      end
      pop_req_src = -1;
    end else begin
      // Request of the first beat popped last cycle
      if (pop_req_src >= 0) begin
        if (!adm_req_valid || int'(adm_req.src) != pop_req_src || adm_req.desc != pop_req_desc)
          fail($sformatf("first beat of source %0d popped but not requested", pop_req_src));
      end else if (adm_req_valid) begin
        fail("admission request without a first beat popped");
      end
      pop_req_src = -1;
      if (!$onehot0(stage_pop)) fail("more than one staging pop");
      for (int s = 0; s < NUM_SRC; s++) begin
        int n;
        n = stage_m[s].size();
        if (stage_valid[s] != (n > 0)) fail($sformatf("staging %0d valid %0b", s, stage_valid[s]));
        if (stage_next_valid[s] != (n > 1))
          fail($sformatf("staging %0d next valid %0b", s, stage_next_valid[s]));
        if (n > 0 && (stage_cls[s] != stage_m[s][0].desc.cls || stage_len[s] != stage_m[s][0].desc.len))
          fail($sformatf("staging %0d head class %0d length %0d", s, stage_cls[s], stage_len[s]));
        if (n > 1 && (stage_next_cls[s] != stage_m[s][1].desc.cls ||
                      stage_next_len[s] != stage_m[s][1].desc.len))
          fail($sformatf(
               "staging %0d next class %0d length %0d", s, stage_next_cls[s], stage_next_len[s]));
        if (stage_pop[s]) begin
          if (n == 0) begin
            fail($sformatf("staging %0d popped empty", s));
          end else begin
            staged_beat_t b;
            b = stage_m[s].pop_front();
            if (b.first) begin
              pop_req_src  = s;
              pop_req_desc = b.desc;
              if (adm_hold[s][b.desc.cls]) fail($sformatf("held first beat of %0d popped", s));
            end
            if (n > 1) cov_stage_next++;
            cov_stage_pops++;
          end
        end
        if (n == STAGE_BEATS) cov_stage_full++;
        if (src_tvalid[s] && src_tready[s]) begin
          staged_beat_t b;
          b.desc  = src_desc_t'(src_tuser[s]);
          b.first = stage_first_m[s];
          b.last  = src_tlast[s];
          stage_m[s].push_back(b);
          stage_first_m[s] = src_tlast[s];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Admission model: scripted verdicts, exactly ADM_LAT cycles later
  // ---------------------------------------------------------------------------
  logic     [NUM_SRC-1:0][NUM_CLASS-1:0] hold_prev;
  bit                                    rsp_pipe_valid[ADM_LAT];
  adm_rsp_t                              rsp_pipe      [ADM_LAT];
  int                                    hold_rate;

  always @(posedge clk) begin
    if (!rst_n) begin
      adm_rsp_valid <= 1'b0;
      adm_hold      <= '0;
      hold_prev     <= '0;
      for (int i = 0; i < ADM_LAT; i++) rsp_pipe_valid[i] = 0;
    end else begin
      bit v;
      adm_rsp_t r;
      v = 0;
      r = '0;
      if (adm_req_valid) begin
        int s;
        int uid;
        s = adm_req.src;
        if (req_q[s].size() == 0) begin
          fail("admission request with no packet");
        end else begin
          uid = req_q[s].pop_front();
          if (adm_req.desc.flow != FLOW_W'(pkts[uid].flow) ||
              adm_req.desc.len != LEN_W'(pkts[uid].len) ||
              adm_req.desc.cls != CLASS_W'(pkts[uid].cls) || adm_req.desc.ecn != pkts[uid].ecn)
            fail($sformatf("request src %0d does not match packet %0d", s, uid));
          if (hold_prev[s][adm_req.desc.cls]) fail("first beat merged while held");
          v = 1;
          r = pkts[uid].rsp;
        end
      end
      // Delay line of ADM_LAT - 1 stages plus the output register
      adm_rsp_valid <= rsp_pipe_valid[0];
      adm_rsp       <= rsp_pipe[0];
      for (int i = 0; i < ADM_LAT - 2; i++) begin
        rsp_pipe_valid[i] = rsp_pipe_valid[i+1];
        rsp_pipe[i]       = rsp_pipe[i+1];
      end
      rsp_pipe_valid[ADM_LAT-2] = v;
      rsp_pipe[ADM_LAT-2]       = r;
      // Random hold bits
      hold_prev <= adm_hold;
      for (int s = 0; s < NUM_SRC; s++)
      for (int c = 0; c < NUM_CLASS; c++)
      if (rnd(0, 999) < hold_rate) adm_hold[s][c] <= !adm_hold[s][c];
      else if (adm_hold[s][c] && rnd(0, 9) == 0) adm_hold[s][c] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Cell buffer model
  // ---------------------------------------------------------------------------
  int free_list[$];
  int owner[CELLS];  // -1 free, -2 allocated and not written, else uid
  int link_of[CELLS];
  logic [DATA_W-1:0] mem[CELLS][CELL_BEATS];
  bit mem_valid[CELLS][CELL_BEATS];
  int allocs;
  int wr_seq;
  int done_seq;
  typedef struct {
    int                seq;
    int                cell_id;
    int                beat;
    logic [DATA_W-1:0] data;
    int                ready_at;
  } pend_wr_t;
  pend_wr_t bank_q          [CELL_BEATS]                                             [$];
  bit       seq_done        [int];
  int       bank_delay      [CELL_BEATS];
  int       wr_ready_rate;
  int       last_write_order[         $];  // uids of good packets by last-beat write

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid <= 1'b0;
      cb_wr_ready <= 1'b0;
      cb_wr_done_seq <= '0;
    end else begin
      // Allocation
      if (alloc_take) begin
        int c;
        if (!alloc_valid) fail("take without a valid cell");
        c = free_list.pop_front();
        if (c != int'(alloc_cell)) fail("took a cell not offered");
        if (owner[c] != -1) fail($sformatf("cell %0d allocated twice", c));
        owner[c] = -2;
        allocs++;
      end
      // Writes
      if (cb_wr_valid && cb_wr_ready) begin
        int uid;
        int k;
        int b;
        pend_wr_t w;
        uid = int'(cb_wr.data[31:0]);
        k   = int'(cb_wr.data[47:32]);
        if (owner[cb_wr.cell_id] == -2) owner[cb_wr.cell_id] = uid;
        if (owner[cb_wr.cell_id] != uid)
          fail($sformatf(
               "write of packet %0d to cell %0d owned by %0d",
               uid,
               cb_wr.cell_id,
               owner[cb_wr.cell_id]
               ));
        if (int'(cb_wr.beat) != k % CELL_BEATS) fail("beat written at the wrong offset");
        if (uid < pkts.size() && pkts[uid].outcome == IN_ENQUEUED && k == pkts[uid].last_idx)
          last_write_order.push_back(uid);
        b          = (int'(cb_wr.cell_id) + int'(cb_wr.beat)) % CELL_BEATS;
        w.seq      = wr_seq;
        w.cell_id  = cb_wr.cell_id;
        w.beat     = cb_wr.beat;
        w.data     = cb_wr.data;
        w.ready_at = cycle + bank_delay[b] + rnd(0, 2);
        bank_q[b].push_back(w);
        wr_seq++;
      end
      // Banks retire in order, each at its own pace
      for (int b = 0; b < CELL_BEATS; b++) begin
        if (bank_q[b].size() > 0 && bank_q[b][0].ready_at <= cycle) begin
          pend_wr_t w;
          w = bank_q[b].pop_front();
          mem[w.cell_id][w.beat] = w.data;
          mem_valid[w.cell_id][w.beat] = 1;
          seq_done[w.seq] = 1;
        end
      end
      while (done_seq < wr_seq && seq_done.exists(
          done_seq
      )) begin
        seq_done.delete(done_seq);
        done_seq++;
      end
      cb_wr_done_seq <= WR_SEQ_W'(done_seq);
      if (link_valid) link_of[link.cell_id] = int'(link.next);
      // Next cycle
      alloc_valid <= (free_list.size() > 1) && (rnd(0, 9) != 0);
      alloc_cell  <= CELL_W'(free_list.size() > 0 ? free_list[0] : 0);
      cb_wr_ready <= (rnd(0, 99) < wr_ready_rate);
    end
  end


  // Walk a chain from head through the link model
  function automatic void chain(input int head, input int n, output int cells[$]);
    int c;
    cells = {};
    c = head;
    for (int i = 0; i < n; i++) begin
      cells.push_back(c);
      c = link_of[c];
    end
  endfunction

  function automatic void give_back(input int uid, input int cells[$]);
    foreach (cells[i]) begin
      if (owner[cells[i]] != uid)
        fail($sformatf("cell %0d of packet %0d owned by %0d", cells[i], uid, owner[cells[i]]));
      owner[cells[i]] = -1;
      for (int b = 0; b < CELL_BEATS; b++) mem_valid[cells[i]][b] = 0;
      free_list.push_back(cells[i]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Flow queue, egress, free and release models
  // ---------------------------------------------------------------------------
  int          enq_order      [    $];
  int          flow_enq_order [int]                                           [$];
  bit          enqueued       [int];
  int          frees_seen     [    $];  // uids freed through o_free, in order
  int          free_cells_seen[    $];
  adm_charge_t rel_seen       [    $];
  int          egress_q       [    $];
  int          egress_at      [    $];
  int          ready_rate;
  int          head_uid       [CELLS];

  always @(posedge clk) begin
    if (!rst_n) begin
      enq_ready  <= 1'b0;
      free_ready <= 1'b0;
      rel_ready  <= 1'b0;
    end else begin
      if (enq_valid && enq_ready) begin
        int uid;
        int cells[$];
        uid = owner[enq.head];
        if (uid < 0 || uid >= pkts.size()) begin
          fail($sformatf("enqueue of unowned cell %0d", enq.head));
        end else begin
          pkt_t p;
          p = pkts[uid];
          if (p.outcome != IN_ENQUEUED) fail($sformatf("packet %0d enqueued, expected drop", uid));
          if (enqueued.exists(uid)) fail("packet enqueued twice");
          enqueued[uid] = 1;
          if (enq.flow != FLOW_W'(p.flow) || enq.info.len != LEN_W'(p.len) ||
              enq.info.ce != p.rsp.ce || enq.info.charge != p.rsp.charge)
            fail($sformatf("enqueue fields of packet %0d", uid));
          if ((enq.info.arrival - last_accept[uid]) == '0 ||
              (enq.info.arrival - last_accept[uid]) > (now - last_accept[uid]))
            fail($sformatf(
                 "arrival %0d of packet %0d outside [%0d, %0d]",
                 enq.info.arrival,
                 uid,
                 last_accept[uid],
                 now
                 ));
          // Every beat in the SRAM with the data sent
          chain(enq.head, p.cells, cells);
          for (int k = 0; k <= p.last_idx; k++) begin
            int c;
            c = cells[k/CELL_BEATS];
            if (!mem_valid[c][k%CELL_BEATS])
              fail($sformatf("packet %0d beat %0d not written", uid, k));
            else if (mem[c][k%CELL_BEATS] != sent_data[uid][k])
              fail($sformatf("packet %0d beat %0d data", uid, k));
          end
          enq_order.push_back(uid);
          flow_enq_order[p.flow].push_back(uid);
          egress_q.push_back(uid);
          egress_at.push_back(cycle + rnd(5, 60));
          head_uid[enq.head] = uid;
        end
      end
      if (free_valid && free_ready) begin
        int uid;
        int cells[$];
        uid = owner[free_pkt.head];
        frees_seen.push_back(uid);
        free_cells_seen.push_back(int'(free_pkt.cells));
        chain(free_pkt.head, int'(free_pkt.cells), cells);
        give_back(uid, cells);
      end
      if (rel_valid && rel_ready) rel_seen.push_back(rel);
      // Egress frees enqueued packets later
      if (egress_q.size() > 0 && egress_at[0] <= cycle) begin
        int uid;
        int cells[$];
        int head;
        uid = egress_q.pop_front();
        void'(egress_at.pop_front());
        head = -1;
        foreach (head_uid[c]) if (head_uid[c] == uid && owner[c] == uid) head = c;
        if (head >= 0) begin
          chain(head, pkts[uid].cells, cells);
          head_uid[head] = -1;
          give_back(uid, cells);
        end
      end
      enq_ready  <= (rnd(0, 99) < ready_rate);
      free_ready <= (rnd(0, 99) < ready_rate);
      rel_ready  <= (rnd(0, 99) < ready_rate);
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics: one per packet, in order per source
  // ---------------------------------------------------------------------------
  int stats_seen;
  int kind_count [6];

  always @(posedge clk) begin
    if (rst_n && stat_valid) begin
      int s;
      int uid;
      s = stat.src;
      if (stat_q[s].size() == 0) begin
        fail("statistics event with no packet");
      end else begin
        pkt_t p;
        uid = stat_q[s].pop_front();
        p   = pkts[uid];
        stats_seen++;
        kind_count[p.kind]++;
        first_accept_pending[p.flow]--;
        if (stat.outcome != p.outcome || stat.err != p.err || stat.cls != CLASS_W'(p.cls) ||
            stat.len != LEN_W'(p.len) || stat.ce != p.rsp.ce)
          fail($sformatf(
               "stat of packet %0d: %p, expected outcome %0d err %0d", uid, stat, p.outcome, p.err
               ));
        if (p.outcome == IN_ENQUEUED && !enqueued.exists(uid)) fail("stat before enqueue");
        if (p.outcome == IN_DROP_ERROR && p.rsp.verdict == ADM_ACCEPT) begin
          // Error drop: one release of the stored charge, one free if cells were taken
          if (rel_seen.size() == 0 || rel_seen[0] != p.rsp.charge)
            fail($sformatf("release of packet %0d: %0d seen", uid, rel_seen.size()));
          if (rel_seen.size() > 0) void'(rel_seen.pop_front());
          if (p.cells > 0) begin
            if (frees_seen.size() == 0 || frees_seen[0] != uid || free_cells_seen[0] != p.cells)
              fail($sformatf("free of packet %0d (%0d cells)", uid, p.cells));
            if (frees_seen.size() > 0) begin
              void'(frees_seen.pop_front());
              void'(free_cells_seen.pop_front());
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flush query
  // ---------------------------------------------------------------------------
  int  in_flight[int];     // flow -> good packets with a write seen, not enqueued
  bit  started[int];
  bit  must_busy;
  bit  may_busy;
  int  query_age;

  always @(posedge clk) begin
    if (!rst_n) begin
      query_age = 0;
      must_busy = 0;
      may_busy  = 1;
    end else begin
      // Busy now reflects the state of the previous cycle
      if (query_age >= 2) begin
        if (must_busy && !flush_busy) fail($sformatf("flush busy low for flow %0d", query_flow));
        if (!may_busy && flush_busy) fail($sformatf("flush busy high for flow %0d", query_flow));
      end
      must_busy = in_flight.exists(query_flow) && in_flight[query_flow] > 0;
      may_busy  = first_accept_pending.exists(query_flow) && first_accept_pending[query_flow] > 0;
      // Bookkeeping of this cycle
      if (cb_wr_valid) begin
        int uid;
        uid = int'(cb_wr.data[31:0]);
        if (int'(cb_wr.data[47:32]) == 0 && uid < pkts.size() && pkts[uid].outcome == IN_ENQUEUED &&
            !started.exists(
                uid
            )) begin
          started[uid] = 1;
          in_flight[pkts[uid].flow]++;
        end
      end
      if (enq_valid && enq_ready) in_flight[enq.flow]--;
      query_age++;
    end
  end

  always @(negedge clk) begin
    if (rnd(0, 15) == 0) begin
      query_flow <= FLOW_W'(rnd(0, 1) ? ORDER_FLOW : rnd(0, 31));
      query_age = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  int unsigned seed;

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic run_until_done(input int limit);
    int guard;
    guard = 0;
    while (stats_seen < pkts.size() && guard < limit) begin
      idle(1);
      guard++;
    end
    if (stats_seen < pkts.size())
      fail($sformatf("%0d of %0d packets finished", stats_seen, pkts.size()));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ingress seed %0d", seed);
    rst_n         = 1'b0;
    init_done     = 1'b0;
    fatal         = 1'b0;
    now           = 32'h7fff_fff0;
    query_flow    = '0;
    gap_rate      = 30;
    hold_rate     = 2;
    ready_rate    = 70;
    wr_ready_rate = 75;
    order_share   = 0;
    allocs        = 0;
    wr_seq        = 0;
    done_seq      = 0;
    stats_seen    = 0;
    for (int c = 0; c < CELLS; c++) begin
      owner[c]    = -1;
      head_uid[c] = -1;
    end
    for (int c = 0; c < POOL; c++) free_list.push_back((c * 37) % CELLS);
    for (int b = 0; b < CELL_BEATS; b++) bank_delay[b] = 1;

    // One reset edge from the random power-up state, sources held until init
    // done
    for (int s = 0; s < NUM_SRC; s++) make_packet(s);
    idle(1);
    rst_n = 1'b1;
    repeat (20) begin
      idle(1);
      if (src_tready != '0) fail("tready before init done");
    end
    init_done = 1'b1;

    // Random traffic on all four sources
    for (int i = 1; i < PKTS; i++) for (int s = 0; s < NUM_SRC; s++) make_packet(s);
    run_until_done(120000);

    // One flow from two sources with one bank much slower
    order_share = 70;
    gap_rate    = 10;
    hold_rate   = 0;
    bank_delay  = '{0: 24, default: 1};
    for (int i = 0; i < PKTS / 2; i++) for (int s = 0; s < NUM_SRC; s++) make_packet(s);
    run_until_done(120000);
    bank_delay    = '{default: 1};

    // Full rate, no gaps, rare backpressure
    order_share   = 20;
    gap_rate      = 0;
    ready_rate    = 95;
    wr_ready_rate = 97;
    for (int i = 0; i < PKTS / 2; i++) for (int s = 0; s < NUM_SRC; s++) make_packet(s);
    run_until_done(120000);
    idle(100);

    // Fatal state: sources stopped
    for (int s = 0; s < NUM_SRC; s++) make_packet(s);
    fatal = 1'b1;
    repeat (20) begin
      idle(1);
      if (src_tready != '0) fail("tready in the fatal state");
    end

    // Final checks
    begin
      int exp_allocs;
      exp_allocs = 0;
      for (int u = 0; u < pkts.size() - NUM_SRC; u++) exp_allocs += pkts[u].cells;
      if (allocs != exp_allocs)
        fail($sformatf("%0d cells allocated, expected %0d", allocs, exp_allocs));
      if (free_list.size() != POOL)
        fail($sformatf("%0d of %0d cells free", free_list.size(), POOL));
      foreach (flow_enq_order[f]) begin
        int pos[$];
        pos = {};
        // Enqueues of one flow follow the order of their last-beat writes
        foreach (last_write_order[i])
        if (pkts[last_write_order[i]].flow == f) pos.push_back(last_write_order[i]);
        if (pos != flow_enq_order[f])
          fail($sformatf("flow %0d enqueue order %p, last beats %p", f, flow_enq_order[f], pos));
      end
      if (enq_order != last_write_order) fail("enqueue order differs from last-beat order");
      if (rel_seen.size() != 0 || frees_seen.size() != 0) fail("unmatched release or free");
      if (flow_enq_order[ORDER_FLOW].size() < 40) fail("ordering flow too short");
      for (int k = 0; k < 6; k++)
      if (kind_count[k] == 0) fail($sformatf("packet kind %0d unused", k));
      if (cov_stage_next == 0 || cov_stage_full == 0)
        fail($sformatf(
             "staging: %0d pops with a beat behind, %0d full cycles", cov_stage_next, cov_stage_full
             ));
      $display("packets %0d enqueued %0d kinds %p allocs %0d writes %0d", pkts.size(),
               enq_order.size(), kind_count, allocs, wr_seq);
      $display("staging pops %0d with a beat behind %0d full cycles %0d", cov_stage_pops,
               cov_stage_next, cov_stage_full);
    end
    if (errors == 0) begin
      $display("PASS tb_ingress seed %0d cycles %0d", seed, cycle);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_ingress %0d errors", errors);
    end
  end

endmodule
