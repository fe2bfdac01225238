// =============================================================================
// tb_cellbuf.sv : agt_cellbuf unit testbench
// =============================================================================

module tb_cellbuf;
  import agt_pkg::*;

  localparam int unsigned CELLS = 8192;
  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned BANKS = CELL_BEATS;
  localparam int unsigned ADDR_W = $clog2(CELLS);
  localparam int unsigned SEQ_MOD = 1 << WR_SEQ_W;
  localparam longint WATCHDOG = 400000;
  localparam int unsigned CODE_BITS = agt_secded_pkg::code_bits(CELL_W);

  typedef enum int {
    RD_OFF,
    RD_RANDOM,
    RD_STREAM,
    RD_BANK
  } rd_mode_e;

  typedef enum int {
    CS_FREE,
    CS_HELD,
    CS_PKT,
    CS_LOST
  } cell_state_e;

  typedef struct {
    longint            cycle;
    logic [DATA_W-1:0] data;
  } rd_exp_t;

  typedef struct {
    longint cycle;
    int     cid;
    int     next;
    bit     corr;
    bit     uncorr;
    int     synd;
  } link_exp_t;

  typedef struct {
    int cid;
    int beat;
  } beat_ref_t;

  typedef struct {int cells[$];} pkt_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  logic                         clk = 1'b0;
  logic                         rst_n;

  logic                         init_done;
  logic                         alloc_valid;
  logic      [      CELL_W-1:0] alloc_cell;
  logic                         alloc_take;
  logic                         wr_valid;
  cb_wr_t                       wr;
  logic                         wr_ready;
  logic      [    WR_SEQ_W-1:0] wr_done_seq;
  logic                         link_wr_valid;
  cb_link_t                     link_wr;
  logic                         rd_valid;
  cb_rd_t                       rd;
  logic                         rd_data_valid;
  logic      [      DATA_W-1:0] rd_data;
  logic                         link_rd_valid;
  logic      [      CELL_W-1:0] link_rd_cell;
  logic                         link_res_valid;
  logic      [      CELL_W-1:0] link_res_next;
  logic                         link_res_uncorr;
  logic                         free_valid;
  logic      [      CELL_W-1:0] free_cell;
  logic      [NUM_FREE_PKT-1:0] free_pkt_valid;
  free_pkt_t [NUM_FREE_PKT-1:0] free_pkt;
  logic      [NUM_FREE_PKT-1:0] free_pkt_ready;
  logic      [  CELL_CNT_W-1:0] free_count;
  logic                         ecc_corr;
  logic                         ecc_fatal;
  ecc_inject_t                  ecc_inject;
  logic                         inject_done;
  ecc_capt_t                    capt_list;
  ecc_capt_t                    capt_link;
  audit_rpt_t                   audit;

  always #1 clk = ~clk;

  agt_cellbuf #(
      .CELLS     (CELLS),
      .SKID_DEPTH(SKID_DEPTH)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .o_init_done     (init_done),
      .o_alloc_valid   (alloc_valid),
      .o_alloc_cell    (alloc_cell),
      .i_alloc_take    (alloc_take),
      .i_wr_valid      (wr_valid),
      .i_wr            (wr),
      .o_wr_ready      (wr_ready),
      .o_wr_done_seq   (wr_done_seq),
      .i_link_wr_valid (link_wr_valid),
      .i_link_wr       (link_wr),
      .i_rd_valid      (rd_valid),
      .i_rd            (rd),
      .o_rd_valid      (rd_data_valid),
      .o_rd_data       (rd_data),
      .i_link_rd_valid (link_rd_valid),
      .i_link_rd_cell  (link_rd_cell),
      .o_link_rd_valid (link_res_valid),
      .o_link_rd_next  (link_res_next),
      .o_link_rd_uncorr(link_res_uncorr),
      .i_free_valid    (free_valid),
      .i_free_cell     (free_cell),
      .i_free_pkt_valid(free_pkt_valid),
      .i_free_pkt      (free_pkt),
      .o_free_pkt_ready(free_pkt_ready),
      .o_free_count    (free_count),
      .o_ecc_corr      (ecc_corr),
      .o_ecc_fatal     (ecc_fatal),
      .i_ecc_inject    (ecc_inject),
      .o_injected(inject_done),
      .o_ecc_capt_list (capt_list),
      .o_ecc_capt_link (capt_link),
      .o_audit         (audit)
  );

  // ---------------------------------------------------------------------------
  // Random source and failure reporting
  // ---------------------------------------------------------------------------
  longint unsigned rng_state;
  int              errors = 0;
  longint          cycle = 0;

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
    for (int word = 0; word < DATA_W / 32; word++) begin
      value[word*32+:32] = rnd();
    end
    return value;
  endfunction

  task automatic fail(input string msg);
    $display("FAIL cycle %0d: %s", cycle, msg);
    errors++;
    $fatal(1, "tb_cellbuf: check failed");
  endtask

  // ---------------------------------------------------------------------------
  // Knobs set by the test sequence
  // ---------------------------------------------------------------------------
  bit                       alloc_on;
  int                       alloc_cap;
  bit                       alloc_writes;
  int                       wr_pct;
  rd_mode_e                 rd_mode;
  int                       rd_pct;
  int                       rd_bank_sel;
  int                       free_pct;
  int                       free_read_pct;
  int                       pkt_pct;
  int                       pkt_max;
  int                       lwr_pct;
  int                       lrd_pct;
  int                       lrd_force;
  int                       free_force;
  bit                       rd_stream_pending;
  beat_ref_t                rd_stream        [           $];

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Cell data and write ordering
  logic        [DATA_W-1:0] mem_data         [int];
  int                       mem_seq          [int];
  bit                       seq_done         [int];
  int                       bank_q           [       BANKS] [$];
  int                       wr_seq_next;
  int                       skid_peak        [       BANKS];
  int                       done_prev;
  beat_ref_t                wr_q             [           $];
  int                       wr_q_pending     [       CELLS];
  bit                       wr_cur_valid;
  cb_wr_t                   wr_cur;

  // Ownership and free list order
  cell_state_e              cell_state       [       CELLS];
  longint                   last_rd          [       CELLS];
  int                       held             [           $];
  int                       free_q           [           $];
  int                       free_delay_cell  [           $];
  longint                   free_delay_cycle [           $];
  int                       free_model_count;

  // Links
  int                       link_next        [       CELLS];
  bit                       link_valid       [       CELLS];
  bit                       link_single      [       CELLS];
  bit                       link_double      [       CELLS];
  int                       link_synd        [       CELLS];
  cb_link_t                 lwr_q            [           $];
  pkt_t                     pkt_ready_q      [NUM_FREE_PKT] [$];
  bit                       pkt_driving      [NUM_FREE_PKT];
  int                       walk_exp         [           $];

  // Expected results
  rd_exp_t                  rd_exp           [           $];
  link_exp_t                link_exp         [           $];
  int                       corr_expected;
  int                       fatal_expected;
  int                       corr_seen;
  int                       fatal_seen;

  // Injection, capture and audit
  int                       list_writes;
  int                       inject_seen;
  bit                       armed_prev;
  int                       list_corr_slot;
  int                       list_corr_synd;
  int                       list_corr_seen;
  int                       drop_cell;
  int                       drop_slot;
  int                       drop_synd;
  int                       dropped;
  longint                   drop_cycle;
  longint                   init_cycle;

  // Measurements
  int                       stall_cycles;
  int                       wr_count;
  int                       rd_count;
  int                       alloc_gap;
  int                       walk_frees;
  int                       egress_frees;
  int                       pkts_freed;
  bit                       was_init;

  function automatic int key(input int cid, input int beat);
    return cid * BANKS + beat;
  endfunction

  function automatic int bank_of(input int cid, input int beat);
    return (cid + beat) % BANKS;
  endfunction

  function automatic bit readable(input int cid, input int beat);
    int k;
    k = key(cid, beat);
    if (cell_state[cid] != CS_HELD || !mem_seq.exists(k)) return 0;
    return seq_done.exists(mem_seq[k]);
  endfunction

  function automatic int model_oldest();
    int oldest;
    oldest = wr_seq_next;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_q[bank].size() != 0 && bank_q[bank][0] < oldest) oldest = bank_q[bank][0];
    end
    return oldest;
  endfunction

  function automatic bit model_wr_ready();
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_q[bank].size() >= SKID_DEPTH) return 0;
    end
    return 1;
  endfunction

  task automatic model_reset();
    mem_data.delete();
    mem_seq.delete();
    seq_done.delete();
    for (int bank = 0; bank < BANKS; bank++) bank_q[bank].delete();
    wr_seq_next = 0;
    done_prev   = 0;
    wr_q.delete();
    wr_cur_valid = 0;
    held.delete();
    free_q.delete();
    free_delay_cell.delete();
    free_delay_cycle.delete();
    free_model_count = CELLS;
    for (int cid = 0; cid < CELLS; cid++) begin
      cell_state[cid]   = CS_FREE;
      last_rd[cid]      = -100;
      wr_q_pending[cid] = 0;
      link_valid[cid]   = 0;
      link_single[cid]  = 0;
      link_double[cid]  = 0;
      free_q.push_back(cid);
    end
    lwr_q.delete();
    for (int port = 0; port < NUM_FREE_PKT; port++) begin
      pkt_ready_q[port].delete();
      pkt_driving[port] = 0;
    end
    walk_exp.delete();
    rd_exp.delete();
    link_exp.delete();
    corr_expected  = 0;
    fatal_expected = 0;
    corr_seen      = 0;
    fatal_seen     = 0;
    was_init       = 0;
    list_writes    = 0;
    list_corr_slot = -1;
    list_corr_seen = 0;
    drop_cell      = -1;
    dropped        = 0;
    drop_cycle     = -100;
    ecc_inject     = '0;
    armed_prev     = 0;
    init_cycle     = longint'(1) << 40;
  endtask

  task automatic drive_idle();
    alloc_take     = 0;
    wr_valid       = 0;
    wr             = '0;
    link_wr_valid  = 0;
    link_wr        = '0;
    rd_valid       = 0;
    rd             = '0;
    link_rd_valid  = 0;
    link_rd_cell   = '0;
    free_valid     = 0;
    free_cell      = '0;
    free_pkt_valid = '0;
    free_pkt       = '0;
  endtask

  function automatic int held_pick();
    return (held.size() == 0) ? -1 : int'(urange(held.size()));
  endfunction

  task automatic held_remove(input int cid);
    foreach (held[idx]) begin
      if (held[idx] == cid) begin
        held.delete(idx);
        return;
      end
    end
    fail($sformatf("cid %0d not held", cid));
  endtask

  // ---------------------------------------------------------------------------
  // Output checks, one cycle
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    // Read data
    if (rd_exp.size() != 0 && rd_exp[0].cycle == cycle) begin
      if (!rd_data_valid) fail("read data missing");
      else if (rd_data !== rd_exp[0].data) fail("read data mismatch");
      void'(rd_exp.pop_front());
    end else if (rd_data_valid) begin
      fail("unexpected read data");
    end

    // Link reads
    if (link_exp.size() != 0 && link_exp[0].cycle == cycle) begin
      if (!link_res_valid) fail("link result missing");
      if (link_res_uncorr !== link_exp[0].uncorr) fail("link uncorrectable flag wrong");
      if (!link_exp[0].uncorr && 32'(link_res_next) != link_exp[0].next) begin
        fail($sformatf("link next %0d expected %0d", link_res_next, link_exp[0].next));
      end
      if (link_exp[0].corr && !ecc_corr) fail("corrected error not reported");
      if (link_exp[0].uncorr && !ecc_fatal) fail("uncorrectable error not reported");
      if (capt_link.corr !== link_exp[0].corr || capt_link.fatal !== link_exp[0].uncorr)
        fail("link capture kind wrong");
      if ((link_exp[0].corr || link_exp[0].uncorr) && (32'(capt_link.addr) != link_exp[0].cid
          || 32'(capt_link.syndrome) != link_exp[0].synd)) begin
        fail($sformatf("link capture cell %0d syndrome %0d, expected %0d and %0d",
                       capt_link.addr, capt_link.syndrome, link_exp[0].cid, link_exp[0].synd));
      end
      void'(link_exp.pop_front());
    end else if (link_res_valid) begin
      fail("unexpected link result");
    end

    if (ecc_corr) corr_seen++;
    if (ecc_fatal) fatal_seen++;
    if ((capt_link.corr || capt_link.fatal) && !link_res_valid && !dut.u_links.walk_d2_r)
      fail("link capture without a link read");

    // Free-list errors
    if (capt_list.corr) begin
      list_corr_seen++;
      if (32'(capt_list.addr) != list_corr_slot || 32'(capt_list.syndrome) != list_corr_synd) begin
        fail($sformatf("list capture slot %0d syndrome %0d, expected %0d and %0d", capt_list.addr,
                       capt_list.syndrome, list_corr_slot, list_corr_synd));
      end
      list_corr_slot = -1;
    end
    if (capt_list.fatal) begin
      if (drop_cell < 0) fail("unexpected uncorrectable free-list entry");
      if (32'(capt_list.addr) != drop_slot || 32'(capt_list.syndrome) != drop_synd)
        fail("list uncorrectable capture fields");
      foreach (free_q[idx]) begin
        if (free_q[idx] == drop_cell) begin
          free_q.delete(idx);
          break;
        end
      end
      cell_state[drop_cell] = CS_LOST;
      free_model_count--;
      dropped++;
      drop_cycle = cycle;
      drop_cell = -1;
    end

    // Injection handshake: the tb plays the register block and disarms
    if (inject_done) begin
      if (!armed_prev) fail("injection applied while not armed");
      inject_seen++;
      ecc_inject.armed = 0;
    end
    armed_prev = ecc_inject.armed;

    // Audit: no fault, and every cell listed or owned
    if (audit.double_free || audit.double_alloc) fail("audit fault in fault-free traffic");
    if (init_done && cycle > init_cycle + 4 && cycle > drop_cycle + 6
        && 32'(audit.list_cells) + 32'(audit.owned_cells) + dropped != CELLS) begin
      fail($sformatf("audit %0d listed and %0d owned, %0d dropped", audit.list_cells,
                     audit.owned_cells, dropped));
    end

    // Handshake state
    if (!init_done) begin
      if (wr_ready || alloc_valid || free_pkt_ready != '0) fail("port open during sweep");
      return;
    end
    if (!was_init) begin
      was_init = 1;
      init_cycle = cycle;
      if (32'(free_count) != CELLS) fail("free count after sweep");
    end
    if (wr_ready !== model_wr_ready()) begin
      fail($sformatf("write ready %0b, model %0b", wr_ready, model_wr_ready()));
    end
    if (32'(wr_done_seq) != (done_prev % SEQ_MOD)) begin
      fail($sformatf("done seq %0d, model %0d", wr_done_seq, done_prev % SEQ_MOD));
    end
    if (32'(free_count) != free_model_count) begin
      fail($sformatf("free count %0d, model %0d", free_count, free_model_count));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus and model update, one cycle
  // ---------------------------------------------------------------------------
  task automatic step();
    int rd_cell;
    int rd_beat;
    int wr_bank;
    int rd_bank;
    bit wr_fire;
    int seq;
    int free_pick;
    int idx;
    int new_cell;

    drive_idle();
    check_outputs();
    done_prev = model_oldest();
    if (!init_done) return;

    // Allocation; the new cell is not freed in the same cycle
    new_cell = -1;
    if (alloc_on && alloc_valid && held.size() < alloc_cap) begin
      int cid;
      cid = int'(alloc_cell);
      alloc_take = 1;
      if (free_q.size() == 0) fail("allocation from an empty model list");
      else if (cid != free_q[0]) fail($sformatf("allocated %0d, expected %0d", cid, free_q[0]));
      else void'(free_q.pop_front());
      if (cell_state[cid] != CS_FREE) fail($sformatf("cid %0d allocated twice", cid));
      if (cycle <= last_rd[cid] + longint'(CB_RD_LAT))
        fail($sformatf("cid %0d reused before its read", cid));
      cell_state[cid] = CS_HELD;
      link_valid[cid] = 0;
      held.push_back(cid);
      new_cell = cid;
      free_model_count--;
      if (alloc_writes) begin
        for (int beat = 0; beat < BANKS; beat++) begin
          wr_q.push_back('{cid: cid, beat: beat});
          wr_q_pending[cid]++;
        end
      end
    end else if (alloc_on && held.size() < alloc_cap && free_q.size() > 16) begin
      alloc_gap++;
    end

    // Beat write
    if (!wr_cur_valid && wr_q.size() != 0 && urange(100) < wr_pct) begin
      beat_ref_t next;
      next = wr_q.pop_front();
      wr_cur.cell_id = CELL_W'(next.cid);
      wr_cur.beat = BEAT_SEL_W'(next.beat);
      wr_cur.data = rnd_data();
      wr_cur_valid = 1;
      wr_q_pending[next.cid]--;
    end
    wr_valid = wr_cur_valid;
    wr = wr_cur;
    wr_fire = wr_cur_valid && wr_ready;
    if (wr_cur_valid && !wr_ready) stall_cycles++;
    wr_bank = wr_fire ? bank_of(int'(wr_cur.cell_id), int'(wr_cur.beat)) : -1;

    // Beat read
    rd_cell = -1;
    rd_beat = 0;
    case (rd_mode)
      RD_RANDOM: begin
        if (urange(100) < rd_pct) begin
          for (int attempt = 0; attempt < 4 && rd_cell < 0; attempt++) begin
            idx = held_pick();
            if (idx >= 0) begin
              int beat;
              beat = int'(urange(BANKS));
              if (readable(held[idx], beat)) begin
                rd_cell = held[idx];
                rd_beat = beat;
              end
            end
          end
        end
      end
      RD_BANK: begin
        for (int attempt = 0; attempt < 8 && rd_cell < 0; attempt++) begin
          idx = held_pick();
          if (idx >= 0) begin
            int beat;
            beat = (rd_bank_sel - held[idx] % BANKS + BANKS) % BANKS;
            if (readable(held[idx], beat)) begin
              rd_cell = held[idx];
              rd_beat = beat;
            end
          end
        end
      end
      RD_STREAM: begin
        if (rd_stream.size() != 0) begin
          if (!rd_stream_pending && !readable(rd_stream[0].cid, rd_stream[0].beat))
            fail("stream beat not readable");
          rd_cell = rd_stream[0].cid;
          rd_beat = rd_stream[0].beat;
          void'(rd_stream.pop_front());
        end
      end
      default: ;
    endcase
    rd_bank = -1;
    if (rd_cell >= 0) begin
      rd_valid = 1;
      rd.cell_id = CELL_W'(rd_cell);
      rd.beat = BEAT_SEL_W'(rd_beat);
      rd_bank = bank_of(rd_cell, rd_beat);
      rd_exp.push_back('{cycle: cycle + CB_RD_LAT, data: mem_data[key(rd_cell, rd_beat)]});
      last_rd[rd_cell] = cycle;
      rd_count++;
    end

    // Bank model
    if (wr_fire) begin
      seq = wr_seq_next;
      wr_seq_next++;
      mem_data[key(int'(wr_cur.cell_id), int'(wr_cur.beat))] = wr_cur.data;
      mem_seq[key(int'(wr_cur.cell_id), int'(wr_cur.beat))] = seq;
      wr_cur_valid = 0;
      wr_count++;
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank == rd_bank) begin
        if (bank == wr_bank) bank_q[bank].push_back(seq);
      end else if (bank_q[bank].size() != 0) begin
        seq_done[bank_q[bank].pop_front()] = 1;
        if (bank == wr_bank) bank_q[bank].push_back(seq);
      end else if (bank == wr_bank) begin
        seq_done[seq] = 1;
      end
      if (bank_q[bank].size() > skid_peak[bank]) skid_peak[bank] = bank_q[bank].size();
    end

    // Link write: packet links first, then random links of held cells
    if (lwr_q.size() != 0) begin
      link_wr_valid = 1;
      link_wr = lwr_q.pop_front();
    end else if (urange(100) < lwr_pct) begin
      idx = held_pick();
      if (idx >= 0) begin
        link_wr_valid = 1;
        link_wr.cell_id = CELL_W'(held[idx]);
        link_wr.next = CELL_W'(urange(CELLS));
        link_valid[held[idx]] = 1;
      end
    end
    if (link_wr_valid) begin
      link_next[link_wr.cell_id]   = int'(link_wr.next);
      link_single[link_wr.cell_id] = 0;
      link_double[link_wr.cell_id] = 0;
    end

    // Egress link read
    if (lrd_force >= 0) begin
      int cid;
      cid = lrd_force;
      lrd_force = -1;
      link_rd_valid = 1;
      link_rd_cell = CELL_W'(cid);
      link_exp.push_back('{cycle: cycle + CB_LINK_LAT, cid: cid, next: link_next[cid],
                         corr: link_single[cid], uncorr: link_double[cid],
                         synd: link_synd[cid]});
      if (link_single[cid]) corr_expected++;
      if (link_double[cid]) fatal_expected++;
    end else if (urange(100) < lrd_pct) begin
      idx = held_pick();
      if (idx >= 0 && link_valid[held[idx]] && !(link_wr_valid && 32'(link_wr.cell_id) == held[idx]))
      begin
        int cid;
        cid = held[idx];
        link_rd_valid = 1;
        link_rd_cell = CELL_W'(cid);
        link_exp.push_back('{cycle: cycle + CB_LINK_LAT, cid: cid, next: link_next[cid],
                           corr: link_single[cid], uncorr: link_double[cid],
                           synd: link_synd[cid]});
        if (link_single[cid]) corr_expected++;
        if (link_double[cid]) fatal_expected++;
      end
    end

    // Egress free, sometimes of the cid read in this cycle
    free_pick = -1;
    if (free_force >= 0) begin
      free_pick  = free_force;
      free_force = -1;
    end else if (rd_cell >= 0 && wr_q_pending[rd_cell] == 0 && urange(100) < free_read_pct) begin
      free_pick = rd_cell;
    end else if (urange(100) < free_pct) begin
      idx = held_pick();
      if (idx >= 0 && wr_q_pending[held[idx]] == 0 && held[idx] != new_cell
          && !(wr_cur_valid && 32'(wr_cur.cell_id) == held[idx])) begin
        free_pick = held[idx];
      end
    end
    if (free_pick >= 0 && link_wr_valid && 32'(link_wr.cell_id) == free_pick) free_pick = -1;
    if (free_pick >= 0) begin
      free_valid = 1;
      free_cell  = CELL_W'(free_pick);
      held_remove(free_pick);
      cell_state[free_pick] = CS_FREE;
      link_valid[free_pick] = 0;
      free_delay_cell.push_back(free_pick);
      free_delay_cycle.push_back(cycle);
      free_model_count++;
      egress_frees++;
      list_writes++;
    end

    // Delayed egress frees reach the list in the order they were made
    while (free_delay_cycle.size() != 0 && free_delay_cycle[0] + CB_RD_LAT <= cycle) begin
      free_q.push_back(free_delay_cell.pop_front());
      void'(free_delay_cycle.pop_front());
    end

    // Packet build for the walker
    if (lwr_q.size() == 0 && urange(100) < pkt_pct && held.size() > 8) begin
      pkt_t pkt;
      int   port;
      int   cells;
      cells = 1 + int'(urange(pkt_max));
      for (int cell_idx = 0; cell_idx < cells && held.size() > 4; cell_idx++) begin
        idx = held_pick();
        if (wr_q_pending[held[idx]] == 0 && held[idx] != new_cell
            && !(wr_cur_valid && 32'(wr_cur.cell_id) == held[idx])
            && !(free_pick == held[idx]) && !(link_wr_valid && 32'(link_wr.cell_id) == held[idx]))
        begin
          pkt.cells.push_back(held[idx]);
          cell_state[held[idx]] = CS_PKT;
          held.delete(idx);
        end
      end
      for (int cell_idx = 0; cell_idx + 1 < pkt.cells.size(); cell_idx++) begin
        cb_link_t link;
        link.cell_id = CELL_W'(pkt.cells[cell_idx]);
        link.next = CELL_W'(pkt.cells[cell_idx+1]);
        lwr_q.push_back(link);
      end
      if (pkt.cells.size() != 0) begin
        port = int'(urange(NUM_FREE_PKT));
        pkt_ready_q[port].push_back(pkt);
      end
    end

    // Packet free requests; a request may go out with its last link write
    for (int port = 0; port < NUM_FREE_PKT; port++) begin
      if (pkt_ready_q[port].size() != 0 && (pkt_driving[port] || lwr_q.size() == 0)) begin
        free_pkt_valid[port] = 1;
        pkt_driving[port] = 1;
        free_pkt[port].head = CELL_W'(pkt_ready_q[port][0].cells[0]);
        free_pkt[port].cells = PKT_CELLS_W'(pkt_ready_q[port][0].cells.size());
        if (free_pkt_ready[port]) begin
          foreach (pkt_ready_q[port][0].cells[cell_idx]) begin
            walk_exp.push_back(pkt_ready_q[port][0].cells[cell_idx]);
          end
          void'(pkt_ready_q[port].pop_front());
          pkt_driving[port] = 0;
          pkts_freed++;
        end
      end
    end
  endtask

  // Walker frees are seen inside the design, at the list write
  always @(posedge clk) begin
    if (rst_n && dut.u_walker.o_free_valid && dut.u_walker.i_free_ready) begin
      int cid;
      cid = int'(dut.u_walker.o_free_cell);
      if (walk_exp.size() == 0) fail($sformatf("walker freed %0d unexpectedly", cid));
      else if (walk_exp[0] != cid)
        fail($sformatf("walker freed %0d, expected %0d", cid, walk_exp[0]));
      else void'(walk_exp.pop_front());
      cell_state[cid] = CS_FREE;
      free_q.push_back(cid);
      free_model_count++;
      walk_frees++;
      list_writes++;
    end
  end

  // Bank port collisions and write numbering wrap, sampled before the edge
  int mon_collide;
  int mon_pending_read [BANKS];
  int mon_wrap_pending;

  // Two skid FIFO heads pending, one from before the write number wrap and
  // one from after it
  function automatic bit wrap_sides();
    bit old_side;
    bit new_side;
    old_side = 0;
    new_side = 0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (dut.u_data.skid_valid[bank]) begin
        if (32'(dut.u_data.skid_seq[bank]) >= SEQ_MOD - 64) old_side = 1;
        if (32'(dut.u_data.skid_seq[bank]) < 64) new_side = 1;
      end
    end
    return old_side && new_side;
  endfunction

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      if (wr_valid && wr_ready && rd_valid && rd.cell_id == wr.cell_id && rd.beat == wr.beat)
        mon_collide++;
      if (wrap_sides()) mon_wrap_pending++;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_mon
    always @(posedge clk) begin
      if (rst_n && dut.u_data.bank_rd[bank] && dut.u_data.skid_valid[bank]
          && dut.u_data.g_bank[bank].u_bank.skid_head.addr == ADDR_W'(rd.cell_id)) begin
        mon_pending_read[bank]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  initial begin : driver
    drive_idle();
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("FAIL watchdog at cycle %0d", cycle);
        $fatal(1, "tb_cellbuf: watchdog");
      end
      if (!rst_n) begin
        drive_idle();
        model_reset();
      end else begin
        step();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence tasks
  // ---------------------------------------------------------------------------
  task automatic knobs_off();
    alloc_on      = 0;
    alloc_cap     = 0;
    alloc_writes  = 0;
    wr_pct        = 100;
    rd_mode       = RD_OFF;
    rd_pct        = 0;
    rd_bank_sel   = 0;
    free_pct      = 0;
    free_read_pct = 0;
    pkt_pct       = 0;
    pkt_max       = 4;
    lwr_pct       = 0;
    lrd_pct       = 0;
    lrd_force     = -1;
    free_force    = -1;
    rd_stream_pending = 0;
  endtask

  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_quiet();
    int guard;
    guard = 0;
    while (wr_q.size() != 0 || wr_cur_valid || lwr_q.size() != 0 || walk_exp.size() != 0
           || pkt_ready_q[0].size() != 0 || pkt_ready_q[1].size() != 0
           || rd_exp.size() != 0 || link_exp.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) fail("traffic does not drain");
    end
    cycles(8);
    if (!alloc_on && free_pct == 0 && free_read_pct == 0) check_owned();
  endtask

  // Owned cells of the audit against the model, in a quiet cycle
  task automatic check_owned();
    int owned;
    owned = 0;
    for (int cid = 0; cid < CELLS; cid++) begin
      if (cell_state[cid] == CS_HELD || cell_state[cid] == CS_PKT) owned++;
    end
    if (32'(audit.owned_cells) != owned || 32'(audit.list_cells) != free_q.size()) begin
      fail($sformatf("audit owned %0d listed %0d, model %0d and %0d", audit.owned_cells,
                     audit.list_cells, owned, free_q.size()));
    end
  endtask

  // Reset for length rising edges. The reset changes by nonblocking
  // assignment, so that the flops and the sampled values of the assertions
  // see the same reset edges, and is released at a falling edge, after the
  // driver has seen it.
  task automatic do_reset(input int length);
    @(posedge clk);
    rst_n <= 0;
    cycles(length);
    @(negedge clk);
    rst_n <= 1;
  endtask

  task automatic wait_init();
    int guard;
    guard = 0;
    while (!init_done) begin
      @(posedge clk);
      guard++;
      if (guard > CELLS + 16) fail("initialization sweep too long");
    end
  endtask

  // Collect held cells whose ids are congruent to a phase
  task automatic phase_cells(input int phase, input int count, ref int cells[$]);
    cells.delete();
    foreach (held[idx]) begin
      if (held[idx] % BANKS == phase && cells.size() < count) cells.push_back(held[idx]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin : test_seq
    int seed;
    int cells_r[$];
    int cells_w[$];
    int stalls_before;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    $display("tb_cellbuf: seed %0d", seed);
    knobs_off();
    stall_cycles = 0;
    wr_count = 0;
    rd_count = 0;
    alloc_gap = 0;
    walk_frees = 0;
    egress_frees = 0;
    pkts_freed = 0;

    // One reset edge from the random power-up state
    rst_n = 0;
    cycles(1);
    @(negedge clk);
    rst_n <= 1;
    wait_init();

    // Mixed traffic, then a one-cycle reset in the middle of it
    alloc_on = 1;
    alloc_cap = 200;
    alloc_writes = 1;
    wr_pct = 80;
    rd_mode = RD_RANDOM;
    rd_pct = 70;
    free_pct = 20;
    pkt_pct = 5;
    lwr_pct = 20;
    lrd_pct = 30;
    cycles(600);
    do_reset(1);
    knobs_off();
    wait_init();

    // Access in the first cycle after the sweep
    alloc_on = 1;
    alloc_cap = 600;
    alloc_writes = 1;
    wr_pct = 100;
    rd_mode = RD_RANDOM;
    rd_pct = 50;
    cycles(2000);
    alloc_on = 0;
    wait_quiet();
    $display("tb_cellbuf: fill done, %0d cells held", held.size());

    // Bank phases: streams of reads of cells in phase r against writes to
    // cells in phase w, one of each per cycle
    rd_mode = RD_OFF;
    for (int phase_r = 0; phase_r < BANKS; phase_r++) begin
      for (int phase_w = 0; phase_w < BANKS; phase_w++) begin
        phase_cells(phase_r, 24, cells_r);
        phase_cells(phase_w, 48, cells_w);
        // Disjoint cells for reading and writing
        if (phase_r == phase_w) begin
          cells_r = cells_w[0:23];
          cells_w = cells_w[24:47];
        end
        rd_stream.delete();
        foreach (cells_r[idx]) begin
          for (int beat = 0; beat < BANKS; beat++)
          rd_stream.push_back('{cid: cells_r[idx], beat: beat});
        end
        wr_pct = 100;
        foreach (cells_w[idx]) begin
          for (int beat = 0; beat < BANKS; beat++) begin
            if (idx < 24) begin
              wr_q.push_back('{cid: cells_w[idx], beat: beat});
              wr_q_pending[cells_w[idx]]++;
            end
          end
        end
        stalls_before = stall_cycles;
        @(posedge clk);
        rd_mode = RD_STREAM;
        while (rd_stream.size() != 0) @(posedge clk);
        rd_mode = RD_OFF;
        if (stall_cycles != stalls_before) begin
          fail($sformatf("write stalled against read phase %0d, write phase %0d", phase_r, phase_w
               ));
        end
        wait_quiet();
      end
    end
    $display("tb_cellbuf: bank phases done");

    // Skid FIFO full on each bank. Reads hold the bank while its writes queue
    // in the skid, writes to the opposite bank complete around them, and some
    // beats are written twice while the first write still waits.
    for (int bank = 0; bank < BANKS; bank++) begin
      int skid_beat;
      int side_beat;
      skid_beat = (bank + BANKS - 1) % BANKS;
      side_beat = (bank + 1) % BANKS;
      stalls_before = stall_cycles;
      skid_peak[bank] = 0;
      rd_mode = RD_BANK;
      rd_bank_sel = bank;
      phase_cells(1, 200, cells_w);
      rd_stream.delete();
      foreach (cells_w[idx]) begin
        wr_q.push_back('{cid: cells_w[idx], beat: skid_beat});
        wr_q_pending[cells_w[idx]]++;
        if (idx % 2 == 0) begin
          wr_q.push_back('{cid: cells_w[idx], beat: side_beat});
          wr_q_pending[cells_w[idx]]++;
          rd_stream.push_back('{cid: cells_w[idx], beat: side_beat});
        end
        if (idx % 3 == 0) begin
          wr_q.push_back('{cid: cells_w[idx], beat: skid_beat});
          wr_q_pending[cells_w[idx]]++;
        end
        rd_stream.push_back('{cid: cells_w[idx], beat: skid_beat});
      end
      cycles(60);
      if (stall_cycles - stalls_before < 40) fail($sformatf("bank %0d skid FIFO never filled", bank));
      if (skid_peak[bank] != SKID_DEPTH) begin
        fail($sformatf("bank %0d skid peak %0d, depth %0d", bank, skid_peak[bank], SKID_DEPTH));
      end
      rd_mode = RD_RANDOM;
      rd_pct  = 30;
      wait_quiet();

      // Every beat written in the phase reads back its last value
      rd_mode = RD_STREAM;
      while (rd_stream.size() != 0) @(posedge clk);
      rd_mode = RD_OFF;
      wait_quiet();
      $display("tb_cellbuf: bank %0d skid full, %0d stall cycles", bank,
               stall_cycles - stalls_before);
    end

    // Free list at one allocation and one free per cycle
    rd_mode = RD_RANDOM;
    rd_pct = 40;
    alloc_on = 1;
    alloc_cap = 700;
    alloc_writes = 0;
    free_pct = 100;
    alloc_gap = 0;
    cycles(1500);
    if (alloc_gap != 0) fail($sformatf("allocation idle for %0d cycles", alloc_gap));
    free_pct  = 0;
    alloc_cap = 2000;
    cycles(600);
    if (alloc_gap != 0) fail("prefetch did not keep up with a run of allocations");
    alloc_on = 0;
    alloc_writes = 1;
    wait_quiet();
    $display("tb_cellbuf: free list rate done");

    // Walker packets interleaved with egress frees, link reads and beats
    alloc_on = 1;
    alloc_cap = 1500;
    alloc_writes = 1;
    wr_pct = 90;
    rd_mode = RD_RANDOM;
    rd_pct = 60;
    free_pct = 15;
    free_read_pct = 20;
    pkt_pct = 8;
    pkt_max = 12;
    lwr_pct = 25;
    lrd_pct = 60;
    cycles(8000);
    pkt_max = 40;
    cycles(3000);
    alloc_on = 0;
    pkt_pct  = 0;
    wait_quiet();
    $display("tb_cellbuf: walker mix done, %0d packets, %0d walker frees", pkts_freed, walk_frees);

    // Nearly empty free list: freed cells come straight back
    knobs_off();
    alloc_on = 1;
    alloc_cap = CELLS - 6;
    alloc_writes = 0;
    wait_quiet();
    while (held.size() < CELLS - 6) @(posedge clk);
    alloc_cap = CELLS;
    rd_mode = RD_RANDOM;
    rd_pct = 90;
    free_read_pct = 60;
    free_pct = 30;
    alloc_writes = 1;
    pkt_pct = 10;
    pkt_max = 6;
    lwr_pct = 60;
    lrd_pct = 90;
    cycles(3000);
    pkt_pct = 0;
    free_read_pct = 0;
    free_pct = 0;
    alloc_on = 0;
    wait_quiet();
    $display("tb_cellbuf: near-empty list done");

    // SECDED on the link memory
    knobs_off();
    ecc_phase();
    $display("tb_cellbuf: secded done");

    // Flips through the injection port
    inject_phase();
    $display("tb_cellbuf: injection done, %0d applied", inject_seen);

    // Return every cid and take them all again
    drain_all();

    // An uncorrectable free-list entry loses its cell
    drop_phase();
    $display("tb_cellbuf: dropped entry done");

    // The reset below clears the SECDED tallies, so they are checked here
    if (corr_seen != corr_expected || fatal_seen != fatal_expected) begin
      fail($sformatf("corr %0d/%0d fatal %0d/%0d before the last reset", corr_seen, corr_expected,
                     fatal_seen, fatal_expected));
    end

    // Requests that meet, write numbering wrap and long walker packets
    sweep_reset_phase();
    collide_phase();
    link_collide_phase();
    seq_wrap_phase();
    walker_long_phase();
    walker_order_phase();
    if (errors == 0 && corr_seen == corr_expected && fatal_seen == fatal_expected) begin
      $display("tb_cellbuf: %0d writes, %0d reads, %0d egress frees, %0d walker frees", wr_count,
               rd_count, egress_frees, walk_frees);
      $display("PASS tb_cellbuf seed %0d", seed);
    end else begin
      $display("FAIL tb_cellbuf: corr %0d/%0d fatal %0d/%0d", corr_seen, corr_expected, fatal_seen,
               fatal_expected);
      $fatal(1, "tb_cellbuf: SECDED report count");
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Reset in the sweep
  // ---------------------------------------------------------------------------
  // A reset part way through the sweep restarts it, and the sweep then takes
  // its full length again. Cells are then allocated and written for the
  // phases that follow.
  task automatic sweep_reset_phase();
    int length;

    knobs_off();
    do_reset(3);
    length = 0;
    while (!init_done && length < CELLS / 2) begin
      @(posedge clk);
      length++;
    end
    if (init_done) fail("sweep done before the mid-sweep reset");
    do_reset(1);
    length = 0;
    while (!init_done) begin
      @(posedge clk);
      length++;
      if (length > CELLS + 16) fail("sweep after a mid-sweep reset too long");
    end
    if (length < CELLS) fail($sformatf("sweep after a mid-sweep reset took %0d cycles", length));
    $display("tb_cellbuf: sweep after a mid-sweep reset, init done %0d cycles after release",
             length);

    alloc_on = 1;
    alloc_cap = 600;
    alloc_writes = 1;
    wr_pct = 100;
    rd_mode = RD_RANDOM;
    rd_pct = 30;
    while (held.size() < 600) @(posedge clk);
    alloc_on = 0;
    rd_mode  = RD_OFF;
    wait_quiet();
  endtask

  // ---------------------------------------------------------------------------
  // Beat read meets a write of the same beat
  // ---------------------------------------------------------------------------
  // Cycle t reads beat (c, b) while a new write of it is accepted, so the
  // write waits in the skid FIFO. Cycle t+1 reads the beat again with the
  // write still pending. Both return the old data. The write reaches the bank
  // in t+2, and a read in t+3 returns the new data.
  task automatic collide_phase();
    int                cid;
    int                beat;
    int                bank;
    int                rounds;
    int                collide_before;
    int                pending_before;
    logic [DATA_W-1:0] old_data;

    knobs_off();
    wait_quiet();
    rounds = 0;
    foreach (held[idx]) begin
      if (rounds < 16 && readable(held[idx], rounds % BANKS)) begin
        cid = held[idx];
        beat = rounds % BANKS;
        bank = bank_of(cid, beat);
        old_data = mem_data[key(cid, beat)];
        collide_before = mon_collide;
        pending_before = mon_pending_read[bank];
        @(posedge clk);
        wr_q.push_back('{cid: cid, beat: beat});
        wr_q_pending[cid]++;
        rd_stream.push_back('{cid: cid, beat: beat});
        rd_stream.push_back('{cid: cid, beat: beat});
        rd_stream_pending = 1;
        rd_mode = RD_STREAM;
        @(posedge clk);
        if (rd_exp[$].data !== old_data) fail("model expects new data at the collision");
        @(posedge clk);
        rd_exp[$].data = old_data;
        rd_mode = RD_OFF;
        rd_stream_pending = 0;
        cycles(2);
        rd_stream.push_back('{cid: cid, beat: beat});
        rd_mode = RD_STREAM;
        while (rd_stream.size() != 0) @(posedge clk);
        rd_mode = RD_OFF;
        wait_quiet();
        if (mon_collide != collide_before + 1) fail("read and write of one beat not in one cycle");
        if (mon_pending_read[bank] != pending_before + 1)
          fail("second read did not meet the write pending in the skid FIFO");
        rounds++;
      end
    end
    if (rounds < 16) fail($sformatf("only %0d beat collisions made", rounds));
    $display("tb_cellbuf: %0d beat read and write collisions done", rounds);
  endtask

  // ---------------------------------------------------------------------------
  // Link read meets a link write of the same cell
  // ---------------------------------------------------------------------------
  // The read returns the old link, and a read in the next cycle the new one.
  task automatic link_collide_phase();
    int pick;
    int cid;
    int old_next;
    int new_next;

    knobs_off();
    wait_quiet();
    for (int round = 0; round < 16; round++) begin
      pick = int'(urange(held.size()));
      cid = held[pick];
      if (!link_valid[cid]) begin
        lwr_q.push_back('{cell_id: CELL_W'(cid), next: CELL_W'(urange(CELLS))});
        link_valid[cid] = 1;
        wait_quiet();
      end
      old_next = link_next[cid];
      new_next = (old_next + 1 + int'(urange(CELLS - 1))) % CELLS;
      @(posedge clk);
      lwr_q.push_back('{cell_id: CELL_W'(cid), next: CELL_W'(new_next)});
      lrd_force = cid;
      @(posedge clk);
      if (!link_wr_valid || !link_rd_valid || 32'(link_wr.cell_id) != cid
          || 32'(link_rd_cell) != cid) begin
        fail("link read and write of one cell not in one cycle");
      end
      link_exp[$].next = old_next;
      lrd_force = cid;
      wait_quiet();
    end
    $display("tb_cellbuf: link read and write collisions done");
  endtask

  // ---------------------------------------------------------------------------
  // Write numbering across its wrap
  // ---------------------------------------------------------------------------
  // Random writes against reads bring the write number close to 2^WR_SEQ_W.
  // Two writes to bank 0 then wait in its skid FIFO while bank 0 is read in
  // every cycle and writes to banks 2 and 3 carry the number across the wrap.
  // After the wrap, bank 1 is read in the cycle of each write to it, so that
  // write waits one cycle beside a bank 0 write from before the wrap. Random
  // traffic then runs on past it. o_wr_done_seq and the read data are checked
  // in every cycle by check_outputs.
  task automatic push_cell_writes(input bit [BANKS-1:0] allow);
    int pick;
    int cid;
    pick = int'(urange(held.size()));
    cid  = held[pick];
    for (int beat = 0; beat < BANKS; beat++) begin
      if (allow[bank_of(cid, beat)]) begin
        wr_q.push_back('{cid: cid, beat: beat});
        wr_q_pending[cid]++;
      end
    end
  endtask

  task automatic seq_wrap_phase();
    int wrap_before;
    int cid;
    int next_bank;

    knobs_off();
    wait_quiet();
    wrap_before = mon_wrap_pending;
    wr_pct = 100;
    rd_mode = RD_RANDOM;
    rd_pct = 70;
    while (wr_seq_next + wr_q.size() < SEQ_MOD - 24) begin
      if (wr_q.size() < 32) push_cell_writes('1);
      @(posedge clk);
    end
    while (wr_q.size() != 0 || wr_cur_valid) @(posedge clk);

    rd_mode = RD_BANK;
    rd_bank_sel = 0;
    @(posedge clk);
    for (int count = 0; count < 2; count++) begin
      cid = held[count];
      wr_q.push_back('{cid: cid, beat: (BANKS - cid % BANKS) % BANKS});
      wr_q_pending[cid]++;
    end
    while (wr_seq_next < SEQ_MOD + 24) begin
      if (wr_q.size() < 2) push_cell_writes((wr_seq_next < SEQ_MOD) ? 4'b1100 : 4'b1110);
      if (wr_cur_valid) next_bank = bank_of(int'(wr_cur.cell_id), int'(wr_cur.beat));
      else next_bank = (wr_q.size() != 0) ? bank_of(wr_q[0].cid, wr_q[0].beat) : -1;
      rd_bank_sel = (next_bank == 1) ? 1 : 0;
      @(posedge clk);
    end
    rd_mode = RD_RANDOM;
    while (wr_seq_next < SEQ_MOD + 4096) begin
      if (wr_q.size() < 32) push_cell_writes('1);
      @(posedge clk);
    end
    rd_mode = RD_OFF;
    wait_quiet();
    if (mon_wrap_pending == wrap_before) fail("no skid FIFO heads pending on both sides of the wrap");
    $display("tb_cellbuf: write numbering wrap done, %0d cycles with heads on both sides of it",
             mon_wrap_pending - wrap_before);
  endtask

  // ---------------------------------------------------------------------------
  // Walker packets of 64 and 127 cells on both ports at once
  // ---------------------------------------------------------------------------
  // 64 cells hold the largest packet of LEN_W bytes, and 127 is the largest
  // count of the request. Both requests are raised in one cycle.
  task automatic walker_long_phase();
    pkt_t pkt[NUM_FREE_PKT];
    int   sizes[NUM_FREE_PKT];

    knobs_off();
    wait_quiet();
    sizes[0] = 64;
    sizes[1] = (1 << PKT_CELLS_W) - 1;
    if (held.size() < sizes[0] + sizes[1] + 8) fail("too few held cells for the long packets");
    @(negedge clk);
    for (int port = 0; port < NUM_FREE_PKT; port++) begin
      pkt[port].cells.delete();
      for (int cell_idx = 0; cell_idx < sizes[port]; cell_idx++) begin
        pkt[port].cells.push_back(held[0]);
        cell_state[held[0]] = CS_PKT;
        held.delete(0);
      end
      for (int cell_idx = 0; cell_idx + 1 < sizes[port]; cell_idx++) begin
        lwr_q.push_back('{cell_id: CELL_W'(pkt[port].cells[cell_idx]),
                        next: CELL_W'(pkt[port].cells[cell_idx+1])});
      end
    end
    @(posedge clk);
    while (lwr_q.size() != 0) @(posedge clk);
    @(negedge clk);
    for (int port = 0; port < NUM_FREE_PKT; port++) pkt_ready_q[port].push_back(pkt[port]);
    @(posedge clk);
    wait_quiet();
    check_owned();
    $display("tb_cellbuf: walker packets of %0d and %0d cells done", sizes[0], sizes[1]);
  endtask

  // ---------------------------------------------------------------------------
  // Walker link read before its free
  // ---------------------------------------------------------------------------
  // With every cell held and the free list empty, a freed cell comes straight
  // back from the list three cycles after its free, and the test then writes
  // a new link for it. Egress link reads hold the walker off its first link
  // read for 16 cycles. The walker must read the old link of the head cell,
  // so it frees the head and then the cell the old link names.
  task automatic walker_order_phase();
    int   decoy;
    int   head;
    int   tail;
    int   relinked;
    pkt_t pkt;

    knobs_off();
    wait_quiet();
    alloc_on = 1;
    alloc_cap = CELLS;
    while (free_q.size() != 0 || free_delay_cell.size() != 0) @(posedge clk);
    cycles(8);
    if (held.size() != CELLS || alloc_valid) fail("free list not empty for the walker order case");

    decoy = held[0];
    head  = held[1];
    tail  = held[2];
    @(negedge clk);
    for (int count = 0; count < 3; count++) held.delete(0);
    held.push_back(decoy);
    lwr_q.push_back('{cell_id: CELL_W'(decoy), next: CELL_W'(decoy)});
    link_valid[decoy] = 1;
    lwr_q.push_back('{cell_id: CELL_W'(head), next: CELL_W'(tail)});
    pkt.cells.delete();
    pkt.cells.push_back(head);
    pkt.cells.push_back(tail);
    cell_state[head] = CS_PKT;
    cell_state[tail] = CS_PKT;
    @(posedge clk);
    while (lwr_q.size() != 0) @(posedge clk);

    @(negedge clk);
    pkt_ready_q[0].push_back(pkt);
    relinked = -1;
    for (int count = 0; count < 64 && (count < 16 || walk_exp.size() != 0
                                       || pkt_ready_q[0].size() != 0); count++) begin
      @(posedge clk);
      if (count < 16) lrd_force = decoy;
      if (relinked < 0 && cell_state[head] == CS_HELD) begin
        lwr_q.push_back('{cell_id: CELL_W'(head), next: CELL_W'(decoy)});
        link_valid[head] = 1;
        relinked = count;
      end
    end
    if (walk_exp.size() != 0 || pkt_ready_q[0].size() != 0) fail("walker order case did not end");
    if (relinked < 0) fail("freed head cell not reallocated and relinked");
    alloc_on = 0;
    wait_quiet();
    $display("tb_cellbuf: walker order done, head relinked %0d cycles after the request", relinked);
  endtask

  // ---------------------------------------------------------------------------
  // SECDED injection through the memory models
  // ---------------------------------------------------------------------------
  task automatic flip_link(input int cid, input int bits);
    int first;
    int second;
    first = int'(urange(CODE_BITS));
    second = (first + 1 + int'(urange(CODE_BITS - 1))) % CODE_BITS;
    dut.u_links.u_link_ram.g_model.mem_r[ADDR_W'(cid)][first] = ~dut.u_links.u_link_ram.g_model.mem_r[ADDR_W'(cid)][first];
    if (bits == 2) begin
      dut.u_links.u_link_ram.g_model.mem_r[ADDR_W'(cid)][second] =
          ~dut.u_links.u_link_ram.g_model.mem_r[ADDR_W'(cid)][second];
    end
    link_synd[cid] = (bits == 2) ? (first ^ second) : first;
  endtask

  task automatic ecc_phase();
    int   cid;
    pkt_t pkt;
    int   slot;

    // A few held cells with fresh links
    free_pct = 100;
    while (held.size() > 100) @(posedge clk);
    free_pct = 0;
    wait_quiet();
    alloc_on = 1;
    alloc_cap = 164;
    alloc_writes = 0;
    lwr_pct = 100;
    wait_quiet();
    cycles(200);
    alloc_on = 0;
    lwr_pct  = 0;
    wait_quiet();

    // Single-bit and double-bit errors read through the egress port
    for (int round = 0; round < 16; round++) begin
      @(negedge clk);
      cid = -1;
      foreach (held[idx]) if (link_valid[held[idx]] && cid < 0 && urange(4) == 0) cid = held[idx];
      if (cid < 0) continue;
      flip_link(cid, (round % 2 == 0) ? 1 : 2);
      if (round % 2 == 0) link_single[cid] = 1;
      else link_double[cid] = 1;
      @(posedge clk);
      lrd_force = cid;
      cycles(8);
      wait_quiet();
      link_single[cid] = 0;
      link_double[cid] = 0;
      lwr_q.push_back('{cell_id: CELL_W'(cid), next: CELL_W'(link_next[cid])});
      wait_quiet();
    end
    if (corr_expected == 0 || fatal_expected == 0) fail("no SECDED case exercised");

    // Single-bit error in a free list entry waiting to be allocated
    @(negedge clk);
    if (dut.u_freelist.list_count_r < 200) fail("free list too short for the injection");
    slot = (int'(dut.u_freelist.rd_ptr_r) + 40) % CELLS;
    dut.u_freelist.u_list_ram.g_model.mem_r[ADDR_W'(slot)][3] = ~dut.u_freelist.u_list_ram.g_model.mem_r[ADDR_W'(slot)][3];
    corr_expected++;
    list_corr_slot = slot;
    list_corr_synd = 3;
    @(posedge clk);
    alloc_on  = 1;
    alloc_cap = held.size() + 100;
    cycles(120);
    alloc_on = 0;
    wait_quiet();

    // Walker meets an uncorrectable link: it frees up to that cid and stops
    @(negedge clk);
    pkt.cells.delete();
    for (int cell_idx = 0; cell_idx < 5; cell_idx++) begin
      pkt.cells.push_back(held[0]);
      cell_state[held[0]] = CS_PKT;
      held.delete(0);
    end
    for (int cell_idx = 0; cell_idx < 4; cell_idx++) begin
      lwr_q.push_back('{cell_id: CELL_W'(pkt.cells[cell_idx]),
                      next: CELL_W'(pkt.cells[cell_idx+1])});
    end
    @(posedge clk);
    while (lwr_q.size() != 0) @(posedge clk);
    cycles(2);
    @(negedge clk);
    flip_link(pkt.cells[1], 2);
    fatal_expected++;
    @(posedge clk);
    pkt_ready_q[1].push_back(pkt);
    while (pkt_ready_q[1].size() != 0) @(posedge clk);
    // Only the first two cells come back from the walker
    repeat (3) void'(walk_exp.pop_back());
    cycles(40);
    for (int cell_idx = 2; cell_idx < 5; cell_idx++) begin
      cell_state[pkt.cells[cell_idx]] = CS_HELD;
      held.push_back(pkt.cells[cell_idx]);
    end
    wait_quiet();
  endtask

  // ---------------------------------------------------------------------------
  // Injection port
  // ---------------------------------------------------------------------------
  function automatic logic [ECC_CODE_MAX_W-1:0] flips(input int first, input int second);
    logic [ECC_CODE_MAX_W-1:0] mask;
    mask = ECC_CODE_MAX_W'(1) << first;
    if (second >= 0) mask |= ECC_CODE_MAX_W'(1) << second;
    return mask;
  endfunction

  task automatic arm(input ecc_mem_e mem, input int first, input int second);
    ecc_inject.armed = 1;
    ecc_inject.mem   = mem;
    ecc_inject.flip  = flips(first, second);
  endtask

  task automatic inject_phase();
    int cid;
    int first;
    int second;
    int seen_before;
    int slot;

    // A write of another memory leaves the injection armed
    wait_quiet();
    @(posedge clk);
    arm(MEM_FREE_LIST, 1, -1);
    lwr_q.push_back('{cell_id: CELL_W'(held[0]), next: CELL_W'(held[1])});
    link_valid[held[0]] = 1;
    cycles(6);
    if (!ecc_inject.armed || inject_seen != 0) fail("free-list injection taken by a link write");
    ecc_inject.armed = 0;
    wait_quiet();

    // Link words: single and double flips, read back through the egress port
    for (int round = 0; round < 12; round++) begin
      seen_before = inject_seen;
      first = int'(urange(held.size()));
      cid = held[first];
      first = int'(urange(CODE_BITS));
      second = (round % 2 == 0) ? -1 : (first + 1 + int'(urange(CODE_BITS - 1))) % CODE_BITS;
      @(posedge clk);
      arm(MEM_CELL_LINK, first, second);
      lwr_q.push_back('{cell_id: CELL_W'(cid), next: CELL_W'(urange(CELLS))});
      link_valid[cid] = 1;
      // The next link write is clean
      lwr_q.push_back('{cell_id: CELL_W'(held[0] == cid ? held[1] : held[0]), next: '0});
      wait_quiet();
      if (inject_seen != seen_before + 1) fail("link injection not applied exactly once");
      if (second < 0) link_single[cid] = 1;
      else link_double[cid] = 1;
      link_synd[cid] = (second < 0) ? first : (first ^ second);
      @(posedge clk);
      lrd_force = cid;
      wait_quiet();
      link_single[cid] = 0;
      link_double[cid] = 0;
      lwr_q.push_back('{cell_id: CELL_W'(cid), next: CELL_W'(link_next[cid])});
      wait_quiet();
      // The clean write of the next cell reads back without error
      @(posedge clk);
      lrd_force = (held[0] == cid) ? held[1] : held[0];
      wait_quiet();
    end

    // Free-list entry: a single flip, corrected when the entry is allocated
    seen_before = inject_seen;
    first = int'(urange(CODE_BITS));
    slot = list_writes % CELLS;
    @(posedge clk);
    arm(MEM_FREE_LIST, first, -1);
    free_force = held[0];
    list_corr_slot = slot;
    list_corr_synd = first;
    corr_expected++;
    wait_quiet();
    if (inject_seen != seen_before + 1) fail("free-list injection not applied");
    alloc_on  = 1;
    alloc_cap = CELLS;
    while (list_corr_slot >= 0) @(posedge clk);
    alloc_on = 0;
    wait_quiet();
    if (list_corr_seen == 0) fail("free-list correction not captured");
  endtask

  // After the final drain every cell is held. One cell is freed with a double
  // flip; the list drops it when it is read, and the rest cycle normally.
  task automatic drop_phase();
    int first;
    int second;

    knobs_off();
    first  = 1 + int'(urange(CODE_BITS - 1));
    second = int'(urange(first));
    @(posedge clk);
    arm(MEM_FREE_LIST, first, second);
    drop_cell = held[0];
    drop_slot = list_writes % CELLS;
    drop_synd = first ^ second;
    fatal_expected++;
    free_force = held[0];
    wait_quiet();
    if (drop_cell >= 0) fail("dropped entry not reported");
    if (32'(free_count) != 0 || dropped != 1) fail("free count after the dropped entry");
    free_pct = 100;
    while (held.size() != 0) @(posedge clk);
    free_pct = 0;
    wait_quiet();
    if (32'(free_count) != CELLS - 1) fail($sformatf("free count %0d at the end", free_count));
    if (32'(audit.list_cells) + 32'(audit.owned_cells) != CELLS - 1) fail("audit sum after drop");
  endtask

  // ---------------------------------------------------------------------------
  // Final drain
  // ---------------------------------------------------------------------------
  task automatic drain_all();
    knobs_off();
    free_pct = 100;
    while (held.size() != 0) @(posedge clk);
    free_pct = 0;
    wait_quiet();
    cycles(20);
    if (32'(free_count) != CELLS) fail($sformatf("free count %0d at the end", free_count));
    if (free_q.size() != CELLS) fail("model list not full at the end");

    // Every cid comes out once, one per cycle
    alloc_on  = 1;
    alloc_cap = CELLS;
    alloc_gap = 0;
    while (held.size() != CELLS) @(posedge clk);
    alloc_on = 0;
    cycles(10);
    if (alloc_valid) fail("allocation offered from an empty list");
    if (free_count != 0) fail("free count not zero with every cid held");
    if (alloc_gap != 0) fail("allocation gap while draining the list");
    for (int cid = 0; cid < CELLS; cid++) begin
      if (cell_state[cid] != CS_HELD) fail($sformatf("cid %0d never allocated", cid));
    end
  endtask

endmodule
