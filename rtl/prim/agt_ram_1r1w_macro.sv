// =============================================================================
// agt_ram_1r1w_macro.sv : 1R1W RAM tiled from ASAP7 register files
// =============================================================================

module agt_ram_1r1w_macro #(
    parameter  int unsigned DEPTH        = 16384,
    parameter  int unsigned WIDTH        = 40,
    parameter  int unsigned READ_LATENCY = 1,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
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
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_D = 128;
  localparam int unsigned MACRO_A = 7;
  localparam int unsigned FANOUT = 16;

  // Words per macro word, a power of two
  function automatic int unsigned lanes_for(input int unsigned width, input int unsigned depth);
    int unsigned lanes;
    lanes = 1;
    while ((2 * lanes * width <= MACRO_W) && (2 * lanes <= depth)) begin
      lanes = 2 * lanes;
    end
    return lanes;
  endfunction

  // Largest power of two at or below the given count, at least one
  function automatic int unsigned pow2_floor(input int unsigned count);
    int unsigned result;
    result = 1;
    while (2 * result <= count) begin
      result = 2 * result;
    end
    return result;
  endfunction

  localparam int unsigned LANES = lanes_for(WIDTH, DEPTH);
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned WORDS = (DEPTH + LANES - 1) / LANES;
  localparam int unsigned ROWS = (WORDS + MACRO_D - 1) / MACRO_D;
  localparam int unsigned COLS = (LANES * WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned LINE_W = COLS * MACRO_W;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WORD_W = ROW_W + MACRO_A;

  // Rows per group, so that a registered write net drives about FANOUT pins
  localparam int unsigned WROW_LOAD = (LANES > 1) ? ((WIDTH > LANES) ? WIDTH : LANES) : COLS;
  localparam int unsigned WGRP_ROWS = (ROWS < pow2_floor(
      FANOUT / WROW_LOAD
  )) ? pow2_floor(
      ROWS
  ) : pow2_floor(
      FANOUT / WROW_LOAD
  );
  localparam int unsigned WGRPS = (ROWS + WGRP_ROWS - 1) / WGRP_ROWS;
  localparam int unsigned WGRP_SH = $clog2(WGRP_ROWS);

  // Rows per group of one gated read address
  localparam int unsigned RGRP_ROWS = (ROWS < pow2_floor(
      FANOUT / COLS
  )) ? pow2_floor(
      ROWS
  ) : pow2_floor(
      FANOUT / COLS
  );
  localparam int unsigned RGRPS = (ROWS + RGRP_ROWS - 1) / RGRP_ROWS;
  localparam int unsigned RGRP_SH = $clog2(RGRP_ROWS);

  // ---------------------------------------------------------------------------
  // Pending write
  // ---------------------------------------------------------------------------
  // One registered copy of the last write, for forwarding and, at
  // READ_LATENCY 2, as the source of the group write registers.
  logic              pend_valid_r;
  logic [ADDR_W-1:0] pend_addr_r;
  logic [ WIDTH-1:0] pend_data_r;

  always_ff @(posedge i_clk) begin
    pend_valid_r <= i_we;
    if (i_we) begin
      pend_addr_r <= i_waddr;
      pend_data_r <= i_wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------
  // At READ_LATENCY 2 a write is taken from the pending copy, so the macros
  // are written two cycles after the request and a read reaches them one
  // cycle after its request. Only the read one cycle after a write of its
  // address then meets that write at the macro, as at READ_LATENCY 1, and the
  // same forwarding serves both.
  logic              wsrc_valid;
  logic [ADDR_W-1:0] wsrc_addr;
  logic [ WIDTH-1:0] wsrc_data;
  logic [LANE_W-1:0] rlane;
  logic [WORD_W-1:0] rword;
  logic [ ROW_W-1:0] rrow;
  logic [WORD_W-1:0] wword;
  logic [ ROW_W-1:0] wrow;
  logic [ LANES-1:0] wlane_onehot;
  logic [ LANES-1:0] rlane_onehot;

  if (READ_LATENCY == 2) begin : g_wsrc_pend
    assign wsrc_valid = pend_valid_r;
    assign wsrc_addr  = pend_addr_r;
    assign wsrc_data  = pend_data_r;
  end else begin : g_wsrc_port
    assign wsrc_valid = i_we;
    assign wsrc_addr  = i_waddr;
    assign wsrc_data  = i_wdata;
  end

  assign rlane = (LANES > 1) ? LANE_W'(i_raddr) : '0;
  assign rword = WORD_W'(i_raddr >> $clog2(LANES));
  assign rrow  = (ROWS > 1) ? ROW_W'(rword >> MACRO_A) : '0;
  assign wword = WORD_W'(wsrc_addr >> $clog2(LANES));
  assign wrow  = (ROWS > 1) ? ROW_W'(wword >> MACRO_A) : '0;

  always_comb begin
    wlane_onehot = '0;
    rlane_onehot = '0;
    wlane_onehot[(LANES>1)?LANE_W'(wsrc_addr) : 0] = 1'b1;
    rlane_onehot[rlane] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Write registers per group of rows
  // ---------------------------------------------------------------------------
  // A write is registered here and reaches the macros one cycle later, so
  // that no write net spans the array. The registers have no reset: at the
  // first edge after power-up they may write one random word, which is no
  // different from the random contents of the array. Every user writes a
  // word before it reads it.
  logic [WGRPS-1:0]              wgrp_hit;
  logic [ ROWS-1:0]              wen_row_r;
  logic [WGRPS-1:0][MACRO_A-1:0] wgrp_addr_r;
  logic [WGRPS-1:0][  WIDTH-1:0] wgrp_data_r;
  logic [WGRPS-1:0][  LANES-1:0] wgrp_lane_r;

  for (genvar grp = 0; grp < WGRPS; grp++) begin : g_wgrp
    assign wgrp_hit[grp] = wsrc_valid && ((32'(wrow) >> WGRP_SH) == grp);

    always_ff @(posedge i_clk) begin
      if (wgrp_hit[grp]) begin
        wgrp_addr_r[grp] <= wword[MACRO_A-1:0];
        wgrp_data_r[grp] <= wsrc_data;
        wgrp_lane_r[grp] <= wlane_onehot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      wen_row_r[row] <= wgrp_hit[row>>WGRP_SH]
                        && ((wrow & ROW_W'(WGRP_ROWS - 1)) == ROW_W'(row & (WGRP_ROWS - 1)));
    end
  end

  // ---------------------------------------------------------------------------
  // Forwarding of the pending write
  // ---------------------------------------------------------------------------
  // A read in the cycle after a write of its address would see the macro
  // before the write, so it takes the pending write data instead.
  logic             fwd_r;
  logic [WIDTH-1:0] fwd_data_r;

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      fwd_r      <= pend_valid_r && (pend_addr_r == i_raddr);
      fwd_data_r <= pend_data_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Read address per group of rows
  // ---------------------------------------------------------------------------
  // At READ_LATENCY 1 the row address reaches each group through an AND gate
  // with the group select. At 2 each group has its own address register,
  // loaded only by reads of its rows, and each row its own enable flop.
  logic [RGRPS-1:0]              rgrp_en;
  logic [RGRPS-1:0][MACRO_A-1:0] rgrp_addr;
  logic [ ROWS-1:0]              ren_row;
  logic [ ROWS-1:0]              macro_ren;
  logic                          macro_read;
  logic [LANES-1:0]              macro_lane;
  logic                          fwd_hit;
  logic [WIDTH-1:0]              fwd_data;
  logic [ ROWS-1:0]              rrow_hit_r;
  logic [LANES-1:0]              rlane_hit_r;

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
    logic             fwd_late_r;
    logic [WIDTH-1:0] fwd_data_late_r;

    for (genvar grp = 0; grp < RGRPS; grp++) begin : g_rgrp
      logic [MACRO_A-1:0] addr_r;

      always_ff @(posedge i_clk) begin
        if (rgrp_en[grp]) begin
          addr_r <= rword[MACRO_A-1:0];
        end
      end

      assign rgrp_addr[grp] = addr_r;
    end

    always_ff @(posedge i_clk) begin
      ren_row_r <= ren_row;
      read_r    <= i_re;
      if (i_re) begin
        lane_r <= rlane_onehot;
      end
      if (read_r) begin
        fwd_late_r      <= fwd_r;
        fwd_data_late_r <= fwd_data_r;
      end
    end

    assign macro_ren  = ren_row_r;
    assign macro_read = read_r;
    assign macro_lane = lane_r;
    assign fwd_hit    = fwd_late_r;
    assign fwd_data   = fwd_data_late_r;
  end else begin : g_raddr_gate
    for (genvar grp = 0; grp < RGRPS; grp++) begin : g_rgrp
      assign rgrp_addr[grp] = (RGRPS > 1) ? (rword[MACRO_A-1:0] & {MACRO_A{rgrp_en[grp]}})
                                          : rword[MACRO_A-1:0];
    end

    assign macro_ren  = ren_row;
    assign macro_read = i_re;
    assign macro_lane = rlane_onehot;
    assign fwd_hit    = fwd_r;
    assign fwd_data   = fwd_data_r;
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

    logic [LINE_W-1:0] wline;
    logic [LINE_W-1:0] wmask;

    // Packed words are written into their lane under the mask
    always_comb begin
      wline = '0;
      wmask = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        wline[lane*WIDTH+:WIDTH] = wgrp_data_r[WGRP];
        wmask[lane*WIDTH+:WIDTH] = (LANES > 1) ? {WIDTH{wgrp_lane_r[WGRP][lane]}} : '1;
      end
    end

    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (macro_ren[row]),
          .raddr_in (rgrp_addr[RGRP]),
          .rdata_out(rdata_rows[row][col*MACRO_W+:MACRO_W]),
          .wen_in   (wen_row_r[row]),
          .waddr_in (wgrp_addr_r[WGRP]),
          .wdata_in (wline[col*MACRO_W+:MACRO_W]),
          .wmask_in (wmask[col*MACRO_W+:MACRO_W])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [LINE_W-1:0] rline;
  logic [ WIDTH-1:0] rword_data;

  always_comb begin
    rline = '0;
    for (int unsigned row = 0; row < ROWS; row++) begin
      rline = rline | (rdata_rows[row] & {LINE_W{rrow_hit_r[row]}});
    end
    rword_data = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rword_data = rword_data | (rline[lane*WIDTH+:WIDTH] & {WIDTH{rlane_hit_r[lane]}});
    end
  end

  assign o_rdata = fwd_hit ? fwd_data : rword_data;

endmodule
