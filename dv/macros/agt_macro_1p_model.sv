// =============================================================================
// agt_macro_1p_model.sv : behavioral core of the one-port SRAM macros
// =============================================================================

// The platform gives the fakeram7 macros a LEF and a Liberty view only. The
// model follows the Liberty pins: one port, a read when ce_in is high and
// we_in low, and rd_out kept until the next read.
module agt_macro_1p_model #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
