// =============================================================================
// tb_egress.sv : agt_egress unit testbench
// =============================================================================

module tb_egress;
  import agt_pkg::*;
  import agt_egress_pkg::REL_DEPTH;

  localparam int unsigned CELLS = 8192;
  localparam longint WATCHDOG = 400000;

  typedef struct {
    int flow;
    int          len;
    bit          ce;
    adm_charge_t charge;
    int          cells[$];
    int          bad_cell;
    int          beats;
    int          sent;
    int          freed;
    bit          done_mac;
    bit          done_rel;
    bit          done_stat;
    bit          aborted;
    longint      first_cycle;
    longint      last_cycle;
  } pkt_t;

  typedef struct {
    longint            due;
    logic [DATA_W-1:0] data;
  } rd_ret_t;

  typedef struct {
    longint due;
    int     next;
    bit     uncorr;
  } link_ret_t;

  typedef struct {
    longint due;
    int     charged;
    int     actual;
  } refund_plan_t;

  typedef struct {
    longint due;
    int     id;
    int     charged;
  } deq_plan_t;

  localparam int DEQ_DELAY = 3;
  // Pop event to the descriptor on the decision port through agt_flowq, less
  // the cycle the driver takes to present a handed-over descriptor
  localparam int FLOWQ_DELAY = 4;

  // ---------------------------------------------------------------------------
  // Clock and design
  // ---------------------------------------------------------------------------
  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     fatal;

  logic                     egr_valid;
  egr_desc_t                egr;
  logic                     egr_ready;
  logic                     refund_valid;
  refund_t                  refund;
  logic                     pop_ev_valid;
  pop_ev_t                  pop_ev;
  logic                     budget_ok;
  logic                     budget_near;
  logic                     pkt_start;
  logic                     rd_valid;
  cb_rd_t                   rd;
  logic                     rd_data_valid;
  logic        [DATA_W-1:0] rd_data;
  logic                     link_rd_valid;
  logic        [CELL_W-1:0] link_rd_cell;
  logic                     link_res_valid;
  logic        [CELL_W-1:0] link_res_next;
  logic                     link_res_uncorr;
  logic                     free_valid;
  logic        [CELL_W-1:0] free_cell;
  logic                     rel_valid;
  adm_charge_t              rel;
  logic                     rel_ready;
  logic                     mac_tvalid;
  logic                     mac_tready;
  logic                     mac_tlast;
  logic        [DATA_W-1:0] mac_tdata;
  logic        [KEEP_W-1:0] mac_tkeep;
  mac_user_t                mac_tuser;
  logic                     stat_valid;
  out_stat_t                stat;

  always #1 clk = ~clk;

  agt_egress dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_fatal         (fatal),
      .i_egr_valid     (egr_valid),
      .i_egr           (egr),
      .o_egr_ready     (egr_ready),
      .i_refund_valid  (refund_valid),
      .i_refund        (refund),
      .i_pop_ev_valid  (pop_ev_valid),
      .i_pop_ev        (pop_ev),
      .o_budget_ok     (budget_ok),
      .o_budget_near   (budget_near),
      .o_pkt_start     (pkt_start),
      .o_rd_valid      (rd_valid),
      .o_rd            (rd),
      .i_rd_valid      (rd_data_valid),
      .i_rd_data       (rd_data),
      .o_link_rd_valid (link_rd_valid),
      .o_link_rd_cell  (link_rd_cell),
      .i_link_rd_valid (link_res_valid),
      .i_link_rd_next  (link_res_next),
      .i_link_rd_uncorr(link_res_uncorr),
      .o_free_valid    (free_valid),
      .o_free_cell     (free_cell),
      .o_rel_valid     (rel_valid),
      .o_rel           (rel),
      .i_rel_ready     (rel_ready),
      .o_mac_tvalid    (mac_tvalid),
      .i_mac_tready    (mac_tready),
      .o_mac_tlast     (mac_tlast),
      .o_mac_tdata     (mac_tdata),
      .o_mac_tkeep     (mac_tkeep),
      .o_mac_tuser     (mac_tuser),
      .o_stat_valid    (stat_valid),
      .o_stat          (stat)
  );

  // ---------------------------------------------------------------------------
  // One-cycle resets
  // ---------------------------------------------------------------------------
  // Idle units reset for a single edge from random power-up state, with the
  // assertions on. The ports that face other units are closed in the reset
  // cycle itself, and every request and valid is low after it.
  localparam int unsigned RESET_UNITS = 8;
  localparam int unsigned RESET_CYCLES = 64;

  logic                   quick_rst_n;
  logic [RESET_UNITS-1:0] quick_closed;
  logic [RESET_UNITS-1:0] quick_busy;
  int unsigned            quick_errors;
  int unsigned            quick_open_errors;
  logic                   quick_done;

  for (genvar unit = 0; unit < RESET_UNITS; unit++) begin : g_quick
    logic egr_ready_q;
    logic budget_ok_q;
    logic budget_near_q;
    logic pkt_start_q;
    logic rd_valid_q;
    logic link_rd_valid_q;
    logic free_valid_q;
    logic rel_valid_q;
    logic mac_tvalid_q;
    logic stat_valid_q;

    /* verilator lint_off PINCONNECTEMPTY */
    agt_egress u_quick (
        .i_clk           (clk),
        .i_rst_n         (quick_rst_n),
        .i_fatal         (1'b0),
        .i_egr_valid     (1'b0),
        .i_egr           ('0),
        .o_egr_ready     (egr_ready_q),
        .i_refund_valid  (1'b0),
        .i_refund        ('0),
        .i_pop_ev_valid  (1'b0),
        .i_pop_ev        ('0),
        .o_budget_ok     (budget_ok_q),
        .o_budget_near   (budget_near_q),
        .o_pkt_start     (pkt_start_q),
        .o_rd_valid      (rd_valid_q),
        .o_rd            (),
        .i_rd_valid      (1'b0),
        .i_rd_data       ('0),
        .o_link_rd_valid (link_rd_valid_q),
        .o_link_rd_cell  (),
        .i_link_rd_valid (1'b0),
        .i_link_rd_next  ('0),
        .i_link_rd_uncorr(1'b0),
        .o_free_valid    (free_valid_q),
        .o_free_cell     (),
        .o_rel_valid     (rel_valid_q),
        .o_rel           (),
        .i_rel_ready     (1'b1),
        .o_mac_tvalid    (mac_tvalid_q),
        .i_mac_tready    (1'b1),
        .o_mac_tlast     (),
        .o_mac_tdata     (),
        .o_mac_tkeep     (),
        .o_mac_tuser     (),
        .o_stat_valid    (stat_valid_q),
        .o_stat          ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign quick_closed[unit] = !egr_ready_q && !mac_tvalid_q && !rel_valid_q;
    // A unit not ready with its budget open counts as busy
    assign quick_busy[unit] = pkt_start_q || rd_valid_q || link_rd_valid_q || free_valid_q
                              || rel_valid_q || mac_tvalid_q || stat_valid_q
                              || !(egr_ready_q && budget_ok_q && !budget_near_q);
  end

  tb_reset_watch #(
      .NAME  ("tb_egress"),
      .UNITS (RESET_UNITS),
      .CYCLES(RESET_CYCLES),
      .SWEEP (1'b0)
  ) u_quick_watch (
      .i_clk      (clk),
      .i_busy     (quick_busy),
      .i_init_done('0),
      .o_rst_n    (quick_rst_n),
      .o_errors   (quick_errors),
      .o_done     (quick_done)
  );

  // Sampled before the reset edge
  initial begin
    quick_open_errors = 0;
    @(posedge clk);
    if (quick_closed != '1) begin
      quick_open_errors++;
      $display("FAIL tb_egress: ports open in the reset cycle, closed %b", quick_closed);
    end
  end

  // ---------------------------------------------------------------------------
  // Random source and failure reporting
  // ---------------------------------------------------------------------------
  longint unsigned rng_state;
  longint          cycle = 0;
  int              errors = 0;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  function automatic int unsigned urange(int unsigned n);
    return (n == 0) ? 0 : rnd() % n;
  endfunction

  function automatic logic [DATA_W-1:0] rnd_data();
    logic [DATA_W-1:0] value;
    for (int word = 0; word < DATA_W / 32; word++) value[word*32+:32] = rnd();
    return value;
  endfunction

  task automatic fail(input string msg);
    $display("FAIL cycle %0d: %s", cycle, msg);
    errors++;
    $fatal(1, "tb_egress: check failed");
  endtask

  // Reference rules
  function automatic int beats_of(input int len);
    return (len + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic int cells_of(input int len);
    return (len + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  function automatic logic [KEEP_W-1:0] keep_of(input int len);
    logic [KEEP_W-1:0] keep;
    int tail;
    tail = len % BEAT_BYTES;
    keep = '1;
    if (tail != 0) begin
      keep = '0;
      for (int byte_idx = 0; byte_idx < tail; byte_idx++) keep[byte_idx] = 1'b1;
    end
    return keep;
  endfunction

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  int                        mac_ready_pct;
  int                        rel_ready_pct;
  int                        desc_gap;
  int                        pop_gap;
  bit                        sched_slots;
  bit                        budget_off;
  int                        empty_pct;
  int                        stale_pct;
  bit                        mac_hold;
  int                        deq_delay;
  int                        rel_low_max;
  int                        rel_high_max;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  // Cell buffer contents
  logic         [DATA_W-1:0] cell_data          [int];
  int                        cell_next          [CELLS];
  bit                        cell_bad           [CELLS];
  int                        cell_pkt           [CELLS];
  int                        cell_reads         [CELLS];
  bit                        cell_freed         [CELLS];
  int                        cell_pool          [    $];

  // Packets, in decision order
  pkt_t                      pkts               [int];
  int                        pkt_next;
  int                        desc_q             [    $];
  int                        mac_q              [    $];
  int                        rel_q              [    $];
  int                        stat_q             [    $];
  int                        gap_count;
  int                        mac_beat;

  // Cell buffer return paths
  rd_ret_t                   rd_ret             [    $];
  link_ret_t                 link_ret           [    $];

  // Budget and scheduler
  int                        unsent_model;
  int                        credit_prev;
  bit                        sched_allow;
  bit                        sched_phase;
  int                        near_holds;
  longint                    pop_due            [    $];
  refund_plan_t              refund_plan        [    $];
  int                        budget_low_cycles;
  int                        budget_high_cycles;
  int                        pops;
  int                        empty_pops;

  // Release FIFO fill, from the last frees and the releases
  int                        rel_held;
  bit                        rel_fire_prev;
  int                        rel_burst_left;
  bit                        rel_burst_high;

  // MAC payload hold check
  bit                        mac_stall_prev;
  logic         [DATA_W-1:0] mac_data_prev;
  logic         [KEEP_W-1:0] mac_keep_prev;
  logic                      mac_last_prev;
  mac_user_t                 mac_user_prev;

  // Fatal handling
  longint                    fatal_cycle;
  bit                        halted_expected;
  bit                        fatal_rel_full;
  bit                        fatal_late_start;

  // Measurements
  longint                    mac_beats;
  longint                    mac_idle;
  longint                    inner_idle;
  int                        pkt_idle;
  longint                    rel_full_cycles;
  longint                    multi_waits;
  int                        pkts_sent;
  int                        frees_seen;
  int                        aborted_pkts;
  int                        pkt_starts;
  int                        aborted_starts;
  bit                        start_expected;
  longint                    first_cycle_of     [int];
  longint                    last_cycle_of      [int];
  int                        pop_wait;
  int                        pend_q             [    $];
  deq_plan_t                 deq_q              [    $];
  bit                        egr_fired;

  task automatic model_reset();
    cell_data.delete();
    cell_pool.delete();
    for (int cid = 0; cid < CELLS; cid++) begin
      cell_pkt[cid]   = -1;
      cell_bad[cid]   = 0;
      cell_reads[cid] = 0;
      cell_freed[cid] = 0;
      cell_pool.push_back(cid);
    end
    pkts.delete();
    desc_q.delete();
    mac_q.delete();
    rel_q.delete();
    stat_q.delete();
    rd_ret.delete();
    link_ret.delete();
    refund_plan.delete();
    pend_q.delete();
    deq_q.delete();
    pop_wait         = 0;
    unsent_model     = 0;
    credit_prev      = 0;
    sched_allow      = 0;
    sched_phase      = 0;
    pop_due.delete();
    mac_beat         = 0;
    gap_count        = 0;
    mac_stall_prev   = 0;
    pkt_idle         = 0;
    rel_held         = 0;
    rel_fire_prev    = 0;
    rel_burst_left   = 0;
    rel_burst_high   = 0;
    fatal_cycle      = -1;
    halted_expected  = 0;
    fatal_rel_full   = 0;
    fatal_late_start = 0;
    egr_fired        = 0;
    start_expected   = 0;
  endtask

  // Build a packet in free cells and queue its descriptor
  task automatic make_pkt(input int len, input int bad_cell);
    pkt_t pkt;
    int   id;
    pkt.flow = int'(urange(1 << FLOW_W));
    pkt.len = len;
    pkt.ce = urange(2) == 1;
    pkt.charge.pool = pool_e'(urange(4));
    pkt.charge.src = SRC_W'(urange(NUM_SRC));
    pkt.charge.cls = CLASS_W'(urange(NUM_CLASS));
    pkt.charge.cells = PKT_CELLS_W'(cells_of(len));
    pkt.bad_cell = bad_cell;
    pkt.beats = beats_of(len);
    pkt.sent = 0;
    pkt.freed = 0;
    pkt.done_mac = 0;
    pkt.done_rel = 0;
    pkt.done_stat = 0;
    pkt.aborted = 0;
    pkt.first_cycle = -1;
    pkt.last_cycle = -1;
    id = pkt_next++;
    if (cell_pool.size() < cells_of(len)) fail("testbench cell pool empty");
    for (int cell_idx = 0; cell_idx < cells_of(len); cell_idx++) begin
      int cid;
      cid = cell_pool.pop_front();
      pkt.cells.push_back(cid);
      cell_pkt[cid]   = id;
      cell_reads[cid] = 0;
      cell_freed[cid] = 0;
      cell_bad[cid]   = (cell_idx == bad_cell);
      for (int beat = 0; beat < CELL_BEATS; beat++) cell_data[cid*CELL_BEATS+beat] = rnd_data();
    end
    for (int cell_idx = 0; cell_idx < cells_of(len); cell_idx++) begin
      cell_next[pkt.cells[cell_idx]] = (cell_idx + 1 < cells_of(len)) ? pkt.cells[cell_idx+1] :
          int'(urange(CELLS));
    end
    pkts[id] = pkt;
    pend_q.push_back(id);
  endtask

  function automatic int cell_beats(input int id, input int cell_idx);
    int rest;
    rest = pkts[id].beats - cell_idx * CELL_BEATS;
    return (rest > CELL_BEATS) ? CELL_BEATS : rest;
  endfunction

  function automatic int cell_index(input int id, input int cid);
    foreach (pkts[id].cells[cell_idx]) if (pkts[id].cells[cell_idx] == cid) return cell_idx;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle: drive inputs, then check outputs against the model
  // ---------------------------------------------------------------------------
  task automatic step();
    bit mac_fire;
    bit rel_fire;

    // Cell buffer returns due in this cycle
    rd_data_valid = 0;
    rd_data = 'x;
    if (rd_ret.size() != 0 && rd_ret[0].due == cycle) begin
      rd_data_valid = 1;
      rd_data = rd_ret.pop_front().data;
    end
    link_res_valid  = 0;
    link_res_next   = 'x;
    link_res_uncorr = 0;
    if (link_ret.size() != 0 && link_ret[0].due == cycle) begin
      link_res_valid  = 1;
      link_res_next   = CELL_W'(link_ret[0].next);
      link_res_uncorr = link_ret[0].uncorr;
      void'(link_ret.pop_front());
    end
    // Sinks. With rel_low_max set, the release port alternates runs of up to
    // rel_low_max cycles low and rel_high_max cycles high.
    mac_tready = !mac_hold && (urange(100) < mac_ready_pct);
    rel_ready  = urange(100) < rel_ready_pct;
    if (rel_low_max != 0) begin
      if (rel_burst_left == 0) begin
        rel_burst_high = !rel_burst_high;
        rel_burst_left = 1 + int'(urange(rel_burst_high ? rel_high_max : rel_low_max));
      end
      rel_burst_left--;
      rel_ready = rel_burst_high;
    end

    // Decision queue, at most one descriptor every desc_gap cycles
    if (egr_fired) egr_valid = 0;

    if (!egr_valid && desc_q.size() != 0 && gap_count == 0) begin
      int id;
      id = desc_q[0];
      egr_valid = 1;
      egr.flow = FLOW_W'(pkts[id].flow);
      egr.head = CELL_W'(pkts[id].cells[0]);
      egr.info.len = LEN_W'(pkts[id].len);
      egr.info.ce = pkts[id].ce;
      egr.info.arrival = TIME_W'(rnd());
      egr.info.charge = pkts[id].charge;
    end
    if (gap_count != 0) gap_count--;

    // Budget events
    pop_ev_valid = 0;
    pop_ev = '0;
    refund_valid = 0;
    refund = '0;
    // Scheduler model: a pop charges the budget, and the dequeue a few
    // cycles later hands the descriptor over and sends the refund
    if (pop_wait != 0) pop_wait--;
    else if (sched_slots ? (pop_due.size() != 0 && pop_due[0] == cycle) : sched_allow) begin
      int charged;
      if (pend_q.size() != 0 && urange(100) < empty_pct) begin
        charged = (urange(8) == 0) ? 1 + int'(urange(16383)) : 1 + int'(urange(2000));
        refund_plan.push_back('{due: cycle + deq_delay, charged: charged, actual: 0});
        pop_ev_valid = 1;
        empty_pops++;
      end else if (pend_q.size() != 0) begin
        int id;
        id = pend_q.pop_front();
        charged = pkts[id].len;
        if (urange(100) < stale_pct) charged = 1 + int'(urange(9216));
        deq_q.push_back('{due: cycle + deq_delay, id: id, charged: charged});
        pop_ev_valid = 1;
      end
      if (pop_ev_valid) begin
        pop_ev.list = LIST_W'(rnd());
        pop_ev.flow = FLOW_W'(rnd());
        pop_ev.value = rnd();
        pop_ev.len = LEN_W'(charged);
        pop_wait = pop_gap;
        pops++;
      end
    end
    if (deq_q.size() != 0 && deq_q[0].due <= cycle) begin
      desc_q.push_back(deq_q[0].id);
      refund_plan.push_back('{due: cycle, charged: deq_q[0].charged,
                            actual: pkts[deq_q[0].id].len});
      void'(deq_q.pop_front());
    end
    if (refund_plan.size() != 0 && refund_plan[0].due <= cycle) begin
      refund_valid = 1;
      refund.cls = CLASS_W'(rnd());
      refund.charged_len = LEN_W'(refund_plan[0].charged);
      refund.actual_len = LEN_W'(refund_plan[0].actual);
      refund.empty = (refund_plan[0].actual == 0);
      void'(refund_plan.pop_front());
    end

    while (pop_due.size() != 0 && pop_due[0] <= cycle) void'(pop_due.pop_front());

    // Descriptor handshake, taken at the coming edge
    egr_fired = egr_valid && egr_ready;
    if (egr_fired) begin
      mac_q.push_back(desc_q[0]);
      rel_q.push_back(desc_q[0]);
      stat_q.push_back(desc_q[0]);
      void'(desc_q.pop_front());
      gap_count = desc_gap;
    end

    // Beat reads
    if (rd_valid) begin
      int cid;
      int id;
      cid = int'(rd.cell_id);
      id  = cell_pkt[cid];
      if (id < 0 || cell_freed[cid]) fail($sformatf("read of cell %0d outside a packet", cid));
      // Only the packet loaded before the fatal state can start later, after
      // waiting for release room
      if (halted_expected && cell_reads[cid] == 0 && pkts[id].cells[0] == cid && int'(rd.beat) == 0
          && cycle > fatal_cycle + 1) begin
        if (!fatal_rel_full || fatal_late_start) fail("packet started after the fatal state");
        fatal_late_start = 1;
      end
      if (int'(rd.beat) != cell_reads[cid]) fail("beats of a cell read out of order");
      cell_reads[cid]++;
      rd_ret.push_back('{due: cycle + CB_RD_LAT, data: cell_data[cid*CELL_BEATS+int'(rd.beat)]});
    end

    // Link reads
    if (link_rd_valid) begin
      int cid;
      int id;
      int cell_idx;
      cid = int'(link_rd_cell);
      id  = cell_pkt[cid];
      if (id < 0 || cell_freed[cid]) fail("link read outside a packet");
      cell_idx = cell_index(id, cid);
      if (cell_idx + 1 >= pkts[id].cells.size()) fail("link read of a last cell");
      link_ret.push_back('{due: cycle + CB_LINK_LAT, next: cell_next[cid], uncorr: cell_bad[cid]
                         });
    end

    // Cell frees
    if (free_valid) begin
      int cid;
      int id;
      int cell_idx;
      cid = int'(free_cell);
      id  = cell_pkt[cid];
      if (id < 0 || cell_freed[cid]) fail($sformatf("free of cell %0d not in a packet", cid));
      cell_idx = cell_index(id, cid);
      if (pkts[id].bad_cell >= 0 && cell_idx > pkts[id].bad_cell)
        fail("cell past a bad link freed");
      if (!(pkts[id].bad_cell >= 0 && cell_idx == pkts[id].bad_cell)
          && cell_reads[cid] != cell_beats(
              id, cell_idx
          )) begin
        fail($sformatf(
             "cell %0d freed after %0d of %0d reads", cid, cell_reads[cid], cell_beats(id, cell_idx)
             ));
      end
      if (cell_reads[cid] == 0) fail("cell freed before any read");
      // The charge is pushed with the read of the packet's last beat
      if (cell_idx == pkts[id].bad_cell || cell_idx == pkts[id].cells.size() - 1) rel_held++;
      cell_freed[cid] = 1;
      pkts[id].freed++;
      frees_seen++;
    end

    // Packet start, in the cycle after a first beat leaves
    if (pkt_start !== start_expected) begin
      fail($sformatf("packet start %b, expected %b", pkt_start, start_expected));
    end
    if (pkt_start) pkt_starts++;
    start_expected = 0;

    // MAC beats. Between a packet's first and last beat the port is never
    // idle, whatever the MAC and the release port do.
    mac_fire = mac_tvalid && mac_tready;
    if (mac_beat != 0 && !mac_tvalid) begin
      pkt_idle++;
      inner_idle++;
    end
    if (mac_stall_prev) begin
      if (!mac_tvalid || mac_tdata !== mac_data_prev || mac_tkeep !== mac_keep_prev
          || mac_tlast !== mac_last_prev || mac_tuser !== mac_user_prev) begin
        fail("MAC payload changed while stalled");
      end
    end
    mac_stall_prev = mac_tvalid && !mac_tready;
    mac_data_prev  = mac_tdata;
    mac_keep_prev  = mac_tkeep;
    mac_last_prev  = mac_tlast;
    mac_user_prev  = mac_tuser;
    if (mac_fire) begin
      int id;
      int cid;
      int beat;
      if (mac_q.size() == 0) fail("MAC beat without a packet");
      id   = mac_q[0];
      cid  = pkts[id].cells[mac_beat/CELL_BEATS];
      beat = mac_beat % CELL_BEATS;
      if (mac_beat == 0) begin
        first_cycle_of[id] = cycle;
        start_expected = 1;
        if (pkts[id].bad_cell >= 0) aborted_starts++;
      end
      if (mac_tdata !== cell_data[cid*CELL_BEATS+beat])
        fail($sformatf("MAC data, beat %0d", mac_beat));
      if (mac_tuser.ce !== pkts[id].ce || mac_tuser.cls !== pkts[id].charge.cls) fail("MAC TUSER");
      if (pkts[id].bad_cell >= 0 && mac_beat >= pkts[id].bad_cell * CELL_BEATS && mac_tlast) begin
        // A bad link ends the packet inside the cell that holds the link
        if (!mac_tuser.aborted) fail("aborted packet without the abort bit");
        if (mac_tkeep !== '1) fail("aborted beat keep");
        if (mac_beat >= (pkts[id].bad_cell + 1) * CELL_BEATS) fail("abort too late");
        pkts[id].aborted = 1;
        aborted_pkts++;
      end else begin
        if (mac_tuser.aborted) fail("abort bit on a good packet");
        if (mac_tlast !== (mac_beat == pkts[id].beats - 1))
          fail($sformatf("TLAST at beat %0d", mac_beat));
        if (mac_tkeep !== ((mac_beat == pkts[id].beats - 1) ? keep_of(pkts[id].len) : '1)) begin
          fail("TKEEP");
        end
      end
      mac_beat++;
      mac_beats++;
      if (mac_tlast) begin
        if (pkt_idle != 0) begin
          fail($sformatf("%0d idle cycles inside packet %0d of %0d beats", pkt_idle, id,
                         pkts[id].beats));
        end
        pkt_idle            = 0;
        pkts[id].done_mac   = 1;
        pkts[id].last_cycle = cycle;
        last_cycle_of[id]   = cycle;
        void'(mac_q.pop_front());
        mac_beat = 0;
        pkts_sent++;
      end
    end else if (mac_q.size() != 0) begin
      mac_idle++;
    end

    // Releases, in decision order, from the cycle of the packet's last free
    if (rel_fire_prev) rel_held--;
    if (rel_valid !== (rel_held != 0) || rel_held > int'(REL_DEPTH)) begin
      fail($sformatf("release valid %b with %0d charges held", rel_valid, rel_held));
    end
    if (rel_held == int'(REL_DEPTH)) begin
      rel_full_cycles++;
      if (halted_expected) fatal_rel_full = 1;
      if (!mac_tvalid && mac_q.size() != 0 && mac_beat == 0 && pkts[mac_q[0]].beats > 1) begin
        multi_waits++;
      end
    end
    rel_fire = rel_valid && rel_ready;
    rel_fire_prev = rel_fire;
    if (rel_fire) begin
      int id;
      int expect_freed;
      if (rel_q.size() == 0) fail("release without a packet");
      id = rel_q.pop_front();
      if (rel !== pkts[id].charge) fail("release charge");
      expect_freed = (pkts[id].bad_cell >= 0) ? pkts[id].bad_cell + 1 : pkts[id].cells.size();
      if (pkts[id].freed != expect_freed)
        fail($sformatf("release after %0d of %0d frees", pkts[id].freed, expect_freed));
      pkts[id].done_rel = 1;
    end

    // Statistics, one per packet, the cycle after its last beat
    if (stat_valid) begin
      int id;
      if (stat_q.size() == 0) fail("statistics without a packet");
      id = stat_q.pop_front();
      if (!pkts[id].done_mac || pkts[id].last_cycle != cycle - 1) fail("statistics timing");
      if (int'(stat.flow) != pkts[id].flow || int'(stat.len) != pkts[id].len
          || stat.cls !== pkts[id].charge.cls || stat.aborted !== pkts[id].aborted) begin
        fail("statistics fields");
      end
      pkts[id].done_stat = 1;
    end


  endtask

  // Cells of packets that are done return to the pool
  task automatic recycle();
    int ids[$];
    foreach (pkts[id]) begin
      if (pkts[id].done_mac && pkts[id].done_rel && pkts[id].done_stat) ids.push_back(id);
    end
    foreach (ids[idx]) begin
      int id;
      id = ids[idx];
      foreach (pkts[id].cells[cell_idx]) begin
        int cid;
        cid = pkts[id].cells[cell_idx];
        if (pkts[id].bad_cell < 0 || cell_idx <= pkts[id].bad_cell) begin
          if (!cell_freed[cid]) fail($sformatf("cell %0d never freed", cid));
        end else if (cell_freed[cid]) begin
          fail("cell past a bad link freed");
        end
        cell_pkt[cid] = -1;
        cell_pool.push_back(cid);
      end
      pkts.delete(id);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Budget flags and scheduler timing
  // ---------------------------------------------------------------------------
  // Sampled before each edge. A pop event counts in the flags of its own
  // cycle, refunds and sent beats from the next cycle on. With sched_slots
  // the scheduler decides in every second cycle from the flags it sampled in
  // the previous decision cycle, holds the next slot when the near flag and a
  // pop meet, and its pop event arrives two cycles after the decision.
  always @(posedge clk) begin
    if (rst_n) begin
      int charge;
      int credit;
      int expect_unsent;
      bit decide;
      charge        = pop_ev_valid ? beats_of(int'(pop_ev.len)) : 0;
      expect_unsent = unsent_model + charge - credit_prev;
      if (budget_ok !== (expect_unsent < int'(BUDGET_LEAD))) begin
        fail($sformatf("budget ok %0b, model %0d unsent of %0d", budget_ok, expect_unsent,
                       BUDGET_LEAD));
      end
      if (budget_near !== (expect_unsent >= int'(BUDGET_LEAD) - 1)) begin
        fail($sformatf("budget near %0b, model %0d unsent", budget_near, expect_unsent));
      end
      if (sched_slots && expect_unsent > int'(BUDGET_LEAD) - 2 + 2 * beats_of(16383)) begin
        fail($sformatf("%0d beats unsent, more than two pops past the lead", expect_unsent));
      end
      if (budget_ok) budget_high_cycles++;
      else budget_low_cycles++;

      credit = int'(mac_tvalid && mac_tready);
      if (refund_valid) begin
        credit += beats_of(int'(refund.charged_len)) - beats_of(int'(refund.actual_len));
      end
      unsent_model = expect_unsent;
      credit_prev  = credit;

      if (!sched_slots) begin
        sched_allow = budget_ok || budget_off;
      end else begin
        sched_phase = !sched_phase;
        if (sched_phase) begin
          decide = sched_allow && (pend_q.size() > pop_due.size());
          if (decide) pop_due.push_back(cycle + 2);
          if (decide && budget_near && budget_ok) near_holds++;
          sched_allow = budget_ok && !(budget_near && decide);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  initial begin : driver
    egr_valid = 0;
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("FAIL watchdog at cycle %0d", cycle);
        $fatal(1, "tb_egress: watchdog");
      end
      if (!rst_n) begin
        egr_valid = 0;
        egr = '0;
        rd_data_valid = 0;
        link_res_valid = 0;
        pop_ev_valid = 0;
        refund_valid = 0;
        mac_tready = 0;
        rel_ready = 0;
        if (egr_ready) fail("decision port ready in reset");
        if (mac_tvalid) fail("MAC valid in reset");
        model_reset();
      end else begin
        step();
        if (cycle % 64 == 0) recycle();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence tasks
  // ---------------------------------------------------------------------------
  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (pend_q.size() != 0 || deq_q.size() != 0 || refund_plan.size() != 0
           || desc_q.size() != 0 || mac_q.size() != 0 || rel_q.size() != 0 || stat_q.size() != 0
           || egr_valid) begin
      @(posedge clk);
      guard++;
      if (guard > 100000) fail("traffic does not drain");
    end
    cycles(4);
    recycle();
  endtask

  task automatic knobs_default();
    mac_ready_pct = 100;
    rel_ready_pct = 100;
    desc_gap = 0;
    pop_gap = 0;
    sched_slots = 0;
    budget_off = 0;
    empty_pct = 0;
    stale_pct = 0;
    mac_hold = 0;
    deq_delay = DEQ_DELAY;
    rel_low_max = 0;
    rel_high_max = 0;
  endtask

  // Every cycle from the first beat of the third packet from first_id to the
  // last beat of the third from last carries a beat
  task automatic check_back_to_back(input int first_id, input int len, input int count,
                                    input string what);
    longint start;
    longint stop;
    longint beats;
    string  timing;
    timing = (what == "sweep") ? "" : " at slot timing";
    start = first_cycle_of.exists(first_id + 2) ? first_cycle_of[first_id+2] : -1;
    stop  = last_cycle_of.exists(first_id + count - 3) ? last_cycle_of[first_id+count-3] : -1;
    if (start < 0 || stop < 0) fail($sformatf("%s packets missing", what));
    beats = longint'(count - 4) * beats_of(len);
    if (stop - start + 1 != beats) begin
      fail($sformatf("%0d-byte packets%s: %0d beats in %0d cycles", len, timing, beats,
                     stop - start + 1));
    end
    $display("tb_egress: %0d-byte packets%s, %0d beats in %0d cycles", len, timing, beats,
             stop - start + 1);
  endtask

  // Back-to-back packets of one length with the MAC always ready
  task automatic sweep(input int len, input int count, input int gap);
    int first_id;
    knobs_default();
    desc_gap = gap;
    pop_gap  = gap;
    first_id = pkt_next;
    for (int idx = 0; idx < count; idx++) make_pkt(len, -1);
    wait_idle();
    check_back_to_back(first_id, len, count, "sweep");
  endtask

  // Packets of one length decided at the scheduler's slot timing from the
  // budget flags, with the descriptor handed over as late as the dequeue of
  // agt_flowq does it. The lead must cover that path, so the MAC, ready in
  // every cycle, carries a beat in every cycle from the third packet on.
  task automatic lead_sweep(input int len, input int count);
    int first_id;
    knobs_default();
    sched_slots = 1;
    deq_delay   = FLOWQ_DELAY;
    first_id    = pkt_next;
    for (int idx = 0; idx < count; idx++) make_pkt(len, -1);
    wait_idle();
    check_back_to_back(first_id, len, count, "lead sweep");
  endtask

  // A run of count packets, of one beat or of two beats and more
  task automatic make_run(input int count, input bit multi);
    for (int idx = 0; idx < count; idx++) begin
      if (!multi) make_pkt(1 + int'(urange(BEAT_BYTES)), -1);
      else if (urange(8) == 0) make_pkt(BEAT_BYTES + 1 + int'(urange(1518)), -1);
      else make_pkt(BEAT_BYTES + 1 + int'(urange(5 * BEAT_BYTES)), -1);
    end
  endtask

  // With the release port held low the release FIFO takes exactly its depth
  // of packets, and the next one, of several beats, must not start. Bursts
  // of the release port then keep the FIFO full at many packet boundaries.
  task automatic release_holds();
    int     sent_before;
    longint full_before;
    longint full_held;
    longint waits_before;
    longint idle_before;
    longint beats_before;
    string  line;
    knobs_default();
    sent_before   = pkts_sent;
    full_before   = rel_full_cycles;
    waits_before  = multi_waits;
    idle_before   = mac_idle;
    beats_before  = mac_beats;
    rel_ready_pct = 0;
    make_run(6, 0);
    make_run(6, 1);
    make_run(4, 0);
    cycles(400);
    if (pkts_sent - sent_before != int'(REL_DEPTH) || mac_beat != 0 || mac_tvalid) begin
      fail($sformatf("release port held: %0d packets sent, beat %0d of the next on the MAC",
                     pkts_sent - sent_before, mac_beat));
    end
    if (rel_full_cycles - full_before < 300) fail("release FIFO not held full");

    full_held    = rel_full_cycles;
    rel_low_max  = 24;
    rel_high_max = 4;
    for (int run = 0; run < 60; run++) make_run(1 + int'(urange(10)), run % 2 == 1);
    wait_idle();
    line = $sformatf("tb_egress: release holds, %0d packets, %0d beats, ",
                     pkts_sent - sent_before, mac_beats - beats_before);
    line = {line, $sformatf("%0d cycles with the release FIFO full, ",
                            rel_full_cycles - full_before)};
    line = {line, $sformatf("%0d of them before a packet of several beats, ",
                            multi_waits - waits_before)};
    line = {line, $sformatf("%0d idle cycles with packets handed over, %0d inside packets",
                            mac_idle - idle_before, inner_idle)};
    $display("%s", line);
    if (rel_full_cycles - full_held < 500 || multi_waits - waits_before < 100) begin
      fail("release FIFO seldom full in the bursts");
    end
    knobs_default();
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 0;
    fatal = 0;
    cycles(3);
    rst_n = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin : test_seq
    int seed;
    int lengths[6];
    int sent_before;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'hD1B5_4A32_D192_ED03 ^ longint'(seed);
    $display("tb_egress: seed %0d", seed);
    knobs_default();
    pkt_next = 0;
    mac_beats = 0;
    mac_idle = 0;
    inner_idle = 0;
    rel_full_cycles = 0;
    multi_waits = 0;
    pkts_sent = 0;
    frees_seen = 0;
    aborted_pkts = 0;
    pkt_starts = 0;
    aborted_starts = 0;
    budget_low_cycles = 0;
    budget_high_cycles = 0;
    pops = 0;
    empty_pops = 0;
    fatal = 0;
    rst_n = 0;
    cycles(4);
    rst_n = 1;

    // A descriptor in the first cycle after reset
    make_pkt(65, -1);
    wait_idle();

    // Back-to-back sweeps at full rate
    lengths = '{64, 65, 129, 256, 1518, 9216};
    foreach (lengths[idx]) sweep(lengths[idx], (lengths[idx] > 2000) ? 12 : 40, 0);

    // 65-byte packets at one decision every two cycles still fill the wire
    sweep(65, 200, 1);

    // Decisions from the budget flags over the full decision path
    lengths = '{129, 257, 512, 1024, 1518, 9216};
    foreach (lengths[idx]) lead_sweep(lengths[idx], (lengths[idx] > 2000) ? 12 : 60);

    // Release port held low, then in bursts, under runs of one-beat and
    // multi-beat packets with the MAC always ready
    release_holds();

    // Random lengths with MAC and release backpressure
    knobs_default();
    mac_ready_pct = 60;
    rel_ready_pct = 50;
    for (int idx = 0; idx < 300; idx++) begin
      make_pkt(1 + int'(urange(9216)), -1);
      if (idx % 20 == 0) begin
        desc_gap = int'(urange(4));
        mac_ready_pct = 20 + int'(urange(81));
      end
    end
    wait_idle();
    $display("tb_egress: random lengths done");

    // Releases held off long enough to fill the release FIFO
    knobs_default();
    rel_ready_pct = 0;
    for (int idx = 0; idx < 40; idx++) make_pkt(64 + int'(urange(200)), -1);
    cycles(300);
    rel_ready_pct = 100;
    wait_idle();

    // Beat budget around the lead, with empty pops, while packets flow, at
    // the scheduler's slot timing
    knobs_default();
    budget_low_cycles = 0;
    near_holds = 0;
    empty_pct = 15;
    stale_pct = 10;
    sched_slots = 1;
    mac_ready_pct = 70;
    for (int idx = 0; idx < 400; idx++) make_pkt(1 + int'(urange(3000)), -1);
    while (pend_q.size() != 0) @(posedge clk);
    empty_pct = 0;
    stale_pct = 0;
    wait_idle();
    cycles(4);
    if (unsent_model != 0) fail("unsent beats left when all work is done");
    if (budget_low_cycles < 100 || empty_pops == 0 || near_holds == 0) fail("budget never spent");
    $display("tb_egress: budget done, %0d pops, %0d empty, %0d cycles spent, %0d near holds",
             pops, empty_pops, budget_low_cycles, near_holds);

    // Reset with packets in flight
    knobs_default();
    mac_ready_pct = 50;
    for (int idx = 0; idx < 20; idx++) make_pkt(1 + int'(urange(2000)), -1);
    cycles(150);
    do_reset();
    make_pkt(300, -1);
    wait_idle();
    $display("tb_egress: reset in traffic done");

    // Fatal state from another unit: the packet in progress completes and
    // nothing new starts
    knobs_default();
    for (int idx = 0; idx < 6; idx++) make_pkt(9216, -1);
    cycles(200);
    @(negedge clk);
    fatal = 1;
    fatal_cycle = cycle;
    halted_expected = 1;
    cycles(1500);
    if (mac_tvalid) fail("MAC still busy after the fatal state");
    if (mac_q.size() == 0 || mac_beat != 0) fail("fatal state cut a packet or sent everything");
    $display("tb_egress: fatal state done, %0d packets left unsent", mac_q.size());
    do_reset();
    wait_idle();

    // Fatal state while the loaded packet waits for release room: it starts
    // once the release port takes a charge, leaves whole, and is the last
    knobs_default();
    rel_ready_pct = 0;
    sent_before   = pkts_sent;
    make_run(REL_DEPTH + 4, 1);
    cycles(300);
    @(negedge clk);
    fatal = 1;
    fatal_cycle = cycle;
    halted_expected = 1;
    cycles(100);
    rel_ready_pct = 100;
    cycles(400);
    if (pkts_sent - sent_before != int'(REL_DEPTH) + 1 || !fatal_late_start || mac_tvalid
        || mac_beat != 0) begin
      fail($sformatf("fatal state with the release FIFO full: %0d packets sent",
                     pkts_sent - sent_before));
    end
    do_reset();
    wait_idle();

    // Uncorrectable links mid-packet and in the head cell. The scheduler
    // ignores the budget so that the packets behind are handed over.
    for (int round = 0; round < 3; round++) begin
      knobs_default();
      budget_off = 1;
      mac_ready_pct = (round == 2) ? 40 : 100;
      make_pkt(1000, -1);
      make_pkt(1500 + int'(urange(4000)), (round == 0) ? 0 : 1 + int'(urange(4)));
      make_pkt(500, -1);
      make_pkt(500, -1);
      cycles(400);
      // The good packet and the aborted one leave; the packets behind do not
      if (mac_q.size() != 2 || rel_q.size() != 2 || stat_q.size() != 2) begin
        fail("egress did not stop after an uncorrectable link");
      end
      if (aborted_pkts != round + 1) fail("packet with a bad link not aborted");
      do_reset();
      wait_idle();
    end
    $display("tb_egress: uncorrectable links done");

    if (aborted_starts < 3) fail("no packet start checked for an aborted packet");
    if (quick_done !== 1'b1 || quick_errors != 0 || quick_open_errors != 0) begin
      fail("one-cycle reset case");
    end
    if (errors == 0) begin
      $display("tb_egress: %0d packets, %0d beats, %0d frees, %0d starts, %0d of aborted packets",
               pkts_sent, mac_beats, frees_seen, pkt_starts, aborted_starts);
      $display("PASS tb_egress seed %0d", seed);
    end
    $finish;
  end

endmodule
