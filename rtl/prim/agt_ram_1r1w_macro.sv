// =============================================================================
// agt_ram_1r1w_macro.sv : 1R1W RAM tiled from ASAP7 register files
// =============================================================================

module agt_ram_1r1w_macro #(
    parameter  int unsigned DEPTH  = 16384,
    parameter  int unsigned WIDTH  = 40,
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

  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_D = 128;
  localparam int unsigned MACRO_A = 7;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [COLS*MACRO_W-1:0]                   wdata_wide;
  logic [        ROWS-1:0][COLS*MACRO_W-1:0] rdata_rows;
  logic [       ROW_W-1:0]                   rrow;
  logic [       ROW_W-1:0]                   wrow;
  logic [       ROW_W-1:0]                   rrow_r;

  assign wdata_wide = (COLS * MACRO_W)'(i_wdata);
  assign rrow       = (ROWS > 1) ? ROW_W'(i_raddr >> MACRO_A) : '0;
  assign wrow       = (ROWS > 1) ? ROW_W'(i_waddr >> MACRO_A) : '0;

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rrow_r <= rrow;
    end
  end

  assign o_rdata = WIDTH'(rdata_rows[rrow_r]);

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re && (rrow == ROW_W'(row))),
          .raddr_in (i_raddr[MACRO_A-1:0]),
          .rdata_out(rdata_rows[row][col*MACRO_W+:MACRO_W]),
          .wen_in   (i_we && (wrow == ROW_W'(row))),
          .waddr_in (i_waddr[MACRO_A-1:0]),
          .wdata_in (wdata_wide[col*MACRO_W+:MACRO_W]),
          .wmask_in ({MACRO_W{1'b1}})
      );
    end
  end

endmodule
