// =============================================================================
// tb_flowq_model_pkg.sv : transaction model of the flow queue
// =============================================================================

package tb_flowq_model_pkg;

  import agt_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam logic [TIME_W-1:0] AGE_MAX = TIME_W'(1) << 30;

  typedef enum int {
    M_ENQ         = 0,
    M_DEQ         = 1,
    M_FLUSH_START = 2,
    M_FLUSH_DONE  = 3
  } mop_e;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  typedef struct {
    int flow;
    int                cell_id;
    pkt_info_t         info;
    logic [TIME_W-1:0] now_enq;
    bit                sent;
    bit                claimed;
    bit                freed;
  } mpkt_t;

  typedef struct {
    mop_e              kind;
    int flow;
    int                pkt;
    deq_req_t          deq;
    flush_mode_e       mode;
    logic [TIME_W-1:0] now;
  } mop_t;

  typedef struct {
    flow_ev_t          ev;
    logic [TIME_W-1:0] now_ref;
    int                pkt;
  } mev_t;

  typedef struct {
    flow_ev_t          ev;
    logic [TIME_W-1:0] now;
  } oev_t;

  typedef struct {
    egr_desc_t desc;
    int        pkt;
  } oegr_t;

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // Every enqueue, dequeue and flush is logged in acceptance order (an
  // enqueue ahead of a dequeue taken in the same cycle) and replayed in that
  // order once the outputs it depends on have been seen. Pops of a flow under
  // a discard flush may be taken by the flush at any spare slot, so there the
  // model checks order and single ownership instead of exact positions.
  class flowq_model;
    int          num_flows;
    int          num_cells;
    int          errors;
    int          checks;
    mpkt_t       pkts[int];
    int          next_id;
    int          queue[int]                [$];
    int          pop_index[int];
    bit          sched[int];
    bit          relaxed[int];
    int          last_sent[int];
    int          last_freed[int];
    int          cell_owner           [];
    int          free_cells           [$ ];
    mop_t        oplog                [$ ];
    refund_t     obs_refund           [$ ];
    oegr_t       obs_egr              [$ ];
    oev_t        obs_ev               [$ ];
    mev_t        exp_ev               [$ ];
    adm_charge_t exp_rel              [$ ];
    adm_charge_t obs_rel              [$ ];
    int          tokens               [$ ];
    int          flush_flow;
    flush_mode_e flush_mode;
    bit          flush_open;
    int          activations;
    int          scheduled_empty_enqs;
    int          continues;
    int          idles;
    int          empty_pops;
    int          sends;
    int          frees;
    int          aged;

    function new(int flows, int cells);
      num_flows = flows;
      num_cells = cells;
      errors    = 0;
      checks    = 0;
      cell_owner = new[cells];
      reset();
    endfunction

    function void fail(string msg);
      errors++;
      $display("FAIL model: %s", msg);
    endfunction

    function void check(bit ok, string msg);
      checks++;
      if (!ok) begin
        fail(msg);
      end
    endfunction

    // DUT reset: everything queued is lost and every cell_id is free again
    function void reset();
      pkts.delete();
      queue.delete();
      pop_index.delete();
      sched.delete();
      relaxed.delete();
      last_sent.delete();
      last_freed.delete();
      oplog.delete();
      obs_refund.delete();
      obs_egr.delete();
      obs_ev.delete();
      exp_ev.delete();
      exp_rel.delete();
      obs_rel.delete();
      tokens.delete();
      free_cells.delete();
      next_id    = 0;
      flush_open = 1'b0;
      for (int c = 0; c < num_cells; c++) begin
        cell_owner[c] = -1;
        free_cells.push_back(c);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Stimulus helpers
    // -------------------------------------------------------------------------
    function int take_cell(int unsigned pick);
      int idx;
      int cell_id;
      if (free_cells.size() == 0) begin
        return -1;
      end
      idx = int'(pick % free_cells.size());
      cell_id = free_cells[idx];
      free_cells.delete(idx);
      return cell_id;
    endfunction

    function int take_this_cell(int cell_id);
      foreach (free_cells[idx]) begin
        if (free_cells[idx] == cell_id) begin
          free_cells.delete(idx);
          return cell_id;
        end
      end
      return -1;
    endfunction

    function void give_cell(int cell_id);
      free_cells.push_back(cell_id);
    endfunction

    function int take_token(int unsigned pick);
      int idx;
      int flow;
      if (tokens.size() == 0) begin
        return -1;
      end
      idx  = int'(pick % tokens.size());
      flow = tokens[idx];
      tokens.delete(idx);
      return flow;
    endfunction

    function void drop_token(int flow);
      foreach (tokens[i]) begin
        if (tokens[i] == flow) begin
          tokens.delete(i);
          return;
        end
      end
    endfunction

    function int queued(int flow);
      int count;
      count = 0;
      if (queue.exists(flow)) begin
        count = queue[flow].size() - pop_index[flow];
      end
      return count;
    endfunction

    function void ensure_flow(int flow);
      if (!queue.exists(flow)) begin
        queue[flow]      = {};
        pop_index[flow]  = 0;
        sched[flow]      = 1'b0;
        relaxed[flow]    = 1'b0;
        last_sent[flow]  = -1;
        last_freed[flow] = -1;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Accepted requests
    // -------------------------------------------------------------------------
    function mop_t make_op(mop_e kind, int flow, logic [TIME_W-1:0] now);
      mop_t op;
      op.kind = kind;
      op.flow = flow;
      op.pkt  = -1;
      op.deq  = '0;
      op.mode = FLUSH_DISCARD;
      op.now  = now;
      return op;
    endfunction

    function void enq_accepted(enq_req_t req, logic [TIME_W-1:0] now);
      mop_t  op;
      mpkt_t pkt;
      pkt.flow    = int'(req.flow);
      pkt.cell_id    = int'(req.head);
      pkt.info    = req.info;
      pkt.now_enq = now;
      pkt.sent    = 1'b0;
      pkt.claimed = 1'b0;
      pkt.freed   = 1'b0;
      check(cell_owner[pkt.cell_id] == -1, $sformatf("cell_id %0d enqueued twice", pkt.cell_id));
      pkts[next_id]           = pkt;
      cell_owner[pkt.cell_id] = next_id;
      op                      = make_op(M_ENQ, pkt.flow, now);
      op.pkt                  = next_id;
      oplog.push_back(op);
      next_id++;
    endfunction

    function void deq_accepted(deq_req_t req, logic [TIME_W-1:0] now);
      mop_t op;
      op     = make_op(M_DEQ, int'(req.flow), now);
      op.deq = req;
      oplog.push_back(op);
    endfunction

    function void flush_accepted(flush_req_t req, logic [TIME_W-1:0] now);
      mop_t op;
      op      = make_op(M_FLUSH_START, int'(req.flow), now);
      op.mode = req.mode;
      oplog.push_back(op);
      flush_open = 1'b1;
      flush_flow = int'(req.flow);
      flush_mode = req.mode;
    endfunction

    function void flush_done_seen(logic [TIME_W-1:0] now);
      mop_t op;
      check(flush_open, "flush done without a flush");
      op = make_op(M_FLUSH_DONE, flush_flow, now);
      oplog.push_back(op);
      flush_open = 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Observed outputs
    // -------------------------------------------------------------------------
    function void refund_seen(refund_t refund);
      obs_refund.push_back(refund);
    endfunction

    function void egr_seen(egr_desc_t desc);
      oegr_t obs;
      int    cell_id;
      cell_id  = int'(desc.head);
      obs.desc = desc;
      obs.pkt  = (cell_id < num_cells) ? cell_owner[cell_id] : -1;
      check(obs.pkt >= 0, $sformatf("egress cell_id %0d holds no packet", cell_id));
      if (obs.pkt >= 0) begin
        cell_owner[cell_id] = -1;
        give_cell(cell_id);
      end
      obs_egr.push_back(obs);
    endfunction

    function void ev_seen(flow_ev_t ev, logic [TIME_W-1:0] now);
      oev_t obs;
      obs.ev  = ev;
      obs.now = now;
      obs_ev.push_back(obs);
      if (ev.kind != FEV_IDLE) begin
        tokens.push_back(int'(ev.flow));
      end
    endfunction

    // A discard flush frees packets of the flushed flow in queue order, each
    // not sent and not freed before
    function void free_seen(free_pkt_t free_pkt);
      int cell_id;
      int id;
      cell_id = int'(free_pkt.head);
      id = (cell_id < num_cells) ? cell_owner[cell_id] : -1;
      check(id >= 0, $sformatf("free of cell_id %0d that holds no packet", cell_id));
      if (id < 0) begin
        return;
      end
      check(flush_open && (flush_mode == FLUSH_DISCARD) && (pkts[id].flow == flush_flow), $sformatf(
            "free of packet %0d (flow %0d) outside a discard flush", id, pkts[id].flow));
      check(!pkts[id].sent, $sformatf("packet %0d freed after it was sent", id));
      check(id > last_freed[pkts[id].flow], $sformatf("packet %0d freed out of order", id));
      check(int'(free_pkt.cells) == (int'(pkts[id].info.len) + 255) / 256, $sformatf(
            "free of packet %0d: %0d cells", id, free_pkt.cells));
      last_freed[pkts[id].flow] = id;
      pkts[id].freed            = 1'b1;
      exp_rel.push_back(pkts[id].info.charge);
      cell_owner[cell_id] = -1;
      give_cell(cell_id);
      frees++;
    endfunction

    function void rel_seen(adm_charge_t charge);
      obs_rel.push_back(charge);
    endfunction

    // -------------------------------------------------------------------------
    // Replay
    // -------------------------------------------------------------------------
    function void expect_event(flow_ev_kind_e kind, int flow, int dep_len, int head_pkt,
                               logic [TIME_W-1:0] now);
      mev_t exp;
      exp.ev         = '0;
      exp.ev.kind    = kind;
      exp.ev.flow    = FLOW_W'(flow);
      exp.ev.dep_len = LEN_W'(dep_len);
      exp.pkt        = head_pkt;
      exp.now_ref    = now;
      if (head_pkt >= 0) begin
        exp.ev.head_len     = pkts[head_pkt].info.len;
        exp.ev.head_arrival = pkts[head_pkt].info.arrival;
      end
      exp_ev.push_back(exp);
    endfunction

    function bit replay_enq(mop_t op);
      int flow;
      flow = op.flow;
      ensure_flow(flow);
      queue[flow].push_back(op.pkt);
      // An unscheduled flow is always empty, so no scheduled flag means an
      // activation whatever a running discard flush has taken.
      if (!sched[flow]) begin
        check(queued(flow) == 1, $sformatf("flow %0d unscheduled but not empty", flow));
        expect_event(FEV_ACTIVATE, flow, 0, op.pkt, op.now);
        sched[flow] = 1'b1;
        activations++;
      end else begin
        int live;
        live = 0;
        for (int i = pop_index[flow]; i < queue[flow].size(); i++) begin
          live += int'(!pkts[queue[flow][i]].freed);
        end
        if (live == 1) begin
          scheduled_empty_enqs++;
        end
      end
      return 1'b1;
    endfunction

    function bit replay_deq(mop_t op);
      refund_t refund;
      oegr_t   egr;
      int      flow;
      int      pos;
      int      id;
      flow = op.flow;
      ensure_flow(flow);
      if (obs_refund.size() == 0) begin
        return 1'b0;
      end
      if (!obs_refund[0].empty && (obs_egr.size() == 0)) begin
        return 1'b0;
      end
      refund = obs_refund.pop_front();
      check(refund.cls == op.deq.cls, $sformatf(
            "refund class %0d, expected %0d", refund.cls, op.deq.cls));
      check(refund.charged_len == op.deq.charged_len, "refund charged length");

      // Empty pop
      if (refund.empty) begin
        check(refund.actual_len == 0, "empty pop with a length");
        if (relaxed[flow]) begin
          for (int i = pop_index[flow]; i < queue[flow].size(); i++) begin
            pkts[queue[flow][i]].claimed = 1'b1;
          end
          pop_index[flow] = queue[flow].size();
        end else begin
          check(queued(flow) == 0, $sformatf(
                "empty pop of flow %0d with %0d packets", flow, queued(flow)));
        end
        sched[flow] = 1'b0;
        empty_pops++;
        return 1'b1;
      end

      // Packet pop: the queue head, or under a discard flush a later packet
      // whose predecessors all go to the flush
      egr = obs_egr.pop_front();
      id  = egr.pkt;
      pos = -1;
      for (int i = pop_index[flow]; i < queue[flow].size(); i++) begin
        if (queue[flow][i] == id) begin
          pos = i;
        end
      end
      check(pos >= 0, $sformatf("flow %0d dequeue sent packet %0d not queued there", flow, id));
      if (pos < 0) begin
        return 1'b1;
      end
      if (!relaxed[flow]) begin
        check(pos == pop_index[flow], $sformatf("flow %0d dequeue skipped packets", flow));
      end
      for (int i = pop_index[flow]; i < pos; i++) begin
        pkts[queue[flow][i]].claimed = 1'b1;
      end
      check(!pkts[id].freed, $sformatf("packet %0d sent after it was freed", id));
      check(egr.desc.flow == FLOW_W'(flow), "egress flow");
      check(egr.desc.info == pkts[id].info, $sformatf("egress info of packet %0d", id));
      check(refund.actual_len == pkts[id].info.len, "refund actual length");
      check(id > last_sent[flow], "per-flow order");
      last_sent[flow] = id;
      pkts[id].sent   = 1'b1;
      pop_index[flow] = pos + 1;
      sends++;
      if (pop_index[flow] < queue[flow].size()) begin
        expect_event(FEV_CONTINUE, flow, pkts[id].info.len, queue[flow][pop_index[flow]], op.now);
        continues++;
      end else begin
        expect_event(FEV_IDLE, flow, pkts[id].info.len, -1, op.now);
        sched[flow] = 1'b0;
        idles++;
      end
      return 1'b1;
    endfunction

    function bit replay_flush_done(mop_t op);
      int flow;
      flow = op.flow;
      ensure_flow(flow);
      check(!sched[flow], $sformatf("flush of flow %0d done while scheduled", flow));
      check(queued(flow) == 0, $sformatf(
            "flush of flow %0d done with %0d packets", flow, queued(flow)));
      foreach (queue[flow][i]) begin
        int id;
        id = queue[flow][i];
        check(pkts[id].sent || pkts[id].freed, $sformatf(
              "flush done but packet %0d neither sent nor freed", id));
      end
      relaxed[flow] = 1'b0;
      return 1'b1;
    endfunction

    function void trim(int flow);
      while ((pop_index[flow] > 0) &&
             (pkts[queue[flow][0]].sent || pkts[queue[flow][0]].freed)) begin
        pkts.delete(queue[flow][0]);
        void'(queue[flow].pop_front());
        pop_index[flow]--;
      end
    endfunction

    function void step();
      bit done;
      done = 1'b1;
      while (done && (oplog.size() != 0)) begin
        mop_t op;
        op = oplog[0];
        unique case (op.kind)
          M_ENQ:   done = replay_enq(op);
          M_DEQ:   done = replay_deq(op);
          M_FLUSH_START: begin
            ensure_flow(op.flow);
            relaxed[op.flow] = (op.mode == FLUSH_DISCARD);
            done = 1'b1;
          end
          default: done = replay_flush_done(op);
        endcase
        if (done) begin
          void'(oplog.pop_front());
          if (queue.exists(op.flow)) begin
            trim(op.flow);
          end
        end
      end
      compare_events();
      compare_releases();
    endfunction

    // An arrival older than 2^30 cycles is reported at exactly that age,
    // measured at some cycle between the request and the observation.
    function bit arrival_ok(logic [TIME_W-1:0] got, logic [TIME_W-1:0] orig,
                            logic [TIME_W-1:0] t_ref, logic [TIME_W-1:0] t_obs);
      logic [TIME_W-1:0] age_ref;
      logic [TIME_W-1:0] age_obs;
      logic [TIME_W-1:0] clamp_now;
      age_ref   = t_ref - orig;
      age_obs   = t_obs - orig;
      clamp_now = got + AGE_MAX;
      if (got == orig) begin
        return age_ref <= AGE_MAX;
      end
      return (age_obs > AGE_MAX) && ((clamp_now - t_ref) <= (t_obs - t_ref)) &&
             ((clamp_now - orig) > AGE_MAX);
    endfunction

    function void compare_events();
      while ((exp_ev.size() != 0) && (obs_ev.size() != 0)) begin
        mev_t exp;
        oev_t obs;
        exp = exp_ev.pop_front();
        obs = obs_ev.pop_front();
        check(obs.ev.kind == exp.ev.kind && obs.ev.flow == exp.ev.flow, $sformatf(
              "event %s flow %0d, expected %s flow %0d",
              obs.ev.kind.name(),
              obs.ev.flow,
              exp.ev.kind.name(),
              exp.ev.flow
              ));
        if (exp.ev.kind != FEV_ACTIVATE) begin
          check(obs.ev.dep_len == exp.ev.dep_len, $sformatf(
                "flow %0d departed length %0d, expected %0d",
                exp.ev.flow,
                obs.ev.dep_len,
                exp.ev.dep_len
                ));
        end
        if (exp.ev.kind != FEV_IDLE) begin
          check(obs.ev.head_len == exp.ev.head_len, $sformatf(
                "flow %0d head length %0d, expected %0d",
                exp.ev.flow,
                obs.ev.head_len,
                exp.ev.head_len
                ));
          check(arrival_ok(obs.ev.head_arrival, exp.ev.head_arrival, exp.now_ref, obs.now),
                $sformatf(
                "flow %0d arrival %h, stored %h, request at %h, seen at %h",
                exp.ev.flow,
                obs.ev.head_arrival,
                exp.ev.head_arrival,
                exp.now_ref,
                obs.now
                ));
          if (obs.ev.head_arrival != exp.ev.head_arrival) begin
            aged++;
          end
        end
      end
    endfunction

    function void compare_releases();
      while ((exp_rel.size() != 0) && (obs_rel.size() != 0)) begin
        check(exp_rel.pop_front() == obs_rel.pop_front(), "released charge");
      end
    endfunction

    // Nothing pending and every claimed packet freed
    function void final_check();
      check(oplog.size() == 0, $sformatf("%0d requests not completed", oplog.size()));
      check(obs_refund.size() == 0, "unexpected refunds");
      check(obs_egr.size() == 0, "unexpected egress descriptors");
      check(obs_ev.size() == 0, $sformatf("%0d unexpected events", obs_ev.size()));
      check(exp_ev.size() == 0, $sformatf("%0d events missing", exp_ev.size()));
      check(exp_rel.size() == 0 && obs_rel.size() == 0, "releases unmatched");
      foreach (pkts[id]) begin
        check(!pkts[id].claimed || pkts[id].freed || pkts[id].sent, $sformatf(
              "packet %0d claimed by a flush but never freed", id));
      end
    endfunction

  endclass

endpackage
