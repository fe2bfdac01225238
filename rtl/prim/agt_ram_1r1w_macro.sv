// =============================================================================
// agt_ram_1r1w_macro.sv : 1R1W RAM tiled from ASAP7 register files
// =============================================================================

module agt_ram_1r1w_macro
  import agt_ram_pkg::*;
#(
    parameter  int unsigned DEPTH        = 16384,
    parameter  int unsigned WIDTH        = 40,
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

  // ---------------------------------------------------------------------------
  // Shape
  // ---------------------------------------------------------------------------
  localparam int unsigned RF_ADDR_W = $clog2(RF_DEPTH);
  localparam int unsigned LANES = lanes_for(WIDTH, DEPTH);
  localparam int unsigned LANE_SH = $clog2(LANES);
  localparam int unsigned LANE_W = (LANES > 1) ? LANE_SH : 1;
  localparam int unsigned ROWS = rows_for(WIDTH, DEPTH);
  localparam int unsigned COLS = cols_for(WIDTH, DEPTH);
  localparam int unsigned LINE_W = COLS * RF_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WORD_W = ROW_W + RF_ADDR_W;
  localparam int unsigned WGRP_ROWS = write_group_rows(WIDTH, DEPTH);
  localparam int unsigned WGRPS = (ROWS + WGRP_ROWS - 1) / WGRP_ROWS;
  localparam int unsigned WGRP_SH = $clog2(WGRP_ROWS);
  localparam int unsigned RGRP_ROWS = read_group_rows(WIDTH, DEPTH);
  localparam int unsigned RGRPS = (ROWS + RGRP_ROWS - 1) / RGRP_ROWS;
  localparam int unsigned RGRP_SH = $clog2(RGRP_ROWS);

  // ---------------------------------------------------------------------------
  // Write request
  // ---------------------------------------------------------------------------
  // At READ_LATENCY 2 a read reaches the macros one cycle after its request,
  // so the write is registered once more to keep a write of the read's own
  // cycle out of it.
  logic              wreq_valid;
  logic [ADDR_W-1:0] wreq_addr;
  logic [ WIDTH-1:0] wreq_data;

  if (READ_LATENCY == 2) begin : g_wpend
    logic              pend_valid_r;
    logic [ADDR_W-1:0] pend_addr_r;
    logic [ WIDTH-1:0] pend_data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pend_valid_r <= 1'b0;
      end else begin
        pend_valid_r <= i_we;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        pend_addr_r <= i_waddr;
        pend_data_r <= i_wdata;
      end
    end

    assign wreq_valid = pend_valid_r;
    assign wreq_addr  = pend_addr_r;
    assign wreq_data  = pend_data_r;
  end else begin : g_wport
    assign wreq_valid = i_we;
    assign wreq_addr  = i_waddr;
    assign wreq_data  = i_wdata;
  end

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------
  logic [LANE_W-1:0] rlane;
  logic [WORD_W-1:0] rword;
  logic [ ROW_W-1:0] rrow;
  logic [WORD_W-1:0] wword;
  logic [ ROW_W-1:0] wrow;
  logic [ LANES-1:0] wlane_onehot;
  logic [ LANES-1:0] rlane_onehot;

  assign rlane = (LANES > 1) ? LANE_W'(i_raddr) : '0;
  assign rword = WORD_W'(i_raddr >> LANE_SH);
  assign rrow  = (ROWS > 1) ? ROW_W'(rword >> RF_ADDR_W) : '0;
  assign wword = WORD_W'(wreq_addr >> LANE_SH);
  assign wrow  = (ROWS > 1) ? ROW_W'(wword >> RF_ADDR_W) : '0;

  always_comb begin
    wlane_onehot = '0;
    rlane_onehot = '0;
    wlane_onehot[(LANES>1)?LANE_W'(wreq_addr) : 0] = 1'b1;
    rlane_onehot[rlane] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Write registers per group of rows
  // ---------------------------------------------------------------------------
  // Every macro write pin is driven from these registers. The macros write
  // on the falling edge of i_clk, half a cycle after the registers load, so
  // a write lands between two read edges. A read never meets a write in one
  // edge, and it returns every write registered before its own edge.
  logic [WGRPS-1:0]                wgrp_hit;
  logic [ ROWS-1:0]                wen_row_r;
  logic [WGRPS-1:0][RF_ADDR_W-1:0] wgrp_addr_r;
  logic [WGRPS-1:0][    WIDTH-1:0] wgrp_data_r;
  logic [WGRPS-1:0][    LANES-1:0] wgrp_lane_r;

  for (genvar grp = 0; grp < WGRPS; grp++) begin : g_wgrp
    assign wgrp_hit[grp] = wreq_valid && ((32'(wrow) >> WGRP_SH) == grp);

    always_ff @(posedge i_clk) begin
      if (wgrp_hit[grp]) begin
        wgrp_addr_r[grp] <= wword[RF_ADDR_W-1:0];
        wgrp_data_r[grp] <= wreq_data;
        wgrp_lane_r[grp] <= wlane_onehot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      if (!i_rst_n) begin
        wen_row_r[row] <= 1'b0;
      end else begin
        wen_row_r[row] <= wgrp_hit[row>>WGRP_SH]
                          && ((wrow & ROW_W'(WGRP_ROWS - 1)) == ROW_W'(row & (WGRP_ROWS - 1)));
      end
    end
  end

  // Packed words are written into their lane under the mask
  logic [WGRPS-1:0][LINE_W-1:0] grp_line;
  logic [WGRPS-1:0][LINE_W-1:0] grp_mask;

  always_comb begin
    grp_line = '0;
    grp_mask = '0;
    for (int unsigned grp = 0; grp < WGRPS; grp++) begin
      for (int unsigned idx = 0; idx < LANES; idx++) begin
        grp_line[grp][idx*WIDTH+:WIDTH] = wgrp_data_r[grp];
        grp_mask[grp][idx*WIDTH+:WIDTH] = (LANES > 1) ? {WIDTH{wgrp_lane_r[grp][idx]}} : '1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read address per group of rows
  // ---------------------------------------------------------------------------
  // At READ_LATENCY 1 the row address reaches each group through an AND gate
  // with the group select. At 2 each group has its own address register,
  // loaded only by reads of its rows, and each row its own enable flop.
  logic [RGRPS-1:0]                rgrp_en;
  logic [RGRPS-1:0][RF_ADDR_W-1:0] rgrp_addr;
  logic [ ROWS-1:0]                ren_row;
  logic [ ROWS-1:0]                macro_ren;
  logic                            macro_read;
  logic [LANES-1:0]                macro_lane;
  logic [ ROWS-1:0]                rrow_hit_r;
  logic [LANES-1:0]                rlane_hit_r;

  for (genvar grp = 0; grp < RGRPS; grp++) begin : g_rgrp_en
    assign rgrp_en[grp] = i_re && ((32'(rrow) >> RGRP_SH) == grp);
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_ren
    assign ren_row[row] = rgrp_en[row>>RGRP_SH]
                          && ((rrow & ROW_W'(RGRP_ROWS - 1)) == ROW_W'(row & (RGRP_ROWS - 1)));
  end

  if (READ_LATENCY == 2) begin : g_raddr_reg
    logic [ ROWS-1:0] ren_row_r;
    logic             read_r;
    logic [LANES-1:0] lane_r;

    for (genvar grp = 0; grp < RGRPS; grp++) begin : g_rgrp
      logic [RF_ADDR_W-1:0] addr_r;

      always_ff @(posedge i_clk) begin
        if (rgrp_en[grp]) begin
          addr_r <= rword[RF_ADDR_W-1:0];
        end
      end

      assign rgrp_addr[grp] = addr_r;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ren_row_r <= '0;
        read_r    <= 1'b0;
      end else begin
        ren_row_r <= ren_row;
        read_r    <= i_re;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        lane_r <= rlane_onehot;
      end
    end

    assign macro_ren  = ren_row_r;
    assign macro_read = read_r;
    assign macro_lane = lane_r;
  end else begin : g_raddr_gate
    for (genvar grp = 0; grp < RGRPS; grp++) begin : g_rgrp
      assign rgrp_addr[grp] = (RGRPS > 1) ? (rword[RF_ADDR_W-1:0] & {RF_ADDR_W{rgrp_en[grp]}})
                                          : rword[RF_ADDR_W-1:0];
    end

    assign macro_ren  = ren_row;
    assign macro_read = i_re;
    assign macro_lane = rlane_onehot;
  end

  // Read select, one cycle behind the macro read like the macro data
  always_ff @(posedge i_clk) begin
    if (macro_read) begin
      rrow_hit_r  <= macro_ren;
      rlane_hit_r <= macro_lane;
    end
  end

  // ---------------------------------------------------------------------------
  // Macros
  // ---------------------------------------------------------------------------
  logic [ROWS-1:0][LINE_W-1:0] rdata_rows;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    localparam int unsigned WGRP = row >> WGRP_SH;
    localparam int unsigned RGRP = row >> RGRP_SH;

    for (genvar col = 0; col < COLS; col++) begin : g_col
      logic write_clk;

      // One inverter per macro, so that each is placed beside its macro
      agt_clk_inv u_write_clk (
          .i_clk(i_clk),
          .o_clk(write_clk)
      );

      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .wclk     (write_clk),
          .ren_in   (macro_ren[row]),
          .raddr_in (rgrp_addr[RGRP]),
          .rdata_out(rdata_rows[row][col*RF_WIDTH+:RF_WIDTH]),
          .wen_in   (wen_row_r[row]),
          .waddr_in (wgrp_addr_r[WGRP]),
          .wdata_in (grp_line[WGRP][col*RF_WIDTH+:RF_WIDTH]),
          .wmask_in (grp_mask[WGRP][col*RF_WIDTH+:RF_WIDTH])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [LINE_W-1:0] rline;

  always_comb begin
    rline = '0;
    for (int unsigned row = 0; row < ROWS; row++) begin
      rline = rline | (rdata_rows[row] & {LINE_W{rrow_hit_r[row]}});
    end
    o_rdata = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      o_rdata = o_rdata | (rline[lane*WIDTH+:WIDTH] & {WIDTH{rlane_hit_r[lane]}});
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_write_one_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wen_row_r));
  ap_read_one_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(macro_ren));
  ap_read_select_one_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) macro_read |-> $onehot(macro_ren));
`endif

endmodule
