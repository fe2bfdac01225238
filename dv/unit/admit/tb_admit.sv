// =============================================================================
// tb_admit.sv : agt_admit unit testbench with admission model
// =============================================================================

module tb_admit;
  import agt_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned FLOWS = 1024;
  localparam int unsigned CELLS = 8192;
  localparam int unsigned FLOW_COUNT = 1000;
  localparam int unsigned CFG_FLOWS = 48;
  localparam int unsigned WATCHDOG = 600000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                        clk;
  logic                                        rst_n;
  logic                                        init_done_in;
  logic                                        fatal;
  logic                                        init_done;
  logic                                        req_valid;
  adm_req_t                                    req;
  logic                                        rsp_valid;
  adm_rsp_t                                    rsp;
  logic        [   NUM_SRC-1:0][NUM_CLASS-1:0] hold;
  logic        [   NUM_SRC-1:0][NUM_CLASS-1:0] xoff;
  logic        [   NUM_REL-1:0]                rel_valid;
  adm_charge_t [   NUM_REL-1:0]                rel;
  logic        [   NUM_REL-1:0]                rel_ready;
  class_cfg_t  [ NUM_CLASS-1:0]                class_cfg;
  logic        [     LEN_W-1:0]                mtu;
  logic        [      FLOW_W:0]                flow_count;
  logic        [CELL_CNT_W-1:0]                shared_cells;
  logic                                        cfg_valid;
  cfg_req_t                                    cfg;
  logic                                        cfg_ack;
  flow_cfg_t                                   cfg_rdata;
  adm_occ_t                                    occ;
  logic        [   NUM_SRC-1:0][NUM_CLASS-1:0] xoff_ev;
  logic        [   NUM_SRC-1:0]                stage_valid;
  logic        [   NUM_SRC-1:0][  CLASS_W-1:0] stage_cls;
  logic        [   NUM_SRC-1:0][    LEN_W-1:0] stage_len;
  logic        [   NUM_SRC-1:0]                stage_next_valid;
  logic        [   NUM_SRC-1:0][  CLASS_W-1:0] stage_next_cls;
  logic        [   NUM_SRC-1:0][    LEN_W-1:0] stage_next_len;
  logic        [   NUM_SRC-1:0]                stage_pop;
  logic        [   NUM_SRC-1:0]                stage_fresh;

  agt_admit #(
      .FLOWS(FLOWS),
      .CELLS(CELLS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_init_done       (init_done_in),
      .i_fatal           (fatal),
      .o_init_done       (init_done),
      .i_adm_req_valid   (req_valid),
      .i_adm_req         (req),
      .o_adm_rsp_valid   (rsp_valid),
      .o_adm_rsp         (rsp),
      .o_adm_hold        (hold),
      .i_stage_valid     (stage_valid),
      .i_stage_cls       (stage_cls),
      .i_stage_len       (stage_len),
      .i_stage_next_valid(stage_next_valid),
      .i_stage_next_cls  (stage_next_cls),
      .i_stage_next_len  (stage_next_len),
      .i_stage_pop       (stage_pop),
      .o_src_xoff        (xoff),
      .i_rel_valid       (rel_valid),
      .i_rel             (rel),
      .o_rel_ready       (rel_ready),
      .i_class_cfg       (class_cfg),
      .i_mtu             (mtu),
      .i_flow_count      (flow_count),
      .i_shared_cells    (shared_cells),
      .i_cfg_valid       (cfg_valid),
      .i_cfg             (cfg),
      .o_cfg_ack         (cfg_ack),
      .o_cfg_rdata       (cfg_rdata),
      .o_occ             (occ),
      .o_xoff_ev         (xoff_ev)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned cycle = 0;

  task automatic fail(input string msg);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, msg);
    if (errors > 10) begin
      $fatal(1, "FAIL too many errors");
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "FAIL watchdog at cycle %0d", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  typedef struct {
    bit       valid;
    bit       flushing;
    bit [2:0] cls;
  } flow_ent_t;

  flow_ent_t   table_m          [    FLOWS];
  int          res_m            [NUM_CLASS];
  int          shr_m            [NUM_CLASS];
  int          hdrm_m           [NUM_CLASS];
  int          hsrc_m           [  NUM_SRC] [NUM_CLASS];
  int          used_m;
  bit          xoff_m           [  NUM_SRC] [NUM_CLASS];
  bit          xon_ok_m         [NUM_CLASS];
  bit          shared_charge;
  adm_charge_t relq_m           [  NUM_REL] [        $];
  int          rr_last_m;

  // Requests in the pipeline
  bit          stage1_valid;
  adm_req_t    stage1_req;
  bit          exp_valid;
  adm_rsp_t    exp_rsp;

  // Outstanding charges available for release
  adm_charge_t held_q           [        $];

  // Coverage counters
  int unsigned cov_err          [  NUM_ERR];
  int unsigned cov_pool         [        4];
  int unsigned cov_ce;
  int unsigned cov_cong;
  int unsigned cov_xoff_ev;
  int unsigned cov_xon;
  int unsigned cov_hold;
  int unsigned cov_rel          [  NUM_REL];
  int unsigned cov_rel_with_dec;
  int unsigned cov_alpha        [       16];
  int unsigned cov_jumbo_beyond;
  int unsigned cov_lossless_acc;
  int unsigned cov_overdraw;

  bit          check_hold;
  bit          overdraw_ok;
  int          flush_flow;

  // Room of each pool at the start of the last cycle, less the packets
  // merged in the three cycles before this one, and the MTU of that cycle
  int          res_base_m       [NUM_CLASS];
  int          hdrm_base_m      [NUM_CLASS];
  int          free_base_m;
  int          mtu_base_m;
  int unsigned rel_cycle_m;
  int unsigned cov_fresh;
  int unsigned cov_exempt;
  int unsigned cov_next_pop;
  int unsigned cov_short_pass;
  int unsigned cov_mtu_held;
  int unsigned cov_window;
  int unsigned cov_disabled;
  int unsigned cov_xon_equal;

  // State at the start of the next cycle, for rules that use registered state
  bit          stage1_touch;
  bit          xoff_ev_m        [  NUM_SRC] [NUM_CLASS];
  bit          xoff_ev_exp      [  NUM_SRC] [NUM_CLASS];
  int          hsrc_prev        [  NUM_SRC] [NUM_CLASS];
  int          shr_prev         [NUM_CLASS];
  int          thr_prev         [NUM_CLASS];

  function automatic int cells_of(input int len);
    return (len + 255) / 256;
  endfunction

  // The free count follows SHARED_CELLS one cycle late
  logic [CELL_CNT_W-1:0] shared_seen;

  function automatic int free_m();
    return int'(shared_seen) - used_m;
  endfunction

  function automatic int thr_m(input int c);
    int free;
    free = free_m();
    if (free <= 0) return 0;
    return free >> class_cfg[c].alpha_shift;
  endfunction

  function automatic err_e err_of(input adm_req_t r);
    flow_ent_t ent;
    if (int'(r.desc.flow) >= int'(flow_count) || int'(r.desc.flow) >= FLOWS) return ERR_FLOW_RANGE;
    ent = table_m[r.desc.flow];
    if (!ent.valid) return ERR_FLOW_INVALID;
    if (!class_cfg[r.desc.cls].enable) return ERR_CLASS_DISABLED;
    if (ent.cls != r.desc.cls) return ERR_CLASS_MISMATCH;
    if (ent.flushing) return ERR_FLUSHING;
    if (r.desc.len == 0 || r.desc.len > mtu) return ERR_LENGTH;
    return ERR_NONE;
  endfunction

  // Decision of the model, without side effects. A lossless packet that fits
  // no pool is charged beyond the threshold all the same (short).
  function automatic adm_rsp_t decide(input adm_req_t r, output bit touch, output bit short);
    adm_rsp_t o;
    int c, s, n;
    bit rf, sf, hf, bf;
    o = '0;
    touch = 0;
    short = 0;
    c = r.desc.cls;
    s = r.src;
    n = cells_of(r.desc.len);
    o.err = err_of(r);
    o.charge.src = r.src;
    o.charge.cls = r.desc.cls;
    if (o.err != ERR_NONE) begin
      o.verdict = ADM_DROP_ERROR;
      return o;
    end
    rf = res_m[c] + n <= class_cfg[c].min_cells;
    sf = shr_m[c] + n <= thr_m(c);
    hf = hdrm_m[c] + n <= class_cfg[c].hdrm_cells;
    bf = n <= free_m();
    o.verdict = ADM_ACCEPT;
    if (!class_cfg[c].lossless) begin
      if (rf) o.charge.pool = POOL_RESERVE;
      else if (sf) o.charge.pool = POOL_SHARED;
      else o.verdict = ADM_DROP_CONGESTION;
      if (o.verdict == ADM_ACCEPT && r.desc.ecn &&
          (res_m[c] + shr_m[c] + hdrm_m[c] >= class_cfg[c].ecn_cells))
        o.ce = 1;
    end else begin
      touch = xoff_m[s][c] || (!rf && !sf);
      if (xoff_m[s][c] && hf) o.charge.pool = POOL_HEADROOM;
      else if (rf) o.charge.pool = POOL_RESERVE;
      else if (sf) o.charge.pool = POOL_SHARED;
      else if (hf) o.charge.pool = POOL_HEADROOM;
      else begin
        o.charge.pool = POOL_BEYOND;
        short = !bf;
      end
    end
    if (o.verdict == ADM_ACCEPT) o.charge.cells = PKT_CELLS_W'(n);
    else o.charge.pool = POOL_RESERVE;
    return o;
  endfunction

  function automatic void apply(input adm_charge_t ch, input int sign);
    int n;
    n = int'(ch.cells) * sign;
    case (ch.pool)
      POOL_RESERVE: res_m[ch.cls] += n;
      POOL_HEADROOM: begin
        hdrm_m[ch.cls] += n;
        hsrc_m[ch.src][ch.cls] += n;
      end
      default: begin
        shr_m[ch.cls] += n;
        used_m += n;
      end
    endcase
  endfunction

  // Cells a pending request may take from a pool of class c
  function automatic int pend_of(input bit valid, input adm_req_t r, input bit any_class,
                                 input int c);
    if (!valid || (!any_class && int'(r.desc.cls) != c)) return 0;
    return cells_of(int'(r.desc.len));
  endfunction

  // Pool room in cells for the first beat at the head of source s in this
  // cycle, after the packets merged in the three cycles before it
  function automatic bit pool_room(input int s);
    int c;
    int n;
    int rc;
    int ra;
    c  = stage_cls[s];
    n  = cells_of(int'(stage_len[s]));
    rc = pend_of(req_valid, req, 0, c);
    ra = pend_of(req_valid, req, 1, c);
    return (res_base_m[c] - rc >= n) || (hdrm_base_m[c] - rc >= n) || (free_base_m - ra >= n);
  endfunction

  // Only an enabled lossless class is held for room
  function automatic bit held_class(input int c);
    return class_cfg[c].lossless && class_cfg[c].enable;
  endfunction

  // Hold of the staged first beat of source s in this cycle
  function automatic bit hold_exp(input int s);
    int c;
    c = stage_cls[s];
    if (!held_class(c)) return 0;
    if (stage_fresh[s]) return 1;
    if (stage_len[s] == 0 || int'(stage_len[s]) > mtu_base_m) return 0;
    return !pool_room(s);
  endfunction

  // Limits less occupancy at the start of this cycle, less the request decided
  // in it when free of errors and the request read in it
  function automatic void base_update();
    bit dec_ok;
    dec_ok = stage1_valid && (err_of(stage1_req) == ERR_NONE);
    for (int c = 0; c < NUM_CLASS; c++) begin
      int pend;
      pend = pend_of(dec_ok, stage1_req, 0, c) + pend_of(req_valid, req, 0, c);
      res_base_m[c] = int'(class_cfg[c].min_cells) - res_m[c] - pend;
      hdrm_base_m[c] = int'(class_cfg[c].hdrm_cells) - hdrm_m[c] - pend;
    end
    free_base_m = free_m() - pend_of(dec_ok, stage1_req, 1, 0) - pend_of(req_valid, req, 1, 0);
    mtu_base_m  = int'(mtu);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle model
  // ---------------------------------------------------------------------------
  bit rel_fire[NUM_REL];

  always @(posedge clk) begin
    if (rst_n && init_done_in) begin
      // Outputs of this cycle against the model state
      for (int c = 0; c < NUM_CLASS; c++) begin
        if (int'(occ.class_cells[c]) != res_m[c] + shr_m[c] + hdrm_m[c])
          fail($sformatf(
               "class %0d cells %0d model %0d",
               c,
               occ.class_cells[c],
               res_m[c] + shr_m[c] + hdrm_m[c]
               ));
        if (int'(occ.hdrm_cells[c]) != hdrm_m[c])
          fail($sformatf("class %0d headroom %0d model %0d", c, occ.hdrm_cells[c], hdrm_m[c]));
        for (int s = 0; s < NUM_SRC; s++) begin
          if (xoff[s][c] != xoff_m[s][c])
            fail($sformatf("xoff[%0d][%0d] %0b model %0b", s, c, xoff[s][c], xoff_m[s][c]));
          if (check_hold && !held_class(c) && hold[s][c])
            fail($sformatf("hold[%0d][%0d] set for a lossy or disabled class", s, c));
          if (xoff_ev[s][c] != xoff_ev_exp[s][c]) fail($sformatf("xoff event [%0d][%0d]", s, c));
        end
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        if (stage_valid[s]) begin
          bit h;
          int c;
          c = stage_cls[s];
          h = hold[s][c];
          if (check_hold && (h != hold_exp(s)))
            fail($sformatf(
                 "hold[%0d][%0d] %0b model %0b (len %0d fresh %0b)",
                 s,
                 c,
                 h,
                 hold_exp(
                     s
                 ),
                 stage_len[s],
                 stage_fresh[s]
                 ));
          if (class_cfg[c].lossless && !class_cfg[c].enable && !h) cov_disabled++;
          if (held_class(c)) begin
            if (h && !stage_fresh[s]) cov_hold++;
            if (h && stage_fresh[s]) cov_fresh++;
            if (!h && !stage_fresh[s] && !pool_room(s)) cov_exempt++;
            if (!h && !stage_fresh[s] && pool_room(
                    s
                ) && cells_of(
                    int'(stage_len[s])
                ) < cells_of(
                    int'(mtu)
                ))
              for (int t = 0; t < NUM_SRC; t++)
              if (stage_valid[t] && t != s && stage_cls[t] == c && !stage_fresh[t] &&
                  hold[t][c] && stage_len[t] == mtu)
                cov_short_pass++;
          end
        end
        if (stage_pop[s] && stage_next_valid[s]) cov_next_pop++;
      end
      if (int'(occ.shared_cells) != used_m)
        fail($sformatf("shared cells %0d model %0d", occ.shared_cells, used_m));

      // Response of the request decided last cycle
      if (rsp_valid != exp_valid) fail("response valid");
      if (rsp_valid && exp_valid) begin
        if (rsp.verdict != exp_rsp.verdict || rsp.err != exp_rsp.err || rsp.ce != exp_rsp.ce ||
            (rsp.verdict == ADM_ACCEPT && rsp.charge != exp_rsp.charge))
          fail($sformatf("response %p model %p", rsp, exp_rsp));
        if (rsp.verdict == ADM_ACCEPT) held_q.push_back(rsp.charge);
      end

      // Decision of the request merged two cycles ago
      base_update();
      exp_valid = stage1_valid;
      if (stage1_valid) begin
        bit touch;
        bit short;
        int c;
        int s;
        c = stage1_req.desc.cls;
        s = stage1_req.src;
        exp_rsp = decide(stage1_req, touch, short);
        if (short) begin
          if (overdraw_ok) cov_overdraw++;
          else fail($sformatf("lossless request %p found no pool with room", stage1_req));
        end
        cov_err[exp_rsp.err]++;
        if (exp_rsp.verdict == ADM_ACCEPT) begin
          cov_pool[exp_rsp.charge.pool]++;
          if (class_cfg[c].lossless) cov_lossless_acc++;
          if (!class_cfg[c].lossless) cov_alpha[class_cfg[c].alpha_shift]++;
          if (exp_rsp.charge.pool == POOL_BEYOND && exp_rsp.charge.cells >= 32) cov_jumbo_beyond++;
          if (exp_rsp.ce) cov_ce++;
          apply(exp_rsp.charge, 1);
        end
        if (exp_rsp.verdict == ADM_DROP_CONGESTION) begin
          cov_cong++;
          if (class_cfg[c].lossless) fail("lossless packet dropped for congestion");
        end
        if (touch && !xoff_m[s][c]) cov_xoff_ev++;
        stage1_touch = touch;
      end else begin
        stage1_touch = 0;
      end

      // Release applied this cycle: round robin over queues
      begin
        int pick;
        pick = -1;
        for (int step = 1; step <= NUM_REL; step++) begin
          int idx;
          idx = (rr_last_m + step) % NUM_REL;
          if (pick < 0 && relq_m[idx].size() > 0) pick = idx;
        end
        if (pick >= 0) begin
          apply(relq_m[pick].pop_front(), -1);
          rr_last_m   = pick;
          rel_cycle_m = cycle;
          if (stage1_valid) cov_rel_with_dec++;
        end
      end

      // Releases accepted this cycle become eligible next cycle
      for (int r = 0; r < NUM_REL; r++) begin
        if (rel_valid[r] && rel_ready[r]) begin
          relq_m[r].push_back(rel[r]);
          cov_rel[r]++;
        end
      end

      // XOFF, XON and hold for the next cycle
      shared_charge = stage1_valid && exp_rsp.verdict == ADM_ACCEPT &&
          exp_rsp.charge.pool inside {POOL_SHARED, POOL_BEYOND};
      for (int c = 0; c < NUM_CLASS; c++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          bit set;
          bit clr;
          set = stage1_valid && stage1_touch && exp_rsp.verdict == ADM_ACCEPT &&
              stage1_req.desc.cls == c && stage1_req.src == s;
          clr = xon_ok_m[c] && (hsrc_prev[s][c] == 0);
          xoff_ev_m[s][c] = set && !xoff_m[s][c];
          if (xoff_m[s][c] && !set && clr) cov_xon++;
          xoff_m[s][c] = set || (xoff_m[s][c] && !clr);
        end
      end
      for (int c = 0; c < NUM_CLASS; c++) begin
        bit own_charge;
        // A shared charge in this cycle voids the lagged threshold test, so
        // XON is never granted on counters the charge has already overtaken.
        // The zero test is voided only by a charge of the class itself.
        own_charge = shared_charge && (stage1_req.desc.cls == c);
        xon_ok_m[c] = !class_cfg[c].lossless ||
            (!shared_charge && (shr_prev[c] + class_cfg[c].xon_offset <= thr_prev[c])) ||
            (!own_charge && (shr_prev[c] == 0));
      end
      xoff_ev_exp = xoff_ev_m;
      snapshot();

      // A configuration write reaches requests from its ack cycle on
      if (cfg_ack) begin
        case (cfg.op)
          CFG_WRITE: begin
            table_m[cfg.flow].valid = cfg.data.valid;
            table_m[cfg.flow].cls   = cfg.data.cls;
          end
          CFG_FLUSH_SET: table_m[cfg.flow].flushing = 1;
          CFG_FLUSH_CLR: table_m[cfg.flow].flushing = 0;
          default: ;
        endcase
      end

      // Request driven this cycle is decided next cycle
      stage1_valid = req_valid;
      stage1_req   = req;
    end
    shared_seen = shared_cells;
  end

  function automatic void snapshot();
    for (int c = 0; c < NUM_CLASS; c++) begin
      shr_prev[c] = shr_m[c];
      thr_prev[c] = thr_m(c);
      for (int s = 0; s < NUM_SRC; s++) hsrc_prev[s][c] = hsrc_m[s][c];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned seed;
  int          req_rate;
  int          rel_rate;
  int          jumbo_rate;
  bit          traffic_on;
  bit          rel_on;
  int          src_only;
  int          cls_only;
  int          len_fixed;
  int          len_max;
  int          src_skip;

  function automatic int rnd(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // Staging of each source, as ingress keeps it. A first beat is transferred
  // into its source's staging, merged from the head when its hold is clear,
  // and requested in the cycle after its merge.
  typedef struct {
    adm_req_t req;
    bit       fresh;
  } staged_t;

  staged_t     stq        [NUM_SRC] [$];
  adm_req_t    directed_q [      $];
  int          merge_rate;
  int          rr_merge;
  bit          merge_go;
  int          merge_pick;
  int unsigned last_merge [NUM_SRC];

  function automatic int staged_count();
    int n;
    n = 0;
    for (int s = 0; s < NUM_SRC; s++) n += stq[s].size();
    return n;
  endfunction

  // Merge: one first beat per cycle, round robin over sources not held
  always_comb begin
    merge_pick = -1;
    stage_pop  = '0;
    if (merge_go) begin
      for (int step = 1; step <= NUM_SRC; step++) begin
        int s;
        s = (rr_merge + step) % NUM_SRC;
        if (merge_pick < 0 && stage_valid[s] && !hold[s][stage_cls[s]]) merge_pick = s;
      end
    end
    if (merge_pick >= 0) stage_pop[merge_pick] = 1'b1;
  end

  function automatic adm_req_t random_req();
    adm_req_t r;
    r = '0;
    r.src = SRC_W'(src_only >= 0 ? src_only : rnd(0, NUM_SRC - 1));
    if (src_only < 0 && src_skip >= 0) r.src = SRC_W'((src_skip + rnd(1, NUM_SRC - 1)) % NUM_SRC);
    case (rnd(
        0, 19
    ))
      0: r.desc.flow = FLOW_W'(rnd(FLOW_COUNT, 16383));
      1: r.desc.flow = FLOW_W'(rnd(CFG_FLOWS, FLOW_COUNT - 1));
      default: r.desc.flow = FLOW_W'(rnd(0, CFG_FLOWS - 1));
    endcase
    if (flush_flow >= 0 && rnd(0, 1) == 0) r.desc.flow = FLOW_W'(flush_flow);
    if (cls_only >= 0) r.desc.flow = FLOW_W'(cls_only);
    r.desc.cls = table_m[r.desc.flow%FLOWS].cls;
    if (cls_only < 0 && rnd(0, 29) == 0) r.desc.cls = CLASS_W'(rnd(0, NUM_CLASS - 1));
    case (cls_only >= 0 ? 2 : rnd(
        0, 39
    ))
      0: r.desc.len = '0;
      1: r.desc.len = LEN_W'(int'(mtu) + rnd(1, 100));
      default: begin
        if (rnd(0, 99) < jumbo_rate) r.desc.len = mtu;
        else r.desc.len = LEN_W'(rnd(1, len_max > 0 ? len_max : int'(mtu)));
      end
    endcase
    if (len_fixed > 0) r.desc.len = LEN_W'(len_fixed);
    r.desc.ecn = 1'(rnd(0, 1));
    return r;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !init_done_in) begin
      req_valid        <= 1'b0;
      merge_go         <= 1'b0;
      stage_valid      <= '0;
      stage_next_valid <= '0;
      stage_fresh      <= '0;
      rr_merge = NUM_SRC - 1;
    end else begin
      adm_req_t r;
      bit push;
      // Merge of this cycle, requested in the next
      req_valid <= (merge_pick >= 0);
      if (merge_pick >= 0) begin
        req <= stq[merge_pick][0].req;
        void'(stq[merge_pick].pop_front());
        rr_merge = merge_pick;
        last_merge[merge_pick] = cycle;
      end
      for (int s = 0; s < NUM_SRC; s++) foreach (stq[s][i]) stq[s][i].fresh = 0;

      // One transfer per cycle, directed packets first
      push = 0;
      if (directed_q.size() > 0) begin
        r = directed_q[0];
        if (stq[r.src].size() < STAGE_BEATS) begin
          void'(directed_q.pop_front());
          push = 1;
        end
      end else if (traffic_on && (rnd(0, 99) < req_rate)) begin
        r = random_req();
        push = (stq[r.src].size() < STAGE_BEATS);
      end
      if (push) stq[r.src].push_back('{req: r, fresh: 1});

      // Staging outputs for the next cycle
      for (int s = 0; s < NUM_SRC; s++) begin
        stage_valid[s]      <= (stq[s].size() > 0);
        stage_next_valid[s] <= (stq[s].size() > 1);
        stage_cls[s]        <= (stq[s].size() > 0) ? stq[s][0].req.desc.cls : CLASS_W'(rnd(0, 7));
        stage_len[s]        <= (stq[s].size() > 0) ? stq[s][0].req.desc.len : LEN_W'($urandom);
        stage_fresh[s]      <= (stq[s].size() > 0) ? stq[s][0].fresh : 1'b0;
        stage_next_cls[s]   <= (stq[s].size() > 1) ? stq[s][1].req.desc.cls : CLASS_W'(rnd(0, 7));
        stage_next_len[s]   <= (stq[s].size() > 1) ? stq[s][1].req.desc.len : LEN_W'($urandom);
      end
      merge_go <= (rnd(0, 99) < merge_rate);
    end
  end

  // Release drivers, one per requester, valid held until ready
  for (genvar rq = 0; rq < NUM_REL; rq++) begin : g_rel_drv
    always @(posedge clk) begin
      if (!rst_n) begin
        rel_valid[rq] <= 1'b0;
      end else if (rel_valid[rq] && !rel_ready[rq]) begin
        // hold
      end else if (rel_on && held_q.size() > 0 && rnd(0, 99) < rel_rate) begin
        int idx;
        idx = rnd(0, held_q.size() - 1);
        rel[rq]       <= held_q[idx];
        rel_valid[rq] <= 1'b1;
        held_q.delete(idx);
      end else begin
        rel_valid[rq] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration bus
  // ---------------------------------------------------------------------------
  task automatic cfg_op(input cfg_op_e op, input int flow, input bit valid, input int cls,
                        output flow_cfg_t rdata);
    int waited;
    @(negedge clk);
    cfg_valid      = 1'b1;
    cfg            = '0;
    cfg.op         = op;
    cfg.flow       = FLOW_W'(flow);
    cfg.data.valid = valid;
    cfg.data.cls   = CLASS_W'(cls);
    waited         = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 20) fail("configuration ack timeout");
    end while (!cfg_ack && waited <= 20);
    rdata = cfg_rdata;
    @(negedge clk);
    cfg_valid = 1'b0;
  endtask

  task automatic check_read(input int flow);
    flow_cfg_t rd;
    flow_cfg_t exp;
    cfg_op(CFG_READ, flow, 0, 0, rd);
    exp = '0;
    exp.valid = table_m[flow].valid;
    exp.flushing = table_m[flow].flushing;
    exp.cls = table_m[flow].cls;
    if (rd != exp) fail($sformatf("flow %0d read %p expected %p", flow, rd, exp));
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic set_classes(input int variant);
    for (int c = 0; c < NUM_CLASS; c++) begin
      class_cfg[c]             = '0;
      class_cfg[c].enable      = 1'b1;
      class_cfg[c].lossless    = (c == 3 || c == 6);
      class_cfg[c].alpha_shift = 4'((c + variant) % 5);
      class_cfg[c].min_cells   = CELL_CNT_W'(rnd(0, 40));
      class_cfg[c].hdrm_cells  = CELL_CNT_W'(class_cfg[c].lossless ? rnd(20, 120) : 0);
      class_cfg[c].ecn_cells   = CELL_CNT_W'(rnd(10, 200));
      class_cfg[c].xon_offset  = CELL_CNT_W'(rnd(0, 30));
    end
    class_cfg[5].enable = 1'b0;
  endtask

  // Stimulus changes only at the falling edge
  task automatic idle(input int n);
    repeat (n) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic drain();
    int guard;
    traffic_on = 0;
    idle(10);
    rel_on   = 1;
    rel_rate = 60;
    guard    = 0;
    while ((held_q.size() > 0 || rel_valid != '0 || staged_count() > 0 || directed_q.size() > 0 ||
            req_valid || stage1_valid || exp_valid) && guard < 20000) begin
      idle(1);
      guard++;
    end
    if (guard == 20000) fail($sformatf("not drained, %0d first beats staged", staged_count()));
    idle(10);
  endtask

  function automatic adm_req_t lossless_req(input int src, input int flow, input int cls,
                                            input int len);
    adm_req_t r;
    r           = '0;
    r.src       = SRC_W'(src);
    r.desc.flow = FLOW_W'(flow);
    r.desc.cls  = CLASS_W'(cls);
    r.desc.len  = LEN_W'(len);
    return r;
  endfunction

  // One lossless class with the given pools, every other class lossy with
  // no pool
  task automatic set_pools(input int lc, input int min, input int hdrm, input int shared);
    check_hold = 0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      class_cfg[c]           = '0;
      class_cfg[c].enable    = 1'b1;
      class_cfg[c].ecn_cells = 14'h3fff;
    end
    class_cfg[lc].lossless   = 1'b1;
    class_cfg[lc].min_cells  = CELL_CNT_W'(min);
    class_cfg[lc].hdrm_cells = CELL_CNT_W'(hdrm);
    shared_cells             = CELL_CNT_W'(shared);
    idle(4);
    check_hold = 1;
  endtask

  task automatic check_empty(input string where);
    for (int c = 0; c < NUM_CLASS; c++) begin
      if (occ.class_cells[c] != 0 || occ.hdrm_cells[c] != 0)
        fail($sformatf("%s: class %0d not empty", where, c));
      if (res_m[c] != 0 || shr_m[c] != 0 || hdrm_m[c] != 0) fail("model not empty");
    end
    if (occ.shared_cells != 0) fail($sformatf("%s: shared not empty", where));
    if (xoff != '0) fail($sformatf("%s: XOFF still set %h", where, xoff));
  endtask

  // One request from one source, unless the hold stops it
  task automatic send_one(input int src);
    src_only   = src;
    req_rate   = 100;
    traffic_on = 1;
    idle(1);
    traffic_on = 0;
  endtask

  // Requests from source 0 until its XOFF of class cls is set
  task automatic send_until_xoff(input int cls);
    int guard;
    guard = 0;
    while (!xoff[0][cls] && guard < 100) begin
      send_one(0);
      idle(4);
      guard++;
    end
  endtask

  // Jumbo packets from every source with lossless headroom exactly full
  task automatic jumbo_phase();
    int lc;
    lc = 3;
    check_hold = 0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      class_cfg[c]           = '0;
      class_cfg[c].enable    = 1'b1;
      class_cfg[c].ecn_cells = 14'h3fff;
    end
    class_cfg[lc].lossless   = 1'b1;
    class_cfg[lc].min_cells  = 0;
    class_cfg[lc].hdrm_cells = 80;
    class_cfg[lc].xon_offset = 8;
    mtu                      = 9216;
    shared_cells             = 700;
    begin
      flow_cfg_t rd;
      cfg_op(CFG_WRITE, lc, 1, lc, rd);
    end
    idle(4);
    check_hold = 1;
    cls_only   = lc;
    len_fixed  = 256;
    rel_on     = 0;
    // One-cell packets per source up to XOFF, then 20 headroom cells each
    for (int s = 0; s < NUM_SRC; s++) begin
      int guard;
      guard = 0;
      while ((!xoff_m[s][lc] || hsrc_m[s][lc] < 20) && guard < 2000) begin
        send_one(s);
        idle(4);
        guard++;
      end
    end
    if (hdrm_m[lc] != 80) fail($sformatf("headroom not exactly full: %0d", hdrm_m[lc]));
    for (int s = 0; s < NUM_SRC; s++) if (!xoff[s][lc]) fail("XOFF not set on every source");
    // One jumbo from every source in back-to-back cycles
    len_fixed = 9216;
    for (int s = 0; s < NUM_SRC; s++) send_one(s);
    idle(8);
    if (cov_jumbo_beyond < NUM_SRC)
      fail($sformatf("%0d of %0d jumbos taken beyond the threshold", cov_jumbo_beyond, NUM_SRC));
    // More jumbos until the hold stops them, then releases open it again
    src_only   = -1;
    req_rate   = 50;
    traffic_on = 1;
    idle(200);
    rel_on   = 1;
    rel_rate = 3;
    idle(400);
    traffic_on = 0;
    idle(6);
    len_fixed = 0;
    cls_only  = -1;
  endtask

  // Lossless class lc alone on its pools, with lossy classes beside it that
  // share the free pool. Packets no larger than the largest pool must flow.
  // With every pool under one MTU packet, an MTU packet is held with the pools
  // empty until a limit is raised to its size or the MTU is lowered under its
  // length, while the other sources go on.
  typedef struct {
    int min;
    int hdrm;
    int shared;
  } pool_case_t;

  task automatic small_pools_phase();
    pool_case_t cases[$];
    int lc;
    int mc;
    lc = 3;
    mc = cells_of(9216);
    cases.push_back('{100, 100, 100});
    cases.push_back('{4 * mc - 1, 0, 0});
    cases.push_back('{0, 4 * mc - 1, 0});
    cases.push_back('{0, 0, 4 * mc - 1});
    cases.push_back('{4 * mc, 4 * mc, 4 * mc});
    cases.push_back('{mc, 0, 0});
    cases.push_back('{0, mc, 0});
    cases.push_back('{0, 0, mc});
    cases.push_back('{mc - 1, mc - 1, mc - 1});
    cases.push_back('{8, 8, 8});
    cases.push_back('{3, 0, 0});
    cases.push_back('{0, 3, 0});
    cases.push_back('{0, 0, 3});
    foreach (cases[i]) begin
      int accepted_before;
      int largest;
      $display("cycle %0d: pools %0d/%0d/%0d", cycle, cases[i].min, cases[i].hdrm, cases[i].shared);
      largest    = cases[i].min;
      largest    = (cases[i].hdrm > largest) ? cases[i].hdrm : largest;
      largest    = (cases[i].shared > largest) ? cases[i].shared : largest;
      check_hold = 0;
      mtu        = 9216;
      for (int c = 0; c < NUM_CLASS; c++) begin
        class_cfg[c]             = '0;
        class_cfg[c].enable      = 1'b1;
        class_cfg[c].alpha_shift = 4'(c % 3);
        class_cfg[c].min_cells   = CELL_CNT_W'(c == 0 ? 20 : 0);
        class_cfg[c].ecn_cells   = 14'h3fff;
      end
      class_cfg[lc].lossless   = 1'b1;
      class_cfg[lc].min_cells  = CELL_CNT_W'(cases[i].min);
      class_cfg[lc].hdrm_cells = CELL_CNT_W'(cases[i].hdrm);
      class_cfg[lc].xon_offset = CELL_CNT_W'(rnd(0, 40));
      shared_cells             = CELL_CNT_W'(cases[i].shared);
      idle(4);
      check_hold      = 1;

      // Lossless traffic alone, up to the largest pool, from every source
      accepted_before = cov_lossless_acc;
      cls_only        = lc;
      len_max         = (largest < mc) ? largest * 256 : 0;
      jumbo_rate      = (largest < mc) ? 0 : 40;
      req_rate        = 60;
      rel_rate        = rnd(10, 30);
      rel_on          = 1;
      traffic_on      = 1;
      idle(300);
      if (cov_lossless_acc - accepted_before < 10)
        fail($sformatf(
             "pools %0d/%0d/%0d: %0d lossless packets admitted",
             cases[i].min,
             cases[i].hdrm,
             cases[i].shared,
             cov_lossless_acc - accepted_before
             ));

      // An MTU packet on source 0 while the other sources go on
      if (largest < mc) begin
        int          flowed;
        int unsigned staged_at;
        traffic_on = 0;
        drain();
        traffic_on = 1;
        src_skip   = 0;
        directed_q.push_back(lossless_req(0, lc, lc, 9216));
        idle(2);
        staged_at = cycle;
        flowed    = cov_lossless_acc;
        idle(200);
        if (last_merge[0] >= staged_at || stq[0].size() == 0)
          fail($sformatf(
               "pools %0d/%0d/%0d: MTU packet merged", cases[i].min, cases[i].hdrm, cases[i].shared
               ));
        if (!hold[0][lc]) fail("MTU packet not held with pools under its size");
        if (cov_lossless_acc - flowed < 10) fail("other sources stopped behind the MTU packet");
        traffic_on = 0;
        begin
          int guard;
          guard = 0;
          while ((held_q.size() > 0 || rel_valid != '0 || staged_count() > 1 || req_valid ||
                  stage1_valid || exp_valid) && guard < 20000) begin
            idle(1);
            guard++;
          end
          if (guard == 20000) fail("other sources not drained beside the MTU packet");
        end
        idle(10);
        if (!hold[0][lc]) fail("MTU packet not held with the pools empty");
        if (i % 2 == 0) begin
          int acc;
          // A reserve of one MTU packet lets it through
          acc = cov_lossless_acc;
          class_cfg[lc].min_cells = CELL_CNT_W'(mc);
          idle(8);
          if (stq[0].size() != 0 || cov_lossless_acc == acc)
            fail("MTU packet not admitted after the reserve was raised");
        end else begin
          int errs;
          // An MTU under its length makes it a length error
          errs = cov_err[ERR_LENGTH];
          mtu  = 9215;
          idle(8);
          if (stq[0].size() != 0 || cov_err[ERR_LENGTH] == errs)
            fail("MTU packet not dropped for its length after the MTU was lowered");
          mtu = 9216;
        end
        src_skip = -1;
        cov_mtu_held++;
      end

      // Then beside lossy traffic that takes the free pool as well
      cls_only   = -1;
      req_rate   = 90;
      traffic_on = 1;
      idle(400);
      drain();
      idle(20);
      check_empty($sformatf("pools %0d/%0d/%0d", cases[i].min, cases[i].hdrm, cases[i].shared));
      len_max = 0;
    end
    jumbo_rate = 5;
  endtask

  // A short packet passes the hold where an MTU packet waits: reserve of 40
  // cells with 30 taken leaves room for 10
  task automatic short_pass_phase();
    int lc;
    int unsigned staged_at;
    lc  = 3;
    mtu = 9216;
    set_pools(lc, 40, 0, 0);
    rel_on = 0;
    directed_q.push_back(lossless_req(2, lc, lc, 30 * 256));
    idle(10);
    if (res_m[lc] != 30) fail($sformatf("reserve %0d, 30 expected", res_m[lc]));
    directed_q.push_back(lossless_req(0, lc, lc, 9216));
    directed_q.push_back(lossless_req(1, lc, lc, 2 * 256));
    idle(3);
    staged_at = cycle;
    idle(40);
    if (last_merge[1] < staged_at - 3 || stq[1].size() != 0)
      fail("short packet not merged beside a held MTU packet");
    if (last_merge[0] >= staged_at - 3 || stq[0].size() == 0 || !hold[0][lc])
      fail("MTU packet merged without room");
    if (res_m[lc] != 32) fail($sformatf("reserve %0d, 32 expected", res_m[lc]));
    drain();
    check_empty("short packet beside an MTU packet");
  endtask

  // Pending packets at the edges of the window: a packet merged in m-3 that
  // fails its checks leaves the count in m, and a release applied in t opens
  // the pool for a merge in t+2
  task automatic window_phase();
    int lc;
    lc  = 3;
    mtu = 2048;
    set_pools(lc, 8, 0, 0);
    for (int k = 0; k < 3; k++) begin
      int x_len;
      int x_flow;
      x_len  = (k == 1) ? 2100 : 2048;
      x_flow = (k == 0) ? CFG_FLOWS + 5 : lc;
      rel_on = 0;
      directed_q.push_back(lossless_req(0, x_flow, lc, x_len));
      directed_q.push_back(lossless_req(1, lc, lc, 100));
      idle(40);
      if (k < 2) begin
        // Flow invalid, then length above the MTU
        if (stq[1].size() != 0) fail($sformatf("window case %0d: second packet not merged", k));
        else if (last_merge[1] != last_merge[0] + 3)
          fail($sformatf(
               "window case %0d: merged %0d cycles after the failing packet, 3 expected",
               k,
               last_merge[1] - last_merge[0]
               ));
        else cov_window++;
      end else begin
        // Charged to the reserve: held until its release
        int unsigned rel_seen;
        int guard;
        if (stq[1].size() != 1) fail("window case 2: second packet merged with the reserve full");
        rel_seen = rel_cycle_m;
        rel_on   = 1;
        rel_rate = 100;
        guard    = 0;
        while (rel_cycle_m == rel_seen && guard < 40) begin
          idle(1);
          guard++;
        end
        rel_seen = rel_cycle_m;
        idle(20);
        if (stq[1].size() != 0) fail("window case 2: second packet not merged after the release");
        else if (last_merge[1] != rel_seen + 2)
          fail($sformatf(
               "window case 2: merged %0d cycles after the release was applied, 2 expected",
               last_merge[1] - rel_seen
               ));
        else cov_window++;
      end
      drain();
      check_empty($sformatf("window case %0d", k));
    end
  endtask

  // XOFF release. With no shared pool and an offset of 1 the threshold test
  // never passes, and XOFF goes once the class has drained. With a shared
  // pool of 10 cells and an offset of 4, XOFF goes when the class's shared
  // cells plus the offset equal the threshold (3 + 4 = 10 - 3).
  task automatic xon_phase();
    int lc;
    adm_charge_t kept[$];
    lc = 3;
    mtu = 9216;
    set_pools(lc, 40, 100, 0);
    class_cfg[lc].xon_offset = 1;
    cls_only  = lc;
    len_fixed = 256;
    rel_on    = 0;
    send_until_xoff(lc);
    send_one(0);
    idle(8);
    if (!xoff[0][lc] || hdrm_m[lc] != 2)
      fail($sformatf("XOFF %0b with %0d headroom cells, set with 2 expected", xoff[0][lc],
                     hdrm_m[lc]));
    drain();
    idle(20);
    if (xoff[0][lc]) fail("XOFF not released with the class drained and no shared pool");
    check_empty("XOFF with no shared pool");

    set_pools(lc, 0, 100, 10);
    class_cfg[lc].xon_offset = 4;
    rel_on = 0;
    send_until_xoff(lc);
    idle(8);
    if (shr_m[lc] != 5 || hdrm_m[lc] != 1)
      fail($sformatf("%0d shared and %0d headroom cells at XOFF, 5 and 1 expected", shr_m[lc],
                     hdrm_m[lc]));
    // Headroom first, then the shared cells one at a time
    foreach (held_q[i]) if (held_q[i].pool != POOL_HEADROOM) kept.push_back(held_q[i]);
    held_q = held_q.find(x) with (x.pool == POOL_HEADROOM);
    rel_on   = 1;
    rel_rate = 100;
    idle(10);
    while (kept.size() > 0) begin
      if (!xoff[0][lc]) fail($sformatf("XOFF released at %0d shared cells", shr_m[lc]));
      held_q.push_back(kept.pop_front());
      idle(10);
      if (shr_m[lc] == 3) begin
        if (xoff[0][lc]) fail("XOFF not released at 3 shared cells, offset 4, threshold 7");
        else cov_xon_equal++;
        held_q = {held_q, kept};
        kept.delete();
      end
    end
    drain();
    check_empty("XOFF at equality");
    cls_only  = -1;
    len_fixed = 0;
    src_only  = -1;
  endtask

  // A lossless class with ENABLE clear is not held for room: its first beats
  // are merged and dropped with ERR_CLASS_DISABLED, and the source goes on.
  // First with pools under one MTU packet from the start, then with an MTU
  // packet already held when ENABLE is cleared.
  task automatic disabled_lossless_phase();
    int lc;
    int lossy;
    int errs;
    lc    = 3;
    lossy = 1;
    mtu   = 9216;
    set_pools(lc, 0, 0, 20);
    check_hold              = 0;
    class_cfg[lc].enable    = 1'b0;
    idle(2);
    check_hold = 1;
    rel_on     = 1;
    rel_rate   = 30;
    errs       = cov_err[ERR_CLASS_DISABLED];
    directed_q.push_back(lossless_req(0, lc, lc, 9216));
    for (int k = 0; k < 4; k++) directed_q.push_back(lossless_req(0, lossy, lossy, 100));
    idle(40);
    if (stq[0].size() != 0 || directed_q.size() != 0)
      fail($sformatf("source 0 held behind a disabled lossless class, %0d staged", stq[0].size()));
    if (cov_err[ERR_CLASS_DISABLED] != errs + 1)
      fail($sformatf("%0d drops for a disabled class, 1 expected",
                     cov_err[ERR_CLASS_DISABLED] - errs));
    drain();
    check_empty("disabled lossless class");

    // Held for room, then released by clearing ENABLE
    check_hold           = 0;
    class_cfg[lc].enable = 1'b1;
    class_cfg[lc].min_cells = 8;
    idle(2);
    check_hold = 1;
    errs       = cov_err[ERR_CLASS_DISABLED];
    directed_q.push_back(lossless_req(0, lc, lc, 9216));
    idle(30);
    if (stq[0].size() != 1 || !hold[0][lc]) fail("MTU packet not held with pools under its size");
    class_cfg[lc].enable = 1'b0;
    idle(8);
    if (stq[0].size() != 0)
      fail("held first beat not merged after its class was disabled");
    if (cov_err[ERR_CLASS_DISABLED] != errs + 1)
      fail("held first beat not dropped for a disabled class");
    drain();
    check_empty("lossless class disabled while held");
    class_cfg[lc].enable = 1'b1;
    idle(4);
  endtask

  // Limits lowered under traffic: requests already past the hold find no
  // room, are charged beyond the threshold and are not dropped
  task automatic lower_limits_phase();
    int lc;
    lc         = 3;
    check_hold = 0;
    mtu        = 9216;
    for (int c = 0; c < NUM_CLASS; c++) begin
      class_cfg[c]           = '0;
      class_cfg[c].enable    = 1'b1;
      class_cfg[c].ecn_cells = 14'h3fff;
    end
    class_cfg[lc].lossless   = 1'b1;
    class_cfg[lc].min_cells  = 200;
    class_cfg[lc].hdrm_cells = 200;
    shared_cells             = 2000;
    idle(4);
    check_hold = 1;
    cls_only   = lc;
    jumbo_rate = 100;
    req_rate   = 100;
    rel_on     = 0;
    for (int round = 0; round < 3; round++) begin
      int guard;
      traffic_on = 1;
      idle(rnd(10, 30));
      // Lowered in a cycle with requests in flight
      guard = 0;
      while (!(req_valid && stage1_valid) && guard < 200) begin
        idle(1);
        guard++;
      end
      if (guard == 200) fail("no requests in flight to lower the limits under");
      check_hold               = 0;
      overdraw_ok              = 1;
      class_cfg[lc].min_cells  = 0;
      class_cfg[lc].hdrm_cells = 0;
      shared_cells             = CELL_CNT_W'(used_m / 2);
      idle(8);
      check_hold = 1;
      idle(100);
      traffic_on               = 0;
      // Staged jumbos wait for limits that can take them. The shared pool is
      // given back only once empty, because the model's XON lags the block's
      // by a cycle when SHARED_CELLS is raised with XOFF set.
      check_hold               = 0;
      class_cfg[lc].min_cells  = 200;
      class_cfg[lc].hdrm_cells = 200;
      drain();
      idle(10);
      overdraw_ok = 0;
      check_empty($sformatf("lowered limits round %0d", round));
      shared_cells = 2000;
      idle(4);
      check_hold = 1;
      rel_on     = 0;
    end
    traffic_on = 0;
    cls_only   = -1;
    jumbo_rate = 5;
    if (cov_overdraw == 0) fail("no request found the lowered limits");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_admit seed %0d", seed);
    rst_n        = 1'b0;
    init_done_in = 1'b0;
    fatal        = 1'b0;
    cfg_valid    = 1'b0;
    cfg          = '0;
    traffic_on   = 0;
    rel_on       = 0;
    src_only     = -1;
    cls_only     = -1;
    flush_flow   = -1;
    len_fixed    = 0;
    len_max      = 0;
    src_skip     = -1;
    merge_rate   = 100;
    jumbo_rate   = 5;
    check_hold   = 0;
    overdraw_ok  = 0;
    rr_last_m    = NUM_REL - 1;
    mtu          = 2048;
    flow_count   = (FLOW_W + 1)'(FLOW_COUNT);
    shared_cells = 400;
    set_classes(0);
    for (int f = 0; f < FLOWS; f++) table_m[f] = '{valid: 0, flushing: 0, cls: 0};

    // One reset edge from the random power-up state
    idle(1);
    rst_n = 1'b1;
    idle(2);
    if (xoff != '1) fail("XOFF not all ones before init done");

    // Initialization sweep
    while (!init_done) idle(1);
    init_done_in = 1'b1;
    idle(2);
    if (xoff != '0) fail("XOFF set after init done");

    // Flow table
    for (int f = 0; f < CFG_FLOWS; f++) begin
      flow_cfg_t rd;
      cfg_op(CFG_WRITE, f, 1, f % NUM_CLASS, rd);
    end
    for (int f = 0; f < 6; f++) check_read(rnd(0, FLOWS - 1));
    check_hold = 1;

    $display("cycle %0d: XOFF release", cycle);
    xon_phase();
    $display("cycle %0d: disabled lossless class", cycle);
    disabled_lossless_phase();

    // Random traffic at several alpha values
    for (int variant = 0; variant < 5; variant++) begin
      flow_cfg_t rd;
      check_hold = 0;
      set_classes(variant);
      shared_cells = CELL_CNT_W'(rnd(150, 900));
      mtu = LEN_W'(variant == 4 ? 9216 : 2048);
      idle(4);
      check_hold = 1;
      req_rate   = rnd(40, 100);
      merge_rate = rnd(50, 100);
      rel_rate   = rnd(5, 40);
      rel_on     = 1;
      traffic_on = 1;
      repeat (6) begin
        int f;
        idle(rnd(200, 600));
        f = rnd(0, CFG_FLOWS - 1);
        // Configuration under traffic: flush set, read, clear, class change
        check_hold = 0;
        cfg_op(CFG_FLUSH_SET, f, 0, 0, rd);
        flush_flow = f;
        idle(rnd(0, 30));
        check_read(f);
        cfg_op(CFG_FLUSH_CLR, f, 0, 0, rd);
        flush_flow = -1;
        if (rnd(0, 3) == 0) cfg_op(CFG_WRITE, f, 1, rnd(0, 7), rd);
        idle(4);
        check_hold = 1;
      end
      drain();
      merge_rate = 100;
      idle(60);
      check_empty($sformatf("variant %0d", variant));
    end

    $display("cycle %0d: jumbo phase", cycle);
    jumbo_phase();
    drain();
    idle(60);
    check_empty("jumbo");

    $display("cycle %0d: small pools", cycle);
    small_pools_phase();
    $display("cycle %0d: short packet beside an MTU packet", cycle);
    short_pass_phase();
    $display("cycle %0d: pending window", cycle);
    window_phase();
    $display("cycle %0d: limits lowered under traffic", cycle);
    lower_limits_phase();

    // Coverage of the rules exercised
    for (int e = 0; e < NUM_ERR - 3; e++)
    if (cov_err[e] == 0) fail($sformatf("error code %0d never seen", e));
    for (int p = 0; p < 4; p++) if (cov_pool[p] == 0) fail($sformatf("pool %0d never used", p));
    for (int r = 0; r < NUM_REL; r++) if (cov_rel[r] == 0) fail($sformatf("requester %0d idle", r));
    for (int a = 0; a < 5; a++) if (cov_alpha[a] == 0) fail($sformatf("alpha %0d unused", a));
    if (cov_ce == 0) fail("no CE mark");
    if (cov_cong == 0) fail("no congestion drop");
    if (cov_xoff_ev == 0 || cov_xon == 0) fail("no XOFF/XON cycle");
    if (cov_hold == 0) fail("hold never asserted");
    if (cov_fresh == 0) fail("no hold of a newly staged first beat");
    if (cov_exempt == 0) fail("no unheld first beat of a length outside 1 to the MTU");
    if (cov_next_pop == 0) fail("no pop with a beat behind the head");
    if (cov_short_pass == 0) fail("no short packet passed beside a held MTU packet");
    if (cov_mtu_held == 0) fail("no MTU packet held by pools under its size");
    if (cov_window != 3) fail($sformatf("%0d of 3 window cases passed", cov_window));
    if (cov_disabled == 0) fail("no unheld first beat of a disabled lossless class");
    if (cov_xon_equal == 0) fail("no XON at the threshold");
    if (cov_rel_with_dec == 0) fail("no release in a decision cycle");
    if (cov_jumbo_beyond == 0) fail("no jumbo beyond the threshold");
    $display(
        "coverage: err %p pool %p ce %0d cong %0d xoff %0d xon %0d hold %0d rel %p overdraw %0d",
        cov_err, cov_pool, cov_ce, cov_cong, cov_xoff_ev, cov_xon, cov_hold, cov_rel, cov_overdraw);
    $display("coverage: fresh %0d exempt %0d next pop %0d short pass %0d mtu held %0d", cov_fresh,
             cov_exempt, cov_next_pop, cov_short_pass, cov_mtu_held);
    if (errors == 0) begin
      $display("PASS tb_admit seed %0d cycles %0d", seed, cycle);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_admit %0d errors", errors);
    end
  end

endmodule
