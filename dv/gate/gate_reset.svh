// =============================================================================
// gate_reset.svh : clock, reset and the known-output check
// =============================================================================

// Included in the body of each netlist reset test, after its instance. The
// test declares NAME, CONTROLS, CHECK_CYCLES, HAS_INIT, clk, rst_n, zeros,
// the control bus and init_done. Every flop of the netlist starts at X. The
// inputs are held at zero with reset asserted for RESET_CYCLES, then reset
// is released, and every bit of the control bus must be 0 or 1 in each of
// the CHECK_CYCLES that follow. A unit with an initialization sweep must also
// raise init_done within the window.

localparam int RESET_CYCLES = 16;

// Wide buses are reported by count and lowest bit, narrow ones in full
task automatic report_unknown(input integer cycle);
  integer bit_index;
  integer bits;
  integer lowest;
  bits   = 0;
  lowest = -1;
  for (bit_index = 0; bit_index < CONTROLS; bit_index = bit_index + 1) begin
    if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
      bits = bits + 1;
      if (lowest < 0) lowest = bit_index;
    end
  end
  if (CONTROLS <= 64) begin
    $display("FAIL %s: cycle %0d control %b", NAME, cycle, control);
  end else begin
    $display("FAIL %s: cycle %0d, %0d control bits unknown, the lowest bit %0d", NAME, cycle,
             bits, lowest);
  end
endtask

initial begin
  clk = 1'b0;
  forever #5 clk = ~clk;
end

initial begin
  integer cycle;
  integer unknown;
  integer done_cycle;
  zeros      = '0;
  rst_n      = 1'b0;
  unknown    = 0;
  done_cycle = -1;
  repeat (RESET_CYCLES) @(negedge clk);
  rst_n = 1'b1;

  for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
    @(negedge clk);
    if (^control === 1'bx) begin
      unknown = unknown + 1;
      if (unknown < 5) report_unknown(cycle);
    end
    if (done_cycle < 0 && init_done === 1'b1) done_cycle = cycle;
  end

  if (unknown != 0) begin
    $display("FAIL %s: %0d cycles with an unknown control output", NAME, unknown);
    $fatal(1);
  end
  if (HAS_INIT && done_cycle < 0) begin
    $display("FAIL %s: init done not set within %0d cycles", NAME, CHECK_CYCLES);
    $fatal(1);
  end
  if (HAS_INIT) begin
    $display("PASS %s: %0d control bits known for %0d cycles after reset, init done at cycle %0d",
             NAME, CONTROLS, CHECK_CYCLES, done_cycle);
  end else begin
    $display("PASS %s: %0d control bits known for %0d cycles after reset", NAME, CONTROLS,
             CHECK_CYCLES);
  end
  $finish;
end
