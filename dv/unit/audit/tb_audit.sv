// =============================================================================
// tb_audit.sv : agt_cellbuf_audit unit testbench
// =============================================================================

module tb_audit;
  import agt_pkg::*;

  localparam int unsigned CELLS = 1024;
  localparam int unsigned WORDS = CELLS / 64;
  localparam int unsigned REPORT_LAT = 3;
  localparam longint WATCHDOG = 200000;

  typedef struct {
    bit double_free;
    int free_cell;
    bit double_alloc;
    int alloc_cell;
    int owned;
    int listed;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  init_done;
  logic                  alloc_valid;
  logic [    CELL_W-1:0] alloc_cell;
  logic                  push_valid;
  logic [    CELL_W-1:0] push_cell;
  logic [CELL_CNT_W-1:0] list_cells;
  audit_rpt_t            report;

  always #1 clk = ~clk;

  agt_cellbuf_audit #(
      .CELLS(CELLS)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_init_done  (init_done),
      .i_alloc_valid(alloc_valid),
      .i_alloc_cell (alloc_cell),
      .i_push_valid (push_valid),
      .i_push_cell  (push_cell),
      .i_list_cells (list_cells),
      .o_report     (report)
  );

  // ---------------------------------------------------------------------------
  // Random source and failure reporting
  // ---------------------------------------------------------------------------
  longint unsigned rng_state;
  longint          cycle = 0;
  int              checks = 0;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[47:16];
  endfunction

  function automatic int unsigned urange(int unsigned n);
    return (n == 0) ? 0 : rnd() % n;
  endfunction

  task automatic fail(input string msg);
    $display("FAIL cycle %0d: %s", cycle, msg);
    $fatal(1, "tb_audit: check failed");
  endtask

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // owned follows the audit's rule: a list write of a free cell and an
  // allocation of an owned cell change nothing. listed is the count that a
  // free list would show, so a double free adds a cell and a double
  // allocation removes one.
  bit      owned       [CELLS];
  int      owned_count;
  int      listed;
  expect_t expect_q    [$];
  int      free_faults;
  int      alloc_faults;

  // Knobs
  int      alloc_pct;
  int      push_pct;
  int      fault_pct;
  int      hot_pct;
  bit      events_on;

  task automatic model_reset();
    for (int cid = 0; cid < CELLS; cid++) owned[cid] = 0;
    owned_count = 0;
    listed = CELLS;
    expect_q.delete();
    alloc_valid = 0;
    push_valid = 0;
    alloc_cell = '0;
    push_cell = '0;
    list_cells = CELL_CNT_W'(CELLS);
  endtask

  // A cell in one of four words, to hit the forwarding paths often
  function automatic int pick(input bit want_owned);
    int cid;
    for (int attempt = 0; attempt < 64; attempt++) begin
      if (urange(100) < hot_pct) cid = int'(urange(4)) * 64 + int'(urange(64));
      else cid = int'(urange(CELLS));
      if (owned[cid] == want_owned) return cid;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle: drive events, then check the report of three cycles ago
  // ---------------------------------------------------------------------------
  task automatic step();
    expect_t exp;
    int      push_pick;
    int      alloc_pick;
    bit      fault;

    alloc_valid = 0;
    push_valid  = 0;
    list_cells  = CELL_CNT_W'(listed);
    exp = '{default: 0};

    // Report check
    if (expect_q.size() == REPORT_LAT) begin
      expect_t old;
      old = expect_q.pop_front();
      checks++;
      if (report.double_free !== old.double_free) fail("double free flag");
      if (old.double_free && 32'(report.free_cell) != old.free_cell) fail("double free cell");
      if (report.double_alloc !== old.double_alloc) fail("double allocation flag");
      if (old.double_alloc && 32'(report.alloc_cell) != old.alloc_cell) fail("double allocation cell");
      if (32'(report.owned_cells) != old.owned) begin
        fail($sformatf("owned %0d, model %0d", report.owned_cells, old.owned));
      end
      if (32'(report.list_cells) != old.listed) begin
        fail($sformatf("listed %0d, model %0d", report.list_cells, old.listed));
      end
    end

    // Events; the list write is applied before the allocation
    push_pick  = -1;
    alloc_pick = -1;
    if (events_on) begin
      fault = urange(100) < fault_pct;
      if (urange(100) < push_pct) push_pick = pick(!fault);
      fault = urange(100) < fault_pct;
      if (urange(100) < alloc_pct) begin
        alloc_pick = pick(fault);
        // Sometimes the same cell as the list write
        if (push_pick >= 0 && urange(100) < fault_pct) alloc_pick = push_pick;
      end
    end
    if (push_pick >= 0) begin
      push_valid = 1;
      push_cell  = CELL_W'(push_pick);
      listed++;
      if (owned[push_pick]) begin
        owned[push_pick] = 0;
        owned_count--;
      end else begin
        exp.double_free = 1;
        exp.free_cell = push_pick;
        free_faults++;
      end
    end
    if (alloc_pick >= 0) begin
      alloc_valid = 1;
      alloc_cell  = CELL_W'(alloc_pick);
      listed--;
      if (!owned[alloc_pick]) begin
        owned[alloc_pick] = 1;
        owned_count++;
      end else begin
        exp.double_alloc = 1;
        exp.alloc_cell = alloc_pick;
        alloc_faults++;
      end
    end
    exp.owned  = owned_count;
    // The listed count seen three cycles later is the one driven next cycle
    exp.listed = listed;
    expect_q.push_back(exp);
  endtask

  initial begin : driver
    model_reset();
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("FAIL watchdog at cycle %0d", cycle);
        $fatal(1, "tb_audit: watchdog");
      end
      if (!rst_n) model_reset();
      else if (init_done) step();
      else if (alloc_valid || push_valid) fail("event during the sweep");
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  task automatic run(input int count, input int fault, input int hot);
    fault_pct = fault;
    hot_pct   = hot;
    events_on = 1;
    repeat (count) @(posedge clk);
    events_on = 0;
    repeat (REPORT_LAT + 2) @(posedge clk);
  endtask

  // Reset for length rising edges, then the sweep. The reset changes by
  // nonblocking assignment, so that the flops and the sampled values of the
  // assertions see the same reset edges, and is released at a falling edge,
  // after the driver has seen it.
  task automatic start(input int length);
    int guard;
    rst_n <= 0;
    repeat (length) @(posedge clk);
    @(negedge clk);
    rst_n <= 1;
    guard = 0;
    while (!init_done) begin
      @(posedge clk);
      guard++;
    end
    if (guard < WORDS - 1 || guard > WORDS + 2) fail($sformatf("sweep took %0d cycles", guard));
  endtask

  initial begin : test_seq
    int seed;
    int faults_before;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h2545_F491_4F6C_DD1D ^ longint'(seed);
    $display("tb_audit: seed %0d", seed);
    free_faults = 0;
    alloc_faults = 0;
    alloc_pct = 70;
    push_pct = 70;
    events_on = 0;
    start(1);

    // Fault-free traffic with the ownership assertions on
    run(20000, 0, 0);
    run(20000, 0, 80);
    if (free_faults != 0 || alloc_faults != 0) fail("model made a fault in clean traffic");
    $display("tb_audit: clean traffic done, %0d cells owned", owned_count);

    // Faults: the ownership assertions are expected to fire, so they are off
    $assertoff(0, tb_audit.dut);
    run(20000, 10, 0);
    run(20000, 10, 90);
    alloc_pct = 100;
    push_pct = 100;
    run(20000, 30, 95);
    if (free_faults < 100 || alloc_faults < 100) fail("too few faults driven");
    $display("tb_audit: %0d double frees and %0d double allocations checked", free_faults,
             alloc_faults);

    // One-cycle reset in mid-traffic, then clean traffic again from an empty
    // map. Faults stop before the reset, because the first events after the
    // sweep are drawn before the assertions are turned back on.
    events_on = 1;
    fault_pct = 5;
    repeat (300) @(posedge clk);
    fault_pct = 0;
    start(1);
    $asserton(0, tb_audit.dut);
    faults_before = free_faults + alloc_faults;
    alloc_pct = 60;
    push_pct = 60;
    run(20000, 0, 50);
    if (free_faults + alloc_faults != faults_before) fail("fault after reset");

    $display("tb_audit: %0d report checks", checks);
    $display("PASS tb_audit seed %0d", seed);
    $finish;
  end

endmodule
