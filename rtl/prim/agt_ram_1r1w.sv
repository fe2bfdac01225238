// =============================================================================
// agt_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module agt_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  // Arrays over 4,096 bits map to PDK macros when the synthesis flow defines
  // AGT_ASAP7_MACROS. Smaller ones, and every array in simulation, use the
  // behavioral model.
`ifdef AGT_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    agt_ram_1r1w_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .i_clk  (i_clk),
        .i_re   (i_re),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata),
        .i_we   (i_we),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata)
    );
  end else begin : g_model
    // Behavioral model. Read data is valid in the cycle after i_re. A read and a
    // write of one address in the same cycle return the old data.
    logic [WIDTH-1:0] mem_r[DEPTH];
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
  end

`ifndef SYNTHESIS
  ap_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH));
  ap_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH));
`endif

endmodule
