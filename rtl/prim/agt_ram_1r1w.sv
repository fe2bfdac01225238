// =============================================================================
// agt_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

// READ_LATENCY is 1 or 2. A read requested in cycle t returns its word in
// t + READ_LATENCY, and o_rdata holds it until the next read returns. At
// either latency a read returns every write requested before cycle t with
// i_rst_n high, and not a write requested in cycle t or later. A write
// requested while i_rst_n is low is not stored, and the tiling at latency 2
// also loses a write requested in the cycle before a reset.
module agt_ram_1r1w #(
    parameter  int unsigned DEPTH        = 256,
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned READ_LATENCY = 1,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  if (READ_LATENCY != 1 && READ_LATENCY != 2) begin : g_bad_latency
    $error("agt_ram_1r1w: READ_LATENCY must be 1 or 2");
  end

  // ---------------------------------------------------------------------------
  // Mapping
  // ---------------------------------------------------------------------------
  // Arrays over 4,096 bits map to PDK macros when the synthesis flow defines
  // AGT_ASAP7_MACROS. Smaller ones, and every array in the unit and top-level
  // tests, use the behavioral model.
  localparam int unsigned MACRO_W = 64;

`ifdef AGT_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // A narrow remainder past whole 64-bit columns is kept in its own packed
  // tiling, so that it does not take a second column of mostly empty macros.
  localparam int unsigned TAIL_W = WIDTH % MACRO_W;
  localparam bit SPLIT = (WIDTH > MACRO_W) && (TAIL_W != 0) && (TAIL_W <= MACRO_W / 2);
  localparam int unsigned PARTS = SPLIT ? 2 : 1;
  localparam int unsigned MAIN_W = SPLIT ? (WIDTH - TAIL_W) : WIDTH;

  // ---------------------------------------------------------------------------
  // Tiled form
  // ---------------------------------------------------------------------------
  if (USE_MACRO) begin : g_macro
    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int unsigned PART_W = (part == 0) ? MAIN_W : TAIL_W;
      localparam int unsigned PART_LSB = (part == 0) ? 0 : MAIN_W;

      agt_ram_1r1w_macro #(
          .DEPTH       (DEPTH),
          .WIDTH       (PART_W),
          .READ_LATENCY(READ_LATENCY)
      ) u_macro (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_re   (i_re),
          .i_raddr(i_raddr),
          .o_rdata(o_rdata[PART_LSB+:PART_W]),
          .i_we   (i_we),
          .i_waddr(i_waddr),
          .i_wdata(i_wdata[PART_LSB+:PART_W])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Behavioral model
  // ---------------------------------------------------------------------------
  if (!USE_MACRO) begin : g_model
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we && i_rst_n) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    if (READ_LATENCY == 2) begin : g_late
      logic             read_r;
      logic [WIDTH-1:0] rdata_late_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          read_r <= 1'b0;
        end else begin
          read_r <= i_re;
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
  ap_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH));
  ap_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH));
`endif

endmodule
