// =============================================================================
// agt_ram_1p_macro.sv : single-port RAM tiled from ASAP7 macros
// =============================================================================

module agt_ram_1p_macro #(
    parameter  int unsigned DEPTH  = 8192,
    parameter  int unsigned WIDTH  = 512,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_req,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Macro choice: wide words go to 256-bit macros, narrow deep ones to the
  // 2048 x 39 macro, the rest to 256 x 32.
  localparam int unsigned MACRO_W = (WIDTH >= 128) ? 256 : (DEPTH >= 2048) ? 39 : 32;
  localparam int unsigned MACRO_D = (WIDTH >= 128) ? ((DEPTH >= 256) ? 256 : 64)
                                  : (DEPTH >= 2048) ? 2048 : 256;
  localparam int unsigned MACRO_A = $clog2(MACRO_D);
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [COLS*MACRO_W-1:0]                   wdata_wide;
  logic [        ROWS-1:0][COLS*MACRO_W-1:0] rdata_rows;
  logic [       ROW_W-1:0]                   row_sel;
  logic [       ROW_W-1:0]                   row_sel_r;

  assign wdata_wide = (COLS * MACRO_W)'(i_wdata);
  assign row_sel    = (ROWS > 1) ? ROW_W'(i_addr >> MACRO_A) : '0;

  // Read row select, one cycle behind the address like the macro data
  always_ff @(posedge i_clk) begin
    if (i_req && !i_we) begin
      row_sel_r <= row_sel;
    end
  end

  assign o_rdata = WIDTH'(rdata_rows[row_sel_r]);

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_ce;
    assign row_ce = i_req && (row_sel == ROW_W'(row));
    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (MACRO_W == 256 && MACRO_D == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_ce),
            .we_in  (i_we),
            .addr_in(i_addr[MACRO_A-1:0]),
            .wd_in  (wdata_wide[col*MACRO_W+:MACRO_W]),
            .rd_out (rdata_rows[row][col*MACRO_W+:MACRO_W])
        );
      end else if (MACRO_W == 256) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_ce),
            .we_in  (i_we),
            .addr_in(i_addr[MACRO_A-1:0]),
            .wd_in  (wdata_wide[col*MACRO_W+:MACRO_W]),
            .rd_out (rdata_rows[row][col*MACRO_W+:MACRO_W])
        );
      end else if (MACRO_W == 39) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (row_ce),
            .we_in  (i_we),
            .addr_in(i_addr[MACRO_A-1:0]),
            .wd_in  (wdata_wide[col*MACRO_W+:MACRO_W]),
            .rd_out (rdata_rows[row][col*MACRO_W+:MACRO_W])
        );
      end else begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (row_ce),
            .we_in  (i_we),
            .addr_in(i_addr[MACRO_A-1:0]),
            .wd_in  (wdata_wide[col*MACRO_W+:MACRO_W]),
            .rd_out (rdata_rows[row][col*MACRO_W+:MACRO_W])
        );
      end
    end
  end

endmodule
