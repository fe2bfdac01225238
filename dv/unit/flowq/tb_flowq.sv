// =============================================================================
// tb_flowq.sv : agt_flowq unit testbench
// =============================================================================

module tb_flowq;

  import agt_pkg::*;
  import tb_flowq_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and limits
  // ---------------------------------------------------------------------------
  localparam int unsigned FLOWS = 16384;
  localparam int unsigned CELLS = 8192;
  localparam int unsigned REC_CODE_W = agt_secded_pkg::code_bits(2 * $clog2(CELLS) + 2);
  localparam int unsigned NEXT_CODE_W = agt_secded_pkg::code_bits($clog2(CELLS));
  localparam int MAX_CYCLES = 1000000;
  localparam int STALL_CYCLES = 20000;
  localparam int DONE_LAT_MAX = 10;
  localparam int ECC_LAT_MAX = 8;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;
  logic        [TIME_W-1:0] now_r;
  logic                     init_done;
  logic                     enq_valid;
  enq_req_t                 enq;
  logic                     enq_ready;
  logic                     deq_valid;
  deq_req_t                 deq;
  logic                     deq_ready;
  logic                     egr_valid;
  egr_desc_t                egr;
  logic                     egr_ready;
  logic                     refund_valid;
  refund_t                  refund;
  logic                     fev_valid;
  flow_ev_t                 fev;
  logic                     fev_ready;
  logic                     flush_valid;
  flush_req_t               flush;
  logic                     flush_ready;
  logic                     flush_done;
  logic        [FLOW_W-1:0] flush_query_flow;
  logic                     flush_busy;
  logic                     free_valid;
  free_pkt_t                free_pkt;
  logic                     free_ready;
  logic                     rel_valid;
  adm_charge_t              rel;
  logic                     rel_ready;
  logic                     ecc_corr;
  logic                     ecc_fatal;
  ecc_inject_t              ecc_inject;
  logic                     injected;
  ecc_capt_t                capt_rec;
  ecc_capt_t                capt_next;

  agt_flowq #(
      .FLOWS(FLOWS),
      .CELLS(CELLS)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_now             (now_r),
      .o_init_done       (init_done),
      .i_enq_valid       (enq_valid),
      .i_enq             (enq),
      .o_enq_ready       (enq_ready),
      .i_deq_valid       (deq_valid),
      .i_deq             (deq),
      .o_deq_ready       (deq_ready),
      .o_egr_valid       (egr_valid),
      .o_egr             (egr),
      .i_egr_ready       (egr_ready),
      .o_refund_valid    (refund_valid),
      .o_refund          (refund),
      .o_fev_valid       (fev_valid),
      .o_fev             (fev),
      .i_fev_ready       (fev_ready),
      .i_flush_valid     (flush_valid),
      .i_flush           (flush),
      .o_flush_ready     (flush_ready),
      .o_flush_done      (flush_done),
      .o_flush_query_flow(flush_query_flow),
      .i_flush_busy      (flush_busy),
      .o_free_valid      (free_valid),
      .o_free            (free_pkt),
      .i_free_ready      (free_ready),
      .o_rel_valid       (rel_valid),
      .o_rel             (rel),
      .i_rel_ready       (rel_ready),
      .o_ecc_corr        (ecc_corr),
      .o_ecc_fatal       (ecc_fatal),
      .i_ecc_inject      (ecc_inject),
      .o_injected        (injected),
      .o_ecc_capt_rec    (capt_rec),
      .o_ecc_capt_next   (capt_next)
  );

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int unsigned rnd_below(int unsigned limit);
    return rnd() % limit;
  endfunction

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  flowq_model model;
  int         cyc;
  int         errors;
  int         checks;
  int         idle_cycles;
  int         seed;

  // Random traffic settings
  int         p_enq;
  int         p_deq;
  int         p_extra;
  int         hot_base;
  int         hot_n;
  bit         many_flows;
  int         bp_egr;
  int         bp_fev;
  int         bp_free;
  int         held_flow;
  bit         busy_hold;
  bit         old_arrivals;

  // Directed steps: an enqueue and a dequeue presented in the same cycle,
  // then a wait of gap slots after both were taken
  typedef struct {
    bit has_enq;
    int enq_flow;
    int enq_cell;
    bit has_deq;
    int deq_flow;
    int gap;
  } step_t;
  step_t                   steps            [$];
  bit                      directed;
  int                      step_wait;
  bit                      step_enq_open;
  bit                      step_deq_open;

  // Monitors
  bit                      rate_check;
  int                      rate_window;
  int                      enq_taken;
  int                      deq_taken;
  int                      enq_offered;
  int                      deq_offered;
  bit                      prev_slot;
  int                      corr_seen;
  int                      fatal_seen;
  bit                      ecc_armed;
  ecc_inject_t             inject_request;
  int                      inject_seen;
  int                      rec_reports;
  int                      next_reports;
  ecc_capt_t               last_capt_rec;
  ecc_capt_t               last_capt_next;
  int                      watch_flow;
  logic       [       7:0] watch_status;
  bit                      watch_hit;
  bit                      model_off;
  bit                      done_timing;
  int                      done_cond_cyc;
  int                      done_lat_max;
  int                      done_count;
  int                      flush_deq_flow;
  bit                      prev_busy;
  bit                      first_access;
  bit                      reset_seen;
  bit                      trace;
  bit                      ingress_holds;
  bit                      flush_cmd_valid;
  flush_req_t              flush_cmd;
  logic       [FLOW_W-1:0] query_d1;
  logic       [FLOW_W-1:0] query_d2;
  int                      first_access_cyc;

  function automatic void tb_fail(string msg);
    errors++;
    $display("FAIL tb @%0d: %s", cyc, msg);
  endfunction

  function automatic void tb_check(bit ok, string msg);
    checks++;
    if (!ok) begin
      tb_fail(msg);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic pkt_info_t make_info();
    pkt_info_t   info;
    int unsigned pick;
    pick = rnd_below(100);
    if (pick < 15) begin
      info.len = LEN_W'(256 * (1 + rnd_below(36)) + rnd_below(3) - 1);
    end else if (pick < 40) begin
      info.len = LEN_W'(1 + rnd_below(64));
    end else if (pick < 70) begin
      info.len = LEN_W'(65 + rnd_below(1454));
    end else if (pick < 80) begin
      info.len = LEN_W'(9216);
    end else begin
      info.len = LEN_W'(1 + rnd_below(9216));
    end
    info.ce     = rnd_below(2) == 1;
    info.charge = adm_charge_t'(rnd());
    pick        = rnd_below(100);
    if (!old_arrivals || pick < 90) begin
      info.arrival = now_r - TIME_W'(rnd_below(2000));
    end else if (pick < 96) begin
      info.arrival = now_r - (TIME_W'(1) << 30) - TIME_W'(1 << 20) - TIME_W'(rnd_below(1 << 28));
    end else begin
      info.arrival = now_r - (TIME_W'(1) << 30) + TIME_W'(8) - TIME_W'(rnd_below(16));
    end
    return info;
  endfunction

  function automatic int pick_flow();
    if (many_flows) begin
      return int'(rnd_below(FLOWS));
    end
    return hot_base + int'(rnd_below(hot_n));
  endfunction

  function automatic bit enq_allowed(int flow);
    if (model.flush_open && (flow == model.flush_flow) && !busy_hold) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // A head of -1 takes a random free cell
  function automatic bit make_enq(int flow, int head = -1);
    int cell_id;
    if (!enq_allowed(flow)) begin
      return 1'b0;
    end
    cell_id = (head < 0) ? model.take_cell(rnd()) : model.take_this_cell(head);
    if (cell_id < 0) begin
      return 1'b0;
    end
    enq_valid <= 1'b1;
    enq.flow  <= FLOW_W'(flow);
    enq.head  <= CELL_W'(cell_id);
    enq.info  <= make_info();
    return 1'b1;
  endfunction

  function automatic void make_deq(int flow);
    deq_valid       <= 1'b1;
    deq.flow        <= FLOW_W'(flow);
    deq.cls         <= CLASS_W'(rnd());
    deq.charged_len <= LEN_W'(rnd());
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and time
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Driver, monitors and model update
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    bit enq_pending;
    bit deq_pending;
    bit enq_take;
    bit deq_take;
    bit flush_take;
    cyc++;
    reset_seen <= !rst_n || (reset_seen && !init_done);
    now_r <= now_r + TIME_W'(1);

    if (reset_seen && (!rst_n || !init_done)) begin
      tb_check(!enq_ready && !deq_ready && !flush_ready, "ready during reset or initialization");
      tb_check(
          !egr_valid && !fev_valid && !free_valid && !rel_valid && !refund_valid && !flush_done,
          "output valid during reset or initialization");
    end

    if (!rst_n) begin
      enq_valid   <= first_access;
      deq_valid   <= first_access;
      flush_valid <= 1'b0;
    end else begin
      // Observed outputs
      if (!model_off) begin
        if (flush_done) begin
          model.flush_done_seen(now_r);
          done_count++;
          if (done_timing) begin
            tb_check(cyc - done_cond_cyc <= DONE_LAT_MAX, $sformatf(
                     "flush done %0d cycles after its conditions", cyc - done_cond_cyc));
          end
          if (cyc - done_cond_cyc > done_lat_max) begin
            done_lat_max = cyc - done_cond_cyc;
          end
          tb_check(!ingress_holds, "flush done while ingress holds a packet of the flow");
        end
        if (refund_valid) begin
          model.refund_seen(refund);
        end
        if (trace && refund_valid)
          $display("%0d refund empty %0d len %0d", cyc, refund.empty, refund.actual_len);
        if (trace && fev_valid && fev_ready)
          $display(
              "%0d fev %s flow %0d dep %0d head %0d",
              cyc,
              fev.kind.name(),
              fev.flow,
              fev.dep_len,
              fev.head_len
          );
        if (egr_valid && egr_ready) begin
          if (trace) $display("%0d egr flow %0d cell %0d", cyc, egr.flow, egr.head);
          model.egr_seen(egr);
        end
        if (fev_valid && fev_ready) begin
          model.ev_seen(fev, now_r);
        end
        if (free_valid && free_ready) begin
          model.free_seen(free_pkt);
          done_cond_cyc = cyc;
        end
        if (rel_valid && rel_ready) begin
          model.rel_seen(rel);
          done_cond_cyc = cyc;
        end
      end

      if (trace && model.flush_open)
        $display(
            "%0d dbg st %0d issue %0d hit %0d rs %0d busy %0d room %0d",
            cyc,
            dut.u_flush.state_r,
            dut.flush_issue,
            dut.flush_hit,
            dut.u_pipe.rs_r.kind,
            flush_busy,
            dut.pop_room
        );
      // ECC status
      if (ecc_corr) begin
        corr_seen++;
        tb_check(ecc_armed, "unexpected corrected error");
      end
      if (ecc_fatal) begin
        fatal_seen++;
        tb_check(model_off, "unexpected uncorrectable error");
      end
      if (capt_rec.corr || capt_rec.fatal) begin
        rec_reports++;
        last_capt_rec = capt_rec;
      end
      if (capt_next.corr || capt_next.fatal) begin
        next_reports++;
        last_capt_next = capt_next;
      end

      // Injection handshake, disarmed as the register block does
      if (injected) begin
        inject_seen++;
        tb_check(ecc_inject.armed, "injection applied while not armed");
        inject_request.armed = 1'b0;
      end
      ecc_inject <= inject_request;

      // A record write-back can replace the flipped word one cycle after it
      // is stored, so the watched word is sampled every cycle
      if (watch_flow >= 0 && word_status(rec_word(watch_flow), REC_CODE_W) == watch_status) begin
        watch_hit = 1'b1;
      end

      // Accepted requests
      enq_take   = enq_valid && enq_ready;
      deq_take   = deq_valid && deq_ready;
      flush_take = flush_valid && flush_ready;
      if (first_access && reset_seen && init_done) begin
        tb_check(enq_take && deq_take, "request not taken in the first cycle after initialization");
        first_access     = 1'b0;
        first_access_cyc = cyc;
      end
      if (!model_off) begin
        if (enq_take) begin
          if (trace)
            $display("%0d enq flow %0d cell %0d len %0d", cyc, enq.flow, enq.head, enq.info.len);
          model.enq_accepted(enq, now_r);
        end
        if (deq_take) begin
          if (trace) $display("%0d deq flow %0d", cyc, deq.flow);
          model.deq_accepted(deq, now_r);
          if (model.flush_open && (int'(deq.flow) == model.flush_flow)) begin
            done_cond_cyc = cyc;
          end
        end
        if (flush_take) begin
          model.flush_accepted(flush, now_r);
          done_cond_cyc = cyc;
        end
      end
      if (prev_busy && !flush_busy) begin
        done_cond_cyc = cyc;
      end
      prev_busy <= flush_busy;

      // Rate monitor: with no output backpressure a request is taken in
      // every slot in which one is offered
      if (rate_check) begin
        rate_window++;
        tb_check((enq_ready == deq_ready) && (enq_ready != prev_slot), "slot missed");
        if (enq_ready && enq_valid) begin
          enq_offered++;
        end
        if (deq_ready && deq_valid) begin
          deq_offered++;
        end
      end
      prev_slot <= enq_ready;
      enq_taken = enq_taken + int'(enq_take);
      deq_taken = deq_taken + int'(deq_take);

      if (!model_off) begin
        model.step();
      end

      // Next requests
      enq_pending = enq_valid && !enq_take;
      deq_pending = deq_valid && !deq_take;
      if (!enq_pending) begin
        enq_valid <= 1'b0;
      end
      if (!deq_pending) begin
        deq_valid <= 1'b0;
      end
      if (flush_take) begin
        flush_valid <= 1'b0;
        flush_cmd_valid = 1'b0;
      end else if (flush_cmd_valid) begin
        flush_valid <= 1'b1;
        flush       <= flush_cmd;
      end

      if (directed) begin
        if (enq_take) begin
          step_enq_open = 1'b0;
        end
        if (deq_take) begin
          step_deq_open = 1'b0;
        end
        if (step_enq_open || step_deq_open) begin
          // waiting for the open step to be taken
        end else if (step_wait > 0) begin
          step_wait--;
        end else if ((steps.size() != 0) && !enq_pending && !deq_pending) begin
          step_t step;
          step = steps.pop_front();
          if (step.has_enq) begin
            step_enq_open = make_enq(step.enq_flow, step.enq_cell);
            tb_check(step_enq_open, "directed enqueue not possible");
          end
          if (step.has_deq) begin
            make_deq(step.deq_flow);
            step_deq_open = 1'b1;
          end
          step_wait = 2 * step.gap;
        end
      end else begin
        if (!enq_pending && (rnd_below(100) < p_enq)) begin
          void'(make_enq(pick_flow()));
        end
        if (!deq_pending && (rnd_below(100) < p_deq)) begin
          int flow;
          if (rnd_below(100) < p_extra) begin
            // A dequeue outside the token order still uses up a token of its
            // flow, so tokens stay near one per scheduled flow
            flow = pick_flow();
            model.drop_token(flow);
          end else begin
            flow = model.take_token(rnd());
            if (flow == held_flow && flow >= 0) begin
              model.tokens.push_back(flow);
              flow = -1;
            end
          end
          if (flow >= 0) begin
            make_deq(flow);
          end
        end
      end

      // Output backpressure
      egr_ready  <= rnd_below(100) >= bp_egr;
      fev_ready  <= rnd_below(100) >= bp_fev;
      free_ready <= rnd_below(100) >= bp_free;
      rel_ready  <= rnd_below(100) >= bp_free;

      // Ingress model: it holds a packet of the flushed flow while busy_hold
      // is set or an enqueue of the flow is offered, and answers for the
      // query flow two cycles after it changes
      ingress_holds = busy_hold || (enq_valid && enq_pending && (int'(enq.flow) == model.flush_flow));
      query_d1   <= flush_query_flow;
      query_d2   <= query_d1;
      flush_busy <= ingress_holds && (int'(query_d2) == model.flush_flow);
    end

    if (cyc > MAX_CYCLES) begin
      tb_fail("watchdog: test too long");
      $fatal(1, "FAIL watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing helpers
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_traffic(int enq_pct, int deq_pct, int extra_pct, int base, int count,
                             bit many);
    p_enq      = enq_pct;
    p_deq      = deq_pct;
    p_extra    = extra_pct;
    hot_base   = base;
    hot_n      = count;
    many_flows = many;
  endtask

  task automatic set_backpressure(int egr_pct, int fev_pct, int free_pct);
    bp_egr  = egr_pct;
    bp_fev  = fev_pct;
    bp_free = free_pct;
  endtask

  function automatic bit quiet();
    return (model.oplog.size() == 0) && (model.exp_ev.size() == 0) &&
           (model.obs_ev.size() == 0) && !enq_valid && !deq_valid &&
           !egr_valid && !fev_valid && !free_valid && !rel_valid;
  endfunction

  // Stop new packets and serve every scheduled flow until all are empty
  task automatic drain(string name);
    int waited;
    set_traffic(0, 100, 0, 0, 1, 1'b0);
    set_backpressure(0, 0, 0);
    held_flow = -1;
    waited    = 0;
    idle_cycles = 0;
    while (idle_cycles < 40) begin
      @(posedge clk);
      waited++;
      if (quiet() && (model.tokens.size() == 0)) begin
        idle_cycles++;
      end else begin
        idle_cycles = 0;
      end
      if (waited > STALL_CYCLES) begin
        tb_fail($sformatf(
                "%s: drain stalled, %0d requests and %0d tokens open",
                name,
                model.oplog.size(),
                model.tokens.size()
                ));
        $fatal(1, "FAIL drain");
      end
    end
    foreach (model.queue[flow]) begin
      tb_check(model.queued(flow) == 0 && !model.sched[flow], $sformatf(
               "%s: flow %0d not empty after drain", name, flow));
    end
    tb_check(model.free_cells.size() == CELLS, $sformatf(
             "%s: %0d cells not returned", name, CELLS - model.free_cells.size()));
    set_traffic(0, 0, 0, 0, 1, 1'b0);
    $display("phase %-28s done at cycle %0d: errors %0d", name, cyc, model.errors + errors);
  endtask

  task automatic run_directed();
    directed = 1'b1;
    while (steps.size() != 0 || step_enq_open || step_deq_open || step_wait > 0) begin
      @(posedge clk);
    end
    directed = 1'b0;
  endtask

  function automatic void add_step(bit has_enq, int enq_flow, bit has_deq, int deq_flow, int gap,
                                   int enq_cell = -1);
    step_t step;
    step.has_enq  = has_enq;
    step.enq_flow = enq_flow;
    step.enq_cell = enq_cell;
    step.has_deq  = has_deq;
    step.deq_flow = deq_flow;
    step.gap      = gap;
    steps.push_back(step);
  endfunction

  task automatic wait_flush_done(string name);
    int waited;
    int start_count;
    start_count = done_count;
    waited      = 0;
    while (done_count == start_count) begin
      @(posedge clk);
      waited++;
      if (waited > STALL_CYCLES) begin
        tb_fail($sformatf("%s: flush never done", name));
        $fatal(1, "FAIL flush");
      end
    end
  endtask

  task automatic start_flush(int flow, flush_mode_e mode);
    while (!flush_ready) begin
      @(posedge clk);
    end
    flush_cmd.flow  = FLOW_W'(flow);
    flush_cmd.mode  = mode;
    flush_cmd_valid = 1'b1;
    while (flush_cmd_valid) begin
      @(posedge clk);
    end
  endtask

  // Packets straight onto one flow, enqueue port only
  task automatic load_flow(int flow, int count);
    for (int i = 0; i < count; i++) begin
      add_step(1'b1, flow, 1'b0, 0, 0);
    end
    run_directed();
  endtask

  task automatic check_rate(string name, int cycles);
    enq_offered = 0;
    deq_offered = 0;
    rate_window = 0;
    rate_check  = 1'b1;
    wait_cycles(cycles);
    rate_check = 1'b0;
    tb_check(
        enq_offered >= cycles / 2 - 1 && deq_offered >= cycles / 2 - 1, $sformatf(
        "%s: %0d enqueues and %0d dequeues in %0d cycles", name, enq_offered, deq_offered, cycles));
    $display("rate %-29s %0d enqueues, %0d dequeues in %0d cycles", name, enq_offered, deq_offered,
             cycles);
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    model.reset();
    steps.delete();
    step_enq_open = 1'b0;
    step_deq_open = 1'b0;
    step_wait     = 0;
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Stored codewords
  // ---------------------------------------------------------------------------
  // Overall parity and Hamming syndrome of a codeword, {parity, syndrome}
  function automatic logic [7:0] word_status(logic [ECC_CODE_MAX_W-1:0] code, int width);
    logic [6:0] syndrome;
    logic       parity;
    syndrome = '0;
    parity   = 1'b0;
    for (int pos = 0; pos < width; pos++) begin
      if (code[pos]) begin
        syndrome ^= 7'(pos);
        parity   ^= 1'b1;
      end
    end
    return {parity, syndrome};
  endfunction

  // Clean codeword of a data value
  function automatic logic [ECC_CODE_MAX_W-1:0] code_word(int unsigned data, int width);
    logic [ECC_CODE_MAX_W-1:0] code;
    logic [               7:0] status;
    int                        data_bit;
    code     = '0;
    data_bit = 0;
    for (int pos = 1; pos < width; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        code[pos] = data[data_bit];
        data_bit++;
      end
    end
    status = word_status(code, width);
    for (int check = 0; (1 << check) < width; check++) begin
      code[1<<check] = status[check];
    end
    status  = word_status(code, width);
    code[0] = status[7];
    return code;
  endfunction

  function automatic logic [ECC_CODE_MAX_W-1:0] rec_word(int flow);
    return ECC_CODE_MAX_W'(dut.u_pipe.u_rec_ram.g_model.mem_r[flow]);
  endfunction

  function automatic logic [ECC_CODE_MAX_W-1:0] next_word(int cell_id);
    return ECC_CODE_MAX_W'(dut.u_pipe.u_next_ram.g_model.mem_r[cell_id]);
  endfunction

  function automatic logic [ECC_CODE_MAX_W-1:0] flip_mask(int first, int second);
    logic [ECC_CODE_MAX_W-1:0] mask;
    mask = ECC_CODE_MAX_W'(1) << first;
    if (second >= 0) begin
      mask |= ECC_CODE_MAX_W'(1) << second;
    end
    return mask;
  endfunction

  // A second bit different from the first
  function automatic int other_bit(int first, int width);
    return (first + 1 + int'(rnd_below(width - 1))) % width;
  endfunction

  function automatic string flip_name(bit double_flip, bit stale);
    string name;
    name = double_flip ? "double" : "single";
    if (stale) begin
      name = {name, " stale"};
    end
    return name;
  endfunction

  function automatic int head_cell(int flow);
    return model.pkts[model.queue[flow][model.pop_index[flow]]].cell_id;
  endfunction

  function automatic int tail_cell(int flow);
    return model.pkts[model.queue[flow][$]].cell_id;
  endfunction

  task automatic arm_inject(ecc_mem_e mem, logic [ECC_CODE_MAX_W-1:0] flip);
    inject_request.mem   = mem;
    inject_request.flip  = flip;
    inject_request.armed = 1'b1;
    wait_cycles(2);
  endtask

  // An injection that was never applied must not reach a later case
  task automatic disarm_inject(string name, int inject_base);
    tb_check(inject_seen == inject_base + 1, $sformatf(
             "%s: %0d injections applied", name, inject_seen - inject_base));
    inject_request.armed = 1'b0;
    wait_cycles(2);
  endtask

  // ---------------------------------------------------------------------------
  // Errors in forwarded flow records
  // ---------------------------------------------------------------------------
  // Operation a of a flow takes the flips in its record write-back and
  // operation b of the same flow follows it slots slots later (1 is an
  // enqueue, 0 a dequeue). Within four operations b takes the record
  // forwarded, no error is reported and b's write-back clears the word. At
  // five, b reads the word and reports it once.
  //
  // With stale set, the word a and b read from memory first gets a single
  // flip of its own. Operation a reports it once. Operation b reads the same
  // stale word, because its read misses a's write, and must not report it.
  task automatic rec_case(int flow, bit a_enq, bit b_enq, int slots, bit double_flip, bit stale);
    string                     name;
    int                        distance;
    bit                        forwarded;
    int                        first;
    int                        second;
    logic [ECC_CODE_MAX_W-1:0] flip;
    int                        corr_base;
    int                        fatal_base;
    int                        rec_base;
    int                        inject_base;
    int                        stale_bit;

    distance  = 2 * slots + int'(!b_enq) - int'(!a_enq);
    forwarded = distance <= 4;
    name      = $sformatf("record %s %s%s at %0d", flip_name(double_flip, stale),
                          a_enq ? "E" : "D", b_enq ? "E" : "D", distance);
    load_flow(flow, 3);
    wait_cycles(12);
    stale_bit = int'(rnd_below(REC_CODE_W));
    if (stale) begin
      dut.u_pipe.u_rec_ram.g_model.mem_r[flow] = dut.u_pipe.u_rec_ram.g_model.mem_r[flow] ^
                                                 REC_CODE_W'(flip_mask(stale_bit, -1));
    end

    first       = int'(rnd_below(REC_CODE_W));
    second      = double_flip ? other_bit(first, REC_CODE_W) : -1;
    flip        = flip_mask(first, second);
    corr_base   = corr_seen;
    fatal_base  = fatal_seen;
    rec_base    = rec_reports;
    inject_base = inject_seen;
    ecc_armed   = !forwarded || stale;
    watch_flow   = flow;
    watch_status = word_status(flip, REC_CODE_W);
    watch_hit    = 1'b0;

    arm_inject(MEM_FLOW_RECORD, flip);
    if (slots == 0) begin
      add_step(1'b1, flow, 1'b1, flow, 3);
    end else begin
      add_step(a_enq, flow, !a_enq, flow, slots - 1);
      add_step(b_enq, flow, !b_enq, flow, 3);
    end
    run_directed();
    wait_cycles(ECC_LAT_MAX);
    disarm_inject(name, inject_base);
    watch_flow = -1;

    tb_check(watch_hit, $sformatf("%s: flips not stored in the record of flow %0d", name, flow));
    tb_check(fatal_seen == fatal_base, $sformatf("%s: uncorrectable error reported", name));
    if (stale) begin
      tb_check(corr_seen == corr_base + 1 && rec_reports == rec_base + 1, $sformatf(
               "%s: stale record reported %0d times", name, rec_reports - rec_base));
      tb_check(last_capt_rec.corr && int'(last_capt_rec.addr) == flow &&
               int'(last_capt_rec.syndrome) == stale_bit, $sformatf(
               "%s: capture flow %0d syndrome %0d", name, last_capt_rec.addr,
               last_capt_rec.syndrome));
    end else if (forwarded) begin
      tb_check(corr_seen == corr_base && rec_reports == rec_base, $sformatf(
               "%s: forwarded record reported %0d times", name, rec_reports - rec_base));
    end else begin
      tb_check(corr_seen == corr_base + 1 && rec_reports == rec_base + 1, $sformatf(
               "%s: record read from memory reported %0d times", name, rec_reports - rec_base));
      tb_check(last_capt_rec.corr && int'(last_capt_rec.addr) == flow &&
               int'(last_capt_rec.syndrome) == first, $sformatf(
               "%s: capture flow %0d syndrome %0d", name, last_capt_rec.addr,
               last_capt_rec.syndrome));
    end
    tb_check(word_status(rec_word(flow), REC_CODE_W) == '0, $sformatf(
             "%s: record of flow %0d still in error after the next write-back", name, flow));

    // A later operation reads the record from memory
    ecc_armed  = 1'b0;
    corr_base  = corr_seen;
    rec_base   = rec_reports;
    add_step(1'b0, 0, 1'b1, flow, 3);
    run_directed();
    wait_cycles(ECC_LAT_MAX);
    tb_check(corr_seen == corr_base && rec_reports == rec_base && fatal_seen == fatal_base,
             $sformatf("%s: later operation reported an error", name));
    drain(name);
  endtask

  // ---------------------------------------------------------------------------
  // Errors in forwarded packet links
  // ---------------------------------------------------------------------------
  // The flow holds one packet. An enqueue and a dequeue in one slot write and
  // read the link of that packet in the same cycle, and the flips go into the
  // write. The dequeue takes the link forwarded with no report, and the flips
  // stay in the word until the cell is queued again and a packet is appended
  // behind it. With stale set, the word as it stood before the write holds
  // flips of the same kind, and the dequeue reads it and must not report it.
  task automatic link_forward_case(int flow, int reuse_flow, bit double_flip, bit stale);
    string                     name;
    int                        first;
    int                        second;
    logic [ECC_CODE_MAX_W-1:0] flip;
    logic [ECC_CODE_MAX_W-1:0] stored;
    int                        cell_id;
    int                        corr_base;
    int                        fatal_base;
    int                        next_base;
    int                        inject_base;

    name = $sformatf("link %s, read in the write cycle", flip_name(double_flip, stale));
    load_flow(flow, 1);
    wait_cycles(12);
    cell_id = head_cell(flow);
    if (stale) begin
      first  = int'(rnd_below(NEXT_CODE_W));
      second = double_flip ? other_bit(first, NEXT_CODE_W) : -1;
      dut.u_pipe.u_next_ram.g_model.mem_r[cell_id] = NEXT_CODE_W'(
          code_word(rnd_below(CELLS), NEXT_CODE_W) ^ flip_mask(first, second));
    end

    first       = int'(rnd_below(NEXT_CODE_W));
    second      = double_flip ? other_bit(first, NEXT_CODE_W) : -1;
    flip        = flip_mask(first, second);
    corr_base   = corr_seen;
    fatal_base  = fatal_seen;
    next_base   = next_reports;
    inject_base = inject_seen;
    ecc_armed   = 1'b0;

    arm_inject(MEM_PACKET_NEXT, flip);
    add_step(1'b1, flow, 1'b1, flow, 3);
    run_directed();
    wait_cycles(ECC_LAT_MAX);
    disarm_inject(name, inject_base);
    stored = code_word(tail_cell(flow), NEXT_CODE_W) ^ flip;
    tb_check(head_cell(flow) == tail_cell(flow) && model.queued(flow) == 1, $sformatf(
             "%s: flow %0d does not hold the appended packet alone", name, flow));
    tb_check(next_word(cell_id) == stored, $sformatf(
             "%s: link of cell %0d is %h, not the written link %0d with the flips", name,
             cell_id, next_word(cell_id), tail_cell(flow)));

    // The last packet leaves without reading a link
    add_step(1'b0, 0, 1'b1, flow, 3);
    run_directed();
    wait_cycles(ECC_LAT_MAX);
    tb_check(next_word(cell_id) == stored, $sformatf(
             "%s: link of cell %0d changed with no write", name, cell_id));

    // Queued again, the cell gets a clean link from the next append
    add_step(1'b1, reuse_flow, 1'b0, 0, 1, cell_id);
    add_step(1'b1, reuse_flow, 1'b0, 0, 3);
    run_directed();
    wait_cycles(12);
    tb_check(head_cell(reuse_flow) == cell_id, $sformatf("%s: cell %0d not reused", name, cell_id));
    tb_check(next_word(cell_id) == code_word(tail_cell(reuse_flow), NEXT_CODE_W), $sformatf(
             "%s: link of cell %0d not written again", name, cell_id));
    add_step(1'b0, 0, 1'b1, reuse_flow, 3);
    run_directed();
    wait_cycles(ECC_LAT_MAX);

    tb_check(corr_seen == corr_base && next_reports == next_base && fatal_seen == fatal_base,
             $sformatf("%s: %0d link reports, %0d corrected, %0d uncorrectable", name,
                       next_reports - next_base, corr_seen - corr_base, fatal_seen - fatal_base));
    drain(name);
  endtask

  // The same write read one slot later comes from memory: one corrected
  // report, and the word keeps its flip because links are not written back
  task automatic link_read_case(int flow);
    string                     name;
    int                        first;
    logic [ECC_CODE_MAX_W-1:0] flip;
    int                        cell_id;
    int                        corr_base;
    int                        next_base;
    int                        inject_base;

    name = "link single, read one slot later";
    load_flow(flow, 1);
    wait_cycles(12);
    cell_id = head_cell(flow);

    first       = int'(rnd_below(NEXT_CODE_W));
    flip        = flip_mask(first, -1);
    corr_base   = corr_seen;
    next_base   = next_reports;
    inject_base = inject_seen;
    ecc_armed   = 1'b1;

    arm_inject(MEM_PACKET_NEXT, flip);
    add_step(1'b1, flow, 1'b0, 0, 0);
    add_step(1'b0, 0, 1'b1, flow, 3);
    run_directed();
    wait_cycles(ECC_LAT_MAX);
    disarm_inject(name, inject_base);

    tb_check(corr_seen == corr_base + 1 && next_reports == next_base + 1, $sformatf(
             "%s: link read from memory reported %0d times", name, next_reports - next_base));
    tb_check(last_capt_next.corr && int'(last_capt_next.addr) == cell_id &&
             int'(last_capt_next.syndrome) == first, $sformatf(
             "%s: capture cell %0d syndrome %0d, expected cell %0d syndrome %0d", name,
             last_capt_next.addr, last_capt_next.syndrome, cell_id, first));
    tb_check(next_word(cell_id) == (code_word(tail_cell(flow), NEXT_CODE_W) ^ flip), $sformatf(
             "%s: link of cell %0d changed by the read", name, cell_id));
    ecc_armed = 1'b0;
    drain(name);
  endtask

  // Record cases at resolve distances 1 to 4 (single, single over a stale
  // error, double), the first distance that reads from memory, then links
  task automatic forward_ecc_tests();
    int flow;
    flow = 9000;
    for (int kind = 0; kind < 3; kind++) begin
      bit double_flip;
      bit stale;
      double_flip = kind == 2;
      stale       = kind == 1;
      rec_case(flow++, 1'b1, 1'b0, 0, double_flip, stale);
      rec_case(flow++, 1'b0, 1'b1, 1, double_flip, stale);
      rec_case(flow++, 1'b1, 1'b1, 1, double_flip, stale);
      rec_case(flow++, 1'b0, 1'b0, 1, double_flip, stale);
      rec_case(flow++, 1'b1, 1'b0, 1, double_flip, stale);
      rec_case(flow++, 1'b0, 1'b1, 2, double_flip, stale);
      rec_case(flow++, 1'b1, 1'b1, 2, double_flip, stale);
      rec_case(flow++, 1'b0, 1'b0, 2, double_flip, stale);
    end
    rec_case(flow++, 1'b1, 1'b0, 2, 1'b0, 1'b0);
    rec_case(flow++, 1'b0, 1'b1, 3, 1'b0, 1'b0);

    link_read_case(flow++);
    for (int double_flip = 0; double_flip < 2; double_flip++) begin
      for (int stale = 0; stale < 2; stale++) begin
        link_forward_case(flow, flow + 1, double_flip[0], stale[0]);
        flow += 2;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  // Coverage of the traffic phases is checked only when they ran
  task automatic finish_run(bit full);
    $display(
        "counts: %0d activations, %0d continues, %0d idles, %0d empty pops, %0d sent, %0d freed, %0d aged",
        model.activations, model.continues, model.idles, model.empty_pops, model.sends,
        model.frees, model.aged);
    $display("flush done latency max %0d cycles, corrected %0d, fatal %0d, injected %0d",
             done_lat_max, corr_seen, fatal_seen, inject_seen);
    if (full) begin
      tb_check(model.aged > 0, "no aged arrival exercised");
      tb_check(model.frees > 0 && model.empty_pops > 0 && model.activations > 0, "coverage");
      tb_check(model.scheduled_empty_enqs > 0, "no enqueue to a scheduled empty flow");
      $display("enqueues to a scheduled empty flow: %0d", model.scheduled_empty_enqs);
    end
    if (errors == 0 && model.errors == 0) begin
      $display("PASS tb_flowq seed %0d: %0d model checks, %0d tb checks, %0d cycles", seed,
               model.checks, checks, cyc);
      $finish;
    end else begin
      $display("FAIL tb_flowq seed %0d: %0d model errors, %0d tb errors", seed, model.errors,
               errors);
      $fatal(1, "FAIL");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int flow;
    int case_index;
    int corr_base;
    int frees_base;

    trace = $test$plusargs("trace");
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(rnd());
    model           = new(FLOWS, CELLS);

    cyc             = 0;
    errors          = 0;
    checks          = 0;
    now_r           = 32'hFFFF_C000 + 32'(rnd_below(1 << 12));
    rst_n           = 1'b0;
    reset_seen      = 1'b0;
    enq_valid       = 1'b0;
    deq_valid       = 1'b0;
    flush_valid     = 1'b0;
    flush_cmd_valid = 1'b0;
    enq             = '0;
    deq             = '0;
    flush           = '0;
    egr_ready       = 1'b1;
    fev_ready       = 1'b1;
    free_ready      = 1'b1;
    rel_ready       = 1'b1;
    flush_busy      = 1'b0;
    ingress_holds   = 1'b0;
    query_d1        = '0;
    query_d2        = '0;
    busy_hold       = 1'b0;
    held_flow       = -1;
    directed        = 1'b0;
    step_wait       = 0;
    rate_check      = 1'b0;
    ecc_armed       = 1'b0;
    ecc_inject      = '0;
    inject_request  = '0;
    inject_seen     = 0;
    rec_reports     = 0;
    next_reports    = 0;
    last_capt_rec   = '0;
    last_capt_next  = '0;
    watch_flow      = -1;
    watch_status    = '0;
    watch_hit       = 1'b0;
    model_off       = 1'b0;
    done_timing     = 1'b0;
    first_access    = 1'b0;
    old_arrivals    = 1'b1;
    done_lat_max    = 0;
    set_traffic(0, 0, 0, 0, 1, 1'b0);
    set_backpressure(0, 0, 0);
    $display("tb_flowq seed %0d", seed);

    // One reset edge from the random power-up state
    wait_cycles(1);
    rst_n <= 1'b1;
    while (!init_done) begin
      @(posedge clk);
    end
    wait_cycles(2);

    // +forward_ecc runs the forwarded-word injection cases alone
    if ($test$plusargs("forward_ecc")) begin
      old_arrivals = 1'b0;
      forward_ecc_tests();
      model.final_check();
      finish_run(1'b0);
    end

    // -------------------------------------------------------------------------
    // Same-flow enqueue and dequeue at every slot distance and queue depth
    // -------------------------------------------------------------------------
    case_index = 0;
    for (int depth = 0; depth < 4; depth++) begin
      for (int pattern = 0; pattern < 8; pattern++) begin
        for (int gap = 0; gap < 4; gap++) begin
          flow = 100 + case_index;
          case_index++;
          for (int i = 0; i < depth; i++) begin
            add_step(1'b1, flow, 1'b0, 0, 2);
          end
          unique case (pattern)
            0: add_step(1'b1, flow, 1'b1, flow, gap);
            1: begin
              add_step(1'b1, flow, 1'b0, 0, gap);
              add_step(1'b0, 0, 1'b1, flow, gap);
            end
            2: begin
              add_step(1'b0, 0, 1'b1, flow, gap);
              add_step(1'b1, flow, 1'b0, 0, gap);
            end
            3: begin
              add_step(1'b0, 0, 1'b1, flow, gap);
              add_step(1'b0, 0, 1'b1, flow, gap);
            end
            4: begin
              add_step(1'b1, flow, 1'b1, flow, gap);
              add_step(1'b1, flow, 1'b1, flow, gap);
            end
            5: begin
              add_step(1'b0, 0, 1'b1, flow, gap);
              add_step(1'b1, flow, 1'b1, flow, gap);
            end
            6: begin
              add_step(1'b1, flow, 1'b1, flow, gap);
              add_step(1'b0, 0, 1'b1, flow, gap);
            end
            default: begin
              add_step(1'b1, flow, 1'b0, 0, gap);
              add_step(1'b1, flow, 1'b1, flow, gap);
              add_step(1'b0, 0, 1'b1, flow, gap);
            end
          endcase
          // Empty the flow back to back, then pop it once more
          for (int i = 0; i < depth + 3; i++) begin
            add_step(1'b0, 0, 1'b1, flow, 0);
          end
          add_step(1'b0, 0, 1'b0, 0, 3);
        end
      end
    end
    run_directed();
    drain("directed hazards");

    // -------------------------------------------------------------------------
    // Rate: one flow, then many flows
    // -------------------------------------------------------------------------
    old_arrivals = 1'b0;
    load_flow(42, 8);
    set_traffic(100, 100, 100, 42, 1, 1'b0);
    wait_cycles(20);
    check_rate("one flow", 400);
    drain("rate one flow");
    set_traffic(100, 100, 100, 2000, 2048, 1'b0);
    wait_cycles(200);
    check_rate("2048 flows", 400);
    drain("rate many flows");
    old_arrivals = 1'b1;

    // -------------------------------------------------------------------------
    // Random traffic over few flows, with backpressure
    // -------------------------------------------------------------------------
    set_traffic(70, 90, 40, 8, 4, 1'b0);
    set_backpressure(30, 30, 0);
    wait_cycles(30000);
    set_traffic(85, 95, 60, 8, 2, 1'b0);
    set_backpressure(60, 10, 0);
    wait_cycles(20000);
    drain("random few flows");

    // -------------------------------------------------------------------------
    // Random traffic over many flows, with backpressure
    // -------------------------------------------------------------------------
    set_traffic(80, 85, 10, 0, 1, 1'b1);
    set_backpressure(20, 40, 0);
    wait_cycles(40000);
    set_traffic(60, 95, 5, 0, 1, 1'b1);
    set_backpressure(50, 50, 0);
    wait_cycles(20000);
    drain("random many flows");

    // -------------------------------------------------------------------------
    // Discard flush with other flows served at full rate
    // -------------------------------------------------------------------------
    old_arrivals = 1'b0;
    load_flow(5000, 10);
    wait_cycles(20);
    busy_hold = 1'b1;
    hot_base  = 5000;
    start_flush(5000, FLUSH_DISCARD);
    set_traffic(100, 100, 100, 20, 16, 1'b0);
    check_rate("during discard flush", 400);
    tb_check(model.frees == 0, "discard flush used a taken dequeue slot");
    set_traffic(60, 70, 20, 4996, 8, 1'b0);
    set_backpressure(0, 0, 30);
    wait_cycles(300);
    busy_hold = 1'b0;
    wait_flush_done("discard under traffic");
    set_backpressure(0, 0, 0);
    drain("discard flush under traffic");

    // Drain flush with traffic
    load_flow(5001, 12);
    wait_cycles(20);
    busy_hold = 1'b1;
    start_flush(5001, FLUSH_DRAIN);
    set_traffic(100, 100, 100, 20, 16, 1'b0);
    check_rate("during drain flush", 400);
    set_traffic(60, 70, 20, 4997, 8, 1'b0);
    wait_cycles(200);
    busy_hold = 1'b0;
    wait_flush_done("drain under traffic");
    drain("drain flush under traffic");

    // -------------------------------------------------------------------------
    // Empty pop after a discard flush, and done timing
    // -------------------------------------------------------------------------
    load_flow(6000, 5);
    wait_cycles(20);
    held_flow  = 6000;
    frees_base = model.frees;
    set_traffic(0, 100, 0, 0, 1, 1'b0);
    done_timing = 1'b1;
    start_flush(6000, FLUSH_DISCARD);
    wait_cycles(60);
    tb_check(model.flush_open, "discard flush done while the flow is still scheduled");
    tb_check(model.frees == frees_base + 5, "discard flush did not free the queued packets");
    // Enqueue to the flow while it is empty but still scheduled: no activation
    busy_hold = 1'b1;
    load_flow(6000, 1);
    wait_cycles(30);
    tb_check(model.frees == frees_base + 6, "discard flush did not free a late packet");
    busy_hold = 1'b0;
    wait_cycles(4);
    held_flow = -1;
    wait_flush_done("empty pop after discard");
    tb_check(model.empty_pops > 0, "no empty pop seen");
    done_timing = 1'b0;
    drain("empty pop after discard");

    // Busy from ingress holds done back
    load_flow(6001, 3);
    wait_cycles(20);
    busy_hold = 1'b1;
    set_traffic(0, 100, 0, 0, 1, 1'b0);
    start_flush(6001, FLUSH_DRAIN);
    wait_cycles(100);
    tb_check(model.flush_open, "drain flush done while ingress busy");
    done_timing = 1'b1;
    busy_hold   = 1'b0;
    wait_flush_done("busy release");
    done_timing = 1'b0;
    drain("busy holds flush done");

    // Flush of an idle flow while ingress still holds a packet of it
    busy_hold = 1'b1;
    set_traffic(0, 100, 0, 0, 1, 1'b0);
    start_flush(6100 + int'(rnd_below(100)), FLUSH_DRAIN);
    wait_cycles(50);
    tb_check(model.flush_open, "flush of an idle flow done while ingress busy");
    load_flow(model.flush_flow, 1);
    busy_hold = 1'b0;
    wait_flush_done("idle flow, ingress busy");
    drain("idle flow with ingress busy");

    // -------------------------------------------------------------------------
    // Flush of a flow with a dequeue in flight, at several offsets
    // -------------------------------------------------------------------------
    for (int offset = 0; offset < 6; offset++) begin
      flow = 7000 + offset;
      load_flow(flow, 4);
      wait_cycles(20);
      fork
        begin
          add_step(1'b0, 0, 1'b1, flow, 0);
          add_step(1'b0, 0, 1'b1, flow, 0);
          run_directed();
        end
        begin
          wait_cycles(offset);
          start_flush(flow, FLUSH_DISCARD);
        end
      join
      set_traffic(0, 100, 0, 0, 1, 1'b0);
      wait_flush_done("flush mid-dequeue");
      drain("flush mid-dequeue");
    end

    // -------------------------------------------------------------------------
    // Reset in mid-traffic, then a request in the first cycle after it
    // -------------------------------------------------------------------------
    set_traffic(80, 90, 30, 8, 8, 1'b0);
    set_backpressure(20, 20, 0);
    wait_cycles(1000 + int'(rnd_below(100)));
    set_traffic(0, 0, 0, 0, 1, 1'b0);
    first_access = 1'b1;
    apply_reset(3);
    enq.flow = FLOW_W'(300);
    enq.head = CELL_W'(model.take_cell(0));
    enq.info = make_info();
    deq.flow = FLOW_W'(301);
    deq.cls = '0;
    deq.charged_len = '0;
    while (!init_done || first_access) begin
      @(posedge clk);
    end
    drain("reset in traffic");

    // -------------------------------------------------------------------------
    // SECDED: single-bit errors are corrected
    // -------------------------------------------------------------------------
    corr_base = corr_seen;
    ecc_armed = 1'b1;
    // Record of an idle flow
    dut.u_pipe.u_rec_ram.g_model.mem_r[900] = dut.u_pipe.u_rec_ram.g_model.mem_r[900] ^
                                       REC_CODE_W'(64'd1 << rnd_below(REC_CODE_W));
    load_flow(900, 3);
    wait_cycles(ECC_LAT_MAX);
    tb_check(corr_seen == corr_base + 1, "record error not corrected");
    // Link inside a queue
    dut.u_pipe.u_next_ram.g_model.mem_r[int'(model.pkts[model.queue[900][0]].cell_id)] =
        dut.u_pipe.u_next_ram.g_model.mem_r[int'(model.pkts[model.queue[900][0]].cell_id)] ^
        NEXT_CODE_W'(64'd1 << rnd_below(NEXT_CODE_W));
    add_step(1'b0, 0, 1'b1, 900, 4);
    run_directed();
    wait_cycles(ECC_LAT_MAX);
    tb_check(corr_seen == corr_base + 2, "link error not corrected");
    // Record of a queued flow, head field
    dut.u_pipe.u_rec_ram.g_model.mem_r[900] = dut.u_pipe.u_rec_ram.g_model.mem_r[900] ^
                                       REC_CODE_W'(64'd1 << (REC_CODE_W - 1 - rnd_below(8)));
    add_step(1'b0, 0, 1'b1, 900, 4);
    run_directed();
    wait_cycles(ECC_LAT_MAX);
    tb_check(corr_seen == corr_base + 3, "record error in a queued flow not corrected");
    ecc_armed = 1'b0;
    drain("secded correction");

    // -------------------------------------------------------------------------
    // SECDED: flips injected into forwarded records and links
    // -------------------------------------------------------------------------
    forward_ecc_tests();

    // -------------------------------------------------------------------------
    // SECDED: a double-bit error is reported as fatal
    // -------------------------------------------------------------------------
    model.final_check();
    model_off = 1'b1;
    dut.u_pipe.u_rec_ram.g_model.mem_r[901] = dut.u_pipe.u_rec_ram.g_model.mem_r[901] ^ REC_CODE_W'(3 << 4);
    add_step(1'b1, 901, 1'b0, 0, 4);
    run_directed();
    wait_cycles(ECC_LAT_MAX);
    tb_check(fatal_seen == 1, "double-bit error not reported");

    finish_run(1'b1);
  end

endmodule
