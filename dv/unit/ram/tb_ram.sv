// =============================================================================
// tb_ram.sv : RAM macro tilings at the shapes of the design
// =============================================================================

module tb_ram;

  localparam int unsigned PAIRS = 8;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic                    clk;
  int unsigned             seed;
  logic        [PAIRS-1:0] done;
  int unsigned             errors[PAIRS];

  // One instance per tiling case: packed, split, multi-row, one-row, 1P
  tb_ram_pair #(
      .DEPTH(16384),
      .WIDTH(5)
  ) u_admit (
      .i_clk(clk),
      .i_seed(seed),
      .o_done(done[0]),
      .o_errors(errors[0])
  );
  tb_ram_pair #(
      .DEPTH(8192),
      .WIDTH(19)
  ) u_link (
      .i_clk(clk),
      .i_seed(seed),
      .o_done(done[1]),
      .o_errors(errors[1])
  );
  tb_ram_pair #(
      .DEPTH(16384),
      .WIDTH(49)
  ) u_tag (
      .i_clk(clk),
      .i_seed(seed),
      .o_done(done[2]),
      .o_errors(errors[2])
  );
  tb_ram_pair #(
      .DEPTH(16384),
      .WIDTH(78)
  ) u_head (
      .i_clk(clk),
      .i_seed(seed),
      .o_done(done[3]),
      .o_errors(errors[3])
  );
  tb_ram_pair #(
      .DEPTH(16384),
      .WIDTH(71)
  ) u_node (
      .i_clk(clk),
      .i_seed(seed),
      .o_done(done[4]),
      .o_errors(errors[4])
  );
  tb_ram_pair #(
      .DEPTH(1024),
      .WIDTH(5)
  ) u_small (
      .i_clk(clk),
      .i_seed(seed),
      .o_done(done[5]),
      .o_errors(errors[5])
  );
  tb_ram_pair #(
      .DEPTH(8192),
      .WIDTH(512),
      .ONE_PORT(1'b1)
  ) u_bank (
      .i_clk(clk),
      .i_seed(seed),
      .o_done(done[6]),
      .o_errors(errors[6])
  );
  tb_ram_pair #(
      .DEPTH(4096),
      .WIDTH(20),
      .ONE_PORT(1'b1)
  ) u_narrow (
      .i_clk(clk),
      .i_seed(seed),
      .o_done(done[7]),
      .o_errors(errors[7])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int unsigned cycles;
    int unsigned total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_ram: seed %0d", seed);
    cycles = 0;
    @(posedge clk);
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
