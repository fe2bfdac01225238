// =============================================================================
// agt_ram_1p.sv : single-port RAM wrapper
// =============================================================================

// READ_LATENCY is 1 or 2. A read requested in cycle t returns its word in
// t + READ_LATENCY, and o_rdata holds it until the next read returns. A read
// returns every write requested in an earlier cycle with i_rst_n high, and a
// write requested while i_rst_n is low is not stored. A write leaves o_rdata
// unchanged.
module agt_ram_1p #(
    parameter  int unsigned DEPTH        = 256,
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned READ_LATENCY = 1,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_req,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  if (READ_LATENCY != 1 && READ_LATENCY != 2) begin : g_bad_latency
    $error("agt_ram_1p: READ_LATENCY must be 1 or 2");
  end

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
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_macro (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_req  (i_req),
        .i_we   (i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
        .o_rdata(o_rdata)
    );
  end else begin : g_model
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_req && i_we && i_rst_n) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_req && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    if (READ_LATENCY == 2) begin : g_late
      logic             read_r;
      logic [WIDTH-1:0] rdata_late_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          read_r <= 1'b0;
        end else begin
          read_r <= i_req && !i_we;
        end
      end

      always_ff @(posedge i_clk) begin
        if (read_r) begin
          rdata_late_r <= rdata_r;
        end
      end

      assign o_rdata = rdata_late_r;
    end else begin : g_early
      assign o_rdata = rdata_r;
    end
  end

`ifndef SYNTHESIS
  ap_addr_range :
  assert property (@(posedge i_clk) i_req |-> (32'(i_addr) < DEPTH));
`endif

endmodule
