// =============================================================================
// agt_ram_1r1w_macro.sv : 1R1W RAM tiled from ASAP7 register files
// =============================================================================

module agt_ram_1r1w_macro #(
    parameter  int unsigned DEPTH        = 16384,
    parameter  int unsigned WIDTH        = 40,
    parameter  int unsigned READ_LATENCY = 1,
    parameter  int unsigned LANES        = 1,
    parameter  int unsigned WGRP_ROWS    = 1,
    parameter  int unsigned RGRP_ROWS    = 1,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned HELD_W       = ADDR_W - $clog2(LANES)
) (
    input  logic                   i_clk,
    input  logic                   i_re,
    input  logic [     ADDR_W-1:0] i_raddr,
    input  logic                   i_read_skip,
    output logic [      WIDTH-1:0] o_rdata,
    input  logic                   i_we,
    input  logic [     ADDR_W-1:0] i_waddr,
    input  logic [      WIDTH-1:0] i_wdata,
    input  logic                   i_cur_write,
    input  logic                   i_held_write,
    input  logic [     HELD_W-1:0] i_held_word,
    input  logic [LANES*WIDTH-1:0] i_held_line,
    input  logic [      LANES-1:0] i_held_mask
);

  // ---------------------------------------------------------------------------
  // Shape
  // ---------------------------------------------------------------------------
  // The lane count and the row groups come from agt_ram_1r1w, which also
  // schedules the writes on the same mapping.
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_D = 128;
  localparam int unsigned MACRO_A = 7;

  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned WORDS = (DEPTH + LANES - 1) / LANES;
  localparam int unsigned ROWS = (WORDS + MACRO_D - 1) / MACRO_D;
  localparam int unsigned COLS = (LANES * WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned LINE_W = COLS * MACRO_W;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WORD_W = ROW_W + MACRO_A;
  localparam int unsigned WGRPS = (ROWS + WGRP_ROWS - 1) / WGRP_ROWS;
  localparam int unsigned WGRP_SH = $clog2(WGRP_ROWS);
  localparam int unsigned RGRPS = (ROWS + RGRP_ROWS - 1) / RGRP_ROWS;
  localparam int unsigned RGRP_SH = $clog2(RGRP_ROWS);

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------
  logic [LANE_W-1:0] rlane;
  logic [WORD_W-1:0] rword;
  logic [ ROW_W-1:0] rrow;
  logic [WORD_W-1:0] wword;
  logic [ ROW_W-1:0] wrow;
  logic [WORD_W-1:0] hword;
  logic [ ROW_W-1:0] hrow;
  logic [ LANES-1:0] wlane_onehot;
  logic [ LANES-1:0] rlane_onehot;

  assign rlane = (LANES > 1) ? LANE_W'(i_raddr) : '0;
  assign rword = WORD_W'(i_raddr >> $clog2(LANES));
  assign rrow  = (ROWS > 1) ? ROW_W'(rword >> MACRO_A) : '0;
  assign wword = WORD_W'(i_waddr >> $clog2(LANES));
  assign wrow  = (ROWS > 1) ? ROW_W'(wword >> MACRO_A) : '0;
  assign hword = WORD_W'(i_held_word);
  assign hrow  = (ROWS > 1) ? ROW_W'(hword >> MACRO_A) : '0;

  always_comb begin
    wlane_onehot = '0;
    rlane_onehot = '0;
    wlane_onehot[(LANES>1)?LANE_W'(i_waddr) : 0] = 1'b1;
    rlane_onehot[rlane] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Write registers per group of rows
  // ---------------------------------------------------------------------------
  // The staged write is registered here and reaches the macros one cycle
  // later, so that no write net spans the array. It is written only with
  // i_cur_write, which is low when a read of its macro word meets it. The
  // registers have no reset: at the first edge after power-up they may write
  // one random word, which is no different from the random contents of the
  // array. Every user writes a word before it reads it.
  logic [WGRPS-1:0]              wgrp_hit;
  logic [ ROWS-1:0]              wen_row_r;
  logic [WGRPS-1:0][MACRO_A-1:0] wgrp_addr_r;
  logic [WGRPS-1:0][  WIDTH-1:0] wgrp_data_r;
  logic [WGRPS-1:0][  LANES-1:0] wgrp_lane_r;

  for (genvar grp = 0; grp < WGRPS; grp++) begin : g_wgrp
    assign wgrp_hit[grp] = i_we && ((32'(wrow) >> WGRP_SH) == grp);

    always_ff @(posedge i_clk) begin
      if (wgrp_hit[grp]) begin
        wgrp_addr_r[grp] <= wword[MACRO_A-1:0];
        wgrp_data_r[grp] <= i_wdata;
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
  // Write select per group of rows
  // ---------------------------------------------------------------------------
  // A group writes the held entry when the schedule picks it, and otherwise
  // its own registers. The held entry comes from flops in the wrapper, and
  // only its group select depends on the read of the cycle.
  logic [WGRPS-1:0]              use_held;
  logic [WGRPS-1:0][MACRO_A-1:0] grp_addr;
  logic [WGRPS-1:0][ LINE_W-1:0] grp_line;
  logic [WGRPS-1:0][ LINE_W-1:0] grp_mask;

  for (genvar grp = 0; grp < WGRPS; grp++) begin : g_wsel
    logic [ LANES-1:0] lane;
    logic [LINE_W-1:0] own_line;

    assign use_held[grp] = i_held_write && ((32'(hrow) >> WGRP_SH) == grp);
    assign grp_addr[grp] = use_held[grp] ? hword[MACRO_A-1:0] : wgrp_addr_r[grp];
    assign lane          = use_held[grp] ? i_held_mask : wgrp_lane_r[grp];

    // Packed words are written into their lane under the mask, which is
    // selected as lane bits before it is spread over the data bits.
    always_comb begin
      own_line      = '0;
      grp_mask[grp] = '0;
      for (int unsigned idx = 0; idx < LANES; idx++) begin
        own_line[idx*WIDTH+:WIDTH]      = wgrp_data_r[grp];
        grp_mask[grp][idx*WIDTH+:WIDTH] = (LANES > 1) ? {WIDTH{lane[idx]}} : '1;
      end
    end

    assign grp_line[grp] = use_held[grp] ? LINE_W'(i_held_line) : own_line;
  end

  // ---------------------------------------------------------------------------
  // Read address per group of rows
  // ---------------------------------------------------------------------------
  // At READ_LATENCY 1 the row address reaches each group through an AND gate
  // with the group select. At 2 each group has its own address register,
  // loaded only by reads of its rows, and each row its own enable flop. An
  // unpacked array drops the read with i_read_skip when its data is
  // forwarded.
  logic [RGRPS-1:0]              rgrp_en;
  logic [RGRPS-1:0][MACRO_A-1:0] rgrp_addr;
  logic [ ROWS-1:0]              ren_row;
  logic [ ROWS-1:0]              macro_ren;
  logic                          macro_read;
  logic [LANES-1:0]              macro_lane;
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
    end

    assign macro_ren  = ren_row_r & {ROWS{!i_read_skip}};
    assign macro_read = read_r;
    assign macro_lane = lane_r;
  end else begin : g_raddr_gate
    for (genvar grp = 0; grp < RGRPS; grp++) begin : g_rgrp
      assign rgrp_addr[grp] = (RGRPS > 1) ? (rword[MACRO_A-1:0] & {MACRO_A{rgrp_en[grp]}})
                                          : rword[MACRO_A-1:0];
    end

    assign macro_ren  = ren_row & {ROWS{!i_read_skip}};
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

    logic wen;

    assign wen = (wen_row_r[row] && i_cur_write) || (i_held_write && (32'(hrow) == row));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (macro_ren[row]),
          .raddr_in (rgrp_addr[RGRP]),
          .rdata_out(rdata_rows[row][col*MACRO_W+:MACRO_W]),
          .wen_in   (wen),
          .waddr_in (grp_addr[WGRP]),
          .wdata_in (grp_line[WGRP][col*MACRO_W+:MACRO_W]),
          .wmask_in (grp_mask[WGRP][col*MACRO_W+:MACRO_W])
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

endmodule
