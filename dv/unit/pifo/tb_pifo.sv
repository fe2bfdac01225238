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
    while (!(full_done === 1'b1 && small_done === 1'b1)) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $display("FAIL tb_pifo: watchdog after %0d cycles", cycles);
        $fatal(1);
      end
    end
    if (full_errors != 0 || small_errors != 0) begin
      $display("FAIL tb_pifo: %0d + %0d errors", full_errors, small_errors);
      $fatal(1);
    end
    $display("PASS tb_pifo seed %0d", seed);
    $finish;
  end

endmodule
