// =============================================================================
// agt_ram_1p.sv : single-port RAM wrapper
// =============================================================================

module agt_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_req,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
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
    agt_ram_1p_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .i_clk  (i_clk),
        .i_req  (i_req),
        .i_we   (i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
        .o_rdata(o_rdata)
    );
  end else begin : g_model
    // Behavioral model. A read returns data in the cycle after the request; a
    // write leaves o_rdata unchanged.
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_req && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_req && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  ap_addr_range :
  assert property (@(posedge i_clk) i_req |-> (32'(i_addr) < DEPTH));
`endif

endmodule
