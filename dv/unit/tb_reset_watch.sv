// =============================================================================
// tb_reset_watch.sv : idle check of unit copies after a one-cycle reset
// =============================================================================

module tb_reset_watch #(
    parameter string       NAME   = "tb",
    parameter int unsigned UNITS  = 8,
    parameter int unsigned CYCLES = 64,
    parameter bit          SWEEP  = 1'b1
) (
    input  logic                    i_clk,
    input  logic        [UNITS-1:0] i_busy,
    input  logic        [UNITS-1:0] i_init_done,
    output logic                    o_rst_n,
    output int unsigned             o_errors,
    output logic                    o_done
);

  initial begin
    o_rst_n  = 1'b0;
    o_done   = 1'b0;
    o_errors = 0;

    // Released after the first rising edge, the only one in reset
    @(posedge i_clk);
    @(negedge i_clk);
    o_rst_n = 1'b1;

    // Sampled before each rising edge, starting with the state the reset edge
    // left, so that outputs gated by the reset input show their released value
    for (int unsigned cycle = 1; cycle <= CYCLES; cycle++) begin
      @(posedge i_clk);
      if (SWEEP && cycle == 1 && i_init_done != '0) begin
        o_errors++;
        $display("FAIL %s: initialization not restarted by a one-cycle reset, done %b", NAME,
                 i_init_done);
      end
      if (i_busy != '0) begin
        o_errors++;
        $display("FAIL %s: activity in cycle %0d after a one-cycle reset, units %b", NAME, cycle,
                 i_busy);
      end
    end

    // Sweeps done one cycle after the window
    if (SWEEP) begin
      @(posedge i_clk);
      if (i_init_done != '1) begin
        o_errors++;
        $display("FAIL %s: initialization %b in cycle %0d after a one-cycle reset", NAME,
                 i_init_done, CYCLES + 1);
      end
    end

    $display("%s: %0d units idle for %0d cycles after a one-cycle reset", NAME, UNITS, CYCLES);
    o_done = 1'b1;
  end

endmodule
