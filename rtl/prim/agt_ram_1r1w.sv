// =============================================================================
// agt_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module agt_ram_1r1w #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata
);

  // Behavioral model. Read data is valid in the cycle after i_re. A read and a
  // write of one address in the same cycle return the old data.
  logic [WIDTH-1:0] mem_r [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  ap_raddr_range : assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH));
  ap_waddr_range : assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH));
`endif

endmodule
