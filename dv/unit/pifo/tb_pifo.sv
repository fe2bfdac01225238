// =============================================================================
// tb_pifo.sv : PIFO unit testbench at full and formal sizes
// =============================================================================

module tb_pifo;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic        clk;
  int unsigned seed;
  logic        full_done;
  int unsigned full_errors;
  logic        small_done;
  int unsigned small_errors;

  tb_pifo_env #(
      .ENTRIES(256)
  ) u_full (
      .i_clk   (clk),
      .i_seed  (seed),
      .o_done  (full_done),
      .o_errors(full_errors)
  );

  tb_pifo_env #(
      .ENTRIES(8)
  ) u_small (
      .i_clk   (clk),
      .i_seed  (seed),
      .o_done  (small_done),
      .o_errors(small_errors)
  );

  // ---------------------------------------------------------------------------
  // One-cycle resets
  // ---------------------------------------------------------------------------
  // Small units idle after a single reset edge from random power-up state,
  // with the assertions on. Each starts in phase A or B at random.
  localparam int unsigned RESET_UNITS = 16;
  // The state the reset edge leaves and the 64 cycles after it
  localparam int unsigned RESET_CYCLES = 65;

  logic                               quick_rst_n;
  logic        [RESET_UNITS-1:0]      quick_pop_valid;
  logic        [RESET_UNITS-1:0]      quick_push_ready;
  logic        [RESET_UNITS-1:0][3:0] quick_count;
  logic        [RESET_UNITS-1:0]      quick_busy;
  logic        [RESET_UNITS-1:0]      quick_phase;
  int unsigned                        quick_errors;
  logic                               quick_done;

  for (genvar unit = 0; unit < RESET_UNITS; unit++) begin : g_quick
    /* verilator lint_off PINCONNECTEMPTY */
    agt_pifo #(
        .ENTRIES(8)
    ) u_quick (
        .i_clk            (clk),
        .i_rst_n          (quick_rst_n),
        .i_now            ('0),
        .i_push_valid     (1'b0),
        .i_push           ('0),
        .o_push_ready     (quick_push_ready[unit]),
        .o_pop_valid      (quick_pop_valid[unit]),
        .o_pop            (),
        .i_pop_ready      (1'b1),
        .o_slot_end       (),
        .i_class_paused   ('0),
        .i_class_over_max ('0),
        .i_class_under_min('0),
        .i_port_over_max  (1'b0),
        .i_class_max_short('0),
        .i_class_max_near ('0),
        .i_port_max_short (1'b0),
        .i_port_max_near  (1'b0),
        .i_budget_ok      (1'b1),
        .i_budget_near    (1'b0),
        .i_class_cfg      ('0),
        .i_vtime          ('0),
        .o_count          (quick_count[unit])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign quick_busy[unit]  = quick_pop_valid[unit] || quick_push_ready[unit]
                               || (quick_count[unit] != '0);
    assign quick_phase[unit] = (u_quick.phase_r == agt_pifo_pkg::PHASE_B);
  end

  tb_reset_watch #(
      .NAME  ("tb_pifo"),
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

  // Phase at the reset edge, still the power-up one
  initial begin
    #1;
    $display("tb_pifo: %0d of %0d one-cycle reset units in phase B at the reset edge",
             $countones(quick_phase), RESET_UNITS);
  end

  // ---------------------------------------------------------------------------
  // Clock and verdict
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_pifo: seed %0d", seed);
  end

  initial begin
    int unsigned cycles;
    cycles = 0;
    // Done flags start from random values, so look only after the first edge
    @(posedge clk);
    while (!(full_done === 1'b1 && small_done === 1'b1 && quick_done === 1'b1)) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $display("FAIL tb_pifo: watchdog after %0d cycles", cycles);
        $fatal(1);
      end
    end
    if (full_errors != 0 || small_errors != 0 || quick_errors != 0) begin
      $display("FAIL tb_pifo: %0d + %0d + %0d errors", full_errors, small_errors, quick_errors);
      $fatal(1);
    end
    $display("PASS tb_pifo seed %0d", seed);
    $finish;
  end

endmodule
