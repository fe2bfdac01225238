// =============================================================================
// tb_ram.sv : RAM wrappers at the shapes of the design, both read latencies
// =============================================================================

module tb_ram;

  // ---------------------------------------------------------------------------
  // Shapes
  // ---------------------------------------------------------------------------
  // Packed, split, multi-row, one-row and single-port tilings, each at read
  // latency 1 and 2
  localparam int unsigned SHAPES = 8;
  localparam int unsigned PAIRS = 2 * SHAPES;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{16384, 8192, 16384, 16384, 16384, 1024, 8192, 4096};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{5, 19, 49, 78, 71, 5, 512, 20};
  localparam bit SHAPE_ONE_PORT[SHAPES] = '{0, 0, 0, 0, 0, 0, 1, 1};

  logic                    clk;
  logic                    rst_n;
  int unsigned             seed;
  logic        [PAIRS-1:0] done;
  int unsigned             errors   [PAIRS];

  for (genvar shape = 0; shape < SHAPES; shape++) begin : g_shape
    for (genvar latency = 1; latency <= 2; latency++) begin : g_latency
      tb_ram_pair #(
          .DEPTH       (SHAPE_DEPTH[shape]),
          .WIDTH       (SHAPE_WIDTH[shape]),
          .ONE_PORT    (SHAPE_ONE_PORT[shape]),
          .READ_LATENCY(latency)
      ) u_pair (
          .i_clk   (clk),
          .i_rst_n (rst_n),
          .i_seed  (seed),
          .o_done  (done[2*shape+latency-1]),
          .o_errors(errors[2*shape+latency-1])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Clock and verdict
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int unsigned cycles;
    int unsigned total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
`ifdef AGT_ASAP7_MACROS
    $display("tb_ram: macro tilings, seed %0d", seed);
`else
    $display("tb_ram: behavioral models, seed %0d", seed);
`endif
    cycles = 0;
    rst_n  = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (done !== '1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $display("FAIL tb_ram: watchdog after %0d cycles", cycles);
        $fatal(1);
      end
    end
    total = 0;
    for (int idx = 0; idx < PAIRS; idx++) total += errors[idx];
    if (total != 0) begin
      $display("FAIL tb_ram: %0d errors", total);
      $fatal(1);
    end
    $display("PASS tb_ram seed %0d", seed);
    $finish;
  end

endmodule
