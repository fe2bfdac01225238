// =============================================================================
// agt_ram_1p_macro.sv : single-port RAM tiled from ASAP7 macros
// =============================================================================

module agt_ram_1p_macro
  import agt_ram_pkg::*;
#(
    parameter  int unsigned DEPTH        = 8192,
    parameter  int unsigned WIDTH        = 512,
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

  // ---------------------------------------------------------------------------
  // Shape
  // ---------------------------------------------------------------------------
  // Wide words go to 256-bit macros, narrow deep ones to the 2048 x 39 macro,
  // the rest to 256 x 32.
  localparam int unsigned MACRO_W = (WIDTH >= 128) ? 256 : (DEPTH >= 2048) ? 39 : 32;
  localparam int unsigned MACRO_D = (WIDTH >= 128) ? ((DEPTH >= 256) ? 256 : 64)
                                  : (DEPTH >= 2048) ? 2048 : 256;
  localparam int unsigned MACRO_A = $clog2(MACRO_D);
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned LINE_W = COLS * MACRO_W;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // Rows per group, so that a gated address or data net drives about FANOUT pins
  localparam int unsigned GRP_ROWS = group_rows(ROWS, COLS);
  localparam int unsigned GRPS = (ROWS + GRP_ROWS - 1) / GRP_ROWS;
  localparam int unsigned GRP_SH = $clog2(GRP_ROWS);

  // ---------------------------------------------------------------------------
  // Group decode
  // ---------------------------------------------------------------------------
  logic [LINE_W-1:0] wdata_wide;
  logic [ ROW_W-1:0] row;
  logic [  GRPS-1:0] grp_en;
  logic [  ROWS-1:0] ce_row;

  assign wdata_wide = LINE_W'(i_wdata);

  if (ROWS > 1) begin : g_rows
    assign row = ROW_W'(i_addr >> MACRO_A);
  end else begin : g_one_row
    assign row = '0;
  end

  for (genvar grp = 0; grp < GRPS; grp++) begin : g_grp_en
    assign grp_en[grp] = i_req && ((32'(row) >> GRP_SH) == grp);
  end

  for (genvar idx = 0; idx < ROWS; idx++) begin : g_ce
    assign ce_row[idx] = grp_en[idx>>GRP_SH]
                         && ((row & ROW_W'(GRP_ROWS - 1)) == ROW_W'(idx & (GRP_ROWS - 1)));
  end

  // ---------------------------------------------------------------------------
  // Macro access per group of rows
  // ---------------------------------------------------------------------------
  // Each group has its own copy of the address, write data and write enable,
  // so no net of the port spans the array and idle groups do not toggle. At
  // READ_LATENCY 1 the copy is an AND gate with the group select. At 2 it is
  // a register loaded only by requests to its group, and every access, read
  // or write, reaches the macros one cycle after its request, so the accesses
  // keep their order and a read still returns every earlier write.
  logic [GRPS-1:0][MACRO_A-1:0] grp_addr;
  logic [GRPS-1:0][ LINE_W-1:0] grp_wdata;
  logic [GRPS-1:0]              grp_we;
  logic [ROWS-1:0]              macro_ce;
  logic                         macro_read;
  logic [ROWS-1:0]              rrow_hit_r;

  if (READ_LATENCY == 2) begin : g_req_reg
    logic [ROWS-1:0] ce_row_r;
    logic            read_r;

    for (genvar grp = 0; grp < GRPS; grp++) begin : g_grp
      logic [MACRO_A-1:0] addr_r;
      logic [ LINE_W-1:0] wdata_r;
      logic               we_r;

      always_ff @(posedge i_clk) begin
        if (grp_en[grp]) begin
          addr_r  <= i_addr[MACRO_A-1:0];
          wdata_r <= wdata_wide;
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          we_r <= 1'b0;
        end else if (grp_en[grp]) begin
          we_r <= i_we;
        end
      end

      assign grp_addr[grp]  = addr_r;
      assign grp_wdata[grp] = wdata_r;
      assign grp_we[grp]    = we_r;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ce_row_r <= '0;
        read_r   <= 1'b0;
      end else begin
        ce_row_r <= ce_row;
        read_r   <= i_req && !i_we;
      end
    end

    assign macro_ce   = ce_row_r;
    assign macro_read = read_r;
  end else begin : g_req_gate
    for (genvar grp = 0; grp < GRPS; grp++) begin : g_grp
      if (GRPS > 1) begin : g_gate
        assign grp_addr[grp]  = i_addr[MACRO_A-1:0] & {MACRO_A{grp_en[grp]}};
        assign grp_wdata[grp] = wdata_wide & {LINE_W{grp_en[grp]}};
        assign grp_we[grp]    = i_we && i_rst_n && grp_en[grp];
      end else begin : g_pass
        assign grp_addr[grp]  = i_addr[MACRO_A-1:0];
        assign grp_wdata[grp] = wdata_wide;
        assign grp_we[grp]    = i_we && i_rst_n;
      end
    end

    assign macro_ce   = ce_row;
    assign macro_read = i_req && !i_we;
  end

  // Read select, one cycle behind the macro access like the macro data
  always_ff @(posedge i_clk) begin
    if (macro_read) begin
      rrow_hit_r <= macro_ce;
    end
  end

  // ---------------------------------------------------------------------------
  // Macros
  // ---------------------------------------------------------------------------
  logic [ROWS-1:0][LINE_W-1:0] rdata_rows;

  for (genvar idx = 0; idx < ROWS; idx++) begin : g_row
    localparam int unsigned GRP = idx >> GRP_SH;

    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (MACRO_W == 256 && MACRO_D == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (macro_ce[idx]),
            .we_in  (grp_we[GRP]),
            .addr_in(grp_addr[GRP]),
            .wd_in  (grp_wdata[GRP][col*MACRO_W+:MACRO_W]),
            .rd_out (rdata_rows[idx][col*MACRO_W+:MACRO_W])
        );
      end else if (MACRO_W == 256) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (macro_ce[idx]),
            .we_in  (grp_we[GRP]),
            .addr_in(grp_addr[GRP]),
            .wd_in  (grp_wdata[GRP][col*MACRO_W+:MACRO_W]),
            .rd_out (rdata_rows[idx][col*MACRO_W+:MACRO_W])
        );
      end else if (MACRO_W == 39) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (macro_ce[idx]),
            .we_in  (grp_we[GRP]),
            .addr_in(grp_addr[GRP]),
            .wd_in  (grp_wdata[GRP][col*MACRO_W+:MACRO_W]),
            .rd_out (rdata_rows[idx][col*MACRO_W+:MACRO_W])
        );
      end else begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (macro_ce[idx]),
            .we_in  (grp_we[GRP]),
            .addr_in(grp_addr[GRP]),
            .wd_in  (grp_wdata[GRP][col*MACRO_W+:MACRO_W]),
            .rd_out (rdata_rows[idx][col*MACRO_W+:MACRO_W])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [LINE_W-1:0] rline;

  always_comb begin
    rline = '0;
    for (int unsigned idx = 0; idx < ROWS; idx++) begin
      rline = rline | (rdata_rows[idx] & {LINE_W{rrow_hit_r[idx]}});
    end
  end

  assign o_rdata = WIDTH'(rline);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_one_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(macro_ce));
  ap_read_one_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) macro_read |-> $onehot(macro_ce));
`endif

endmodule
