// =============================================================================
// agt_cellbuf_audit.sv : cell ownership audit and conservation counts
// =============================================================================

module agt_cellbuf_audit
  import agt_pkg::*;
#(
    parameter  int unsigned CELLS     = 8192,
    localparam int unsigned WORD_BITS = 64,
    localparam int unsigned WORDS     = CELLS / WORD_BITS,
    localparam int unsigned WADDR_W   = (WORDS > 1) ? $clog2(WORDS) : 1,
    localparam int unsigned BIT_W     = $clog2(WORD_BITS)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Allocations and writes into the free list
    input logic              i_alloc_valid,
    input logic [CELL_W-1:0] i_alloc_cell,
    input logic              i_push_valid,
    input logic [CELL_W-1:0] i_push_cell,

    // Cells held in the free list, from list write to allocation
    input logic [CELL_CNT_W-1:0] i_list_cells,

    output audit_rpt_t o_report
);

  localparam int unsigned SWEEP_W = WADDR_W + 1;

  // An owned bit is split into two parity bits, flipped by allocations in
  // the alloc bank and by list writes in the free bank, so each bank has a
  // single writer. Each bank is kept twice to give a read port for each of
  // the two events in a cycle.
  typedef enum logic [1:0] {
    COPY_ALLOC_AT_ALLOC = 2'd0,
    COPY_ALLOC_AT_PUSH  = 2'd1,
    COPY_FREE_AT_ALLOC  = 2'd2,
    COPY_FREE_AT_PUSH   = 2'd3
  } copy_e;
  localparam int unsigned NUM_COPIES = 4;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                                       sweeping_r;
  logic       [   SWEEP_W-1:0]                sweep_addr_r;

  // Read stage
  logic                                       rd_alloc_valid_r;
  logic       [    CELL_W-1:0]                rd_alloc_cell_r;
  logic                                       rd_push_valid_r;
  logic       [    CELL_W-1:0]                rd_push_cell_r;

  // Decide stage
  logic                                       dc_alloc_valid_r;
  logic       [    CELL_W-1:0]                dc_alloc_cell_r;
  logic                                       dc_push_valid_r;
  logic       [    CELL_W-1:0]                dc_push_cell_r;

  // Last bank writes, for the read made in the same cycle
  logic                                       last_alloc_we_r;
  logic       [   WADDR_W-1:0]                last_alloc_addr_r;
  logic       [ WORD_BITS-1:0]                last_alloc_word_r;
  logic                                       last_free_we_r;
  logic       [   WADDR_W-1:0]                last_free_addr_r;
  logic       [ WORD_BITS-1:0]                last_free_word_r;

  // Counts
  logic       [CELL_CNT_W-1:0]                owned_count_r;
  logic       [CELL_CNT_W-1:0]                list_d1_r;
  logic       [CELL_CNT_W-1:0]                list_d2_r;
  audit_rpt_t                                 report_r;

  // Memory ports
  logic       [NUM_COPIES-1:0]                ram_re;
  logic       [NUM_COPIES-1:0][  WADDR_W-1:0] ram_raddr;
  logic       [NUM_COPIES-1:0][WORD_BITS-1:0] ram_rdata;
  logic                                       alloc_bank_we;
  logic       [   WADDR_W-1:0]                alloc_bank_waddr;
  logic       [ WORD_BITS-1:0]                alloc_bank_wdata;
  logic                                       free_bank_we;
  logic       [   WADDR_W-1:0]                free_bank_waddr;
  logic       [ WORD_BITS-1:0]                free_bank_wdata;

  // Decide stage words and results
  logic       [   WADDR_W-1:0]                alloc_addr;
  logic       [     BIT_W-1:0]                alloc_bit;
  logic       [   WADDR_W-1:0]                push_addr;
  logic       [     BIT_W-1:0]                push_bit;
  logic       [ WORD_BITS-1:0]                alloc_at_alloc;
  logic       [ WORD_BITS-1:0]                alloc_at_push;
  logic       [ WORD_BITS-1:0]                free_at_alloc;
  logic       [ WORD_BITS-1:0]                free_at_push;
  logic                                       push_owned;
  logic                                       alloc_owned;
  logic                                       free_apply;
  logic                                       alloc_apply;
  logic                                       double_free;
  logic                                       double_alloc;

  function automatic logic [WADDR_W-1:0] word_of(input logic [CELL_W-1:0] cell_id);
    return WADDR_W'(cell_id >> BIT_W);
  endfunction

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweeping_r   <= 1'b1;
      sweep_addr_r <= '0;
    end else if (sweeping_r) begin
      sweep_addr_r <= sweep_addr_r + SWEEP_W'(1);
      if (32'(sweep_addr_r) == WORDS - 1) begin
        sweeping_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !sweeping_r;

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_alloc_valid_r <= 1'b0;
      rd_push_valid_r  <= 1'b0;
      dc_alloc_valid_r <= 1'b0;
      dc_push_valid_r  <= 1'b0;
    end else begin
      rd_alloc_valid_r <= i_alloc_valid;
      rd_push_valid_r  <= i_push_valid;
      dc_alloc_valid_r <= rd_alloc_valid_r;
      dc_push_valid_r  <= rd_push_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_alloc_cell_r <= i_alloc_cell;
    rd_push_cell_r  <= i_push_cell;
    dc_alloc_cell_r <= rd_alloc_cell_r;
    dc_push_cell_r  <= rd_push_cell_r;
  end

  always_comb begin
    ram_re                         = '0;
    ram_re[COPY_ALLOC_AT_ALLOC]    = rd_alloc_valid_r;
    ram_re[COPY_FREE_AT_ALLOC]     = rd_alloc_valid_r;
    ram_re[COPY_ALLOC_AT_PUSH]     = rd_push_valid_r;
    ram_re[COPY_FREE_AT_PUSH]      = rd_push_valid_r;
    ram_raddr[COPY_ALLOC_AT_ALLOC] = word_of(rd_alloc_cell_r);
    ram_raddr[COPY_FREE_AT_ALLOC]  = word_of(rd_alloc_cell_r);
    ram_raddr[COPY_ALLOC_AT_PUSH]  = word_of(rd_push_cell_r);
    ram_raddr[COPY_FREE_AT_PUSH]   = word_of(rd_push_cell_r);
  end

  // ---------------------------------------------------------------------------
  // Bank memories
  // ---------------------------------------------------------------------------
  for (genvar copy = 0; copy < NUM_COPIES; copy++) begin : g_copy
    localparam bit ALLOC_BANK = (copy == COPY_ALLOC_AT_ALLOC) || (copy == COPY_ALLOC_AT_PUSH);

    agt_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(WORD_BITS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_re   (ram_re[copy]),
        .i_raddr(ram_raddr[copy]),
        .o_rdata(ram_rdata[copy]),
        .i_we   (ALLOC_BANK ? alloc_bank_we : free_bank_we),
        .i_waddr(ALLOC_BANK ? alloc_bank_waddr : free_bank_waddr),
        .i_wdata(ALLOC_BANK ? alloc_bank_wdata : free_bank_wdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Decide stage
  // ---------------------------------------------------------------------------
  // A read misses the bank write made in its own cycle, so that write is
  // forwarded. Older writes are in the memory.
  assign alloc_addr = word_of(dc_alloc_cell_r);
  assign alloc_bit  = dc_alloc_cell_r[BIT_W-1:0];
  assign push_addr  = word_of(dc_push_cell_r);
  assign push_bit   = dc_push_cell_r[BIT_W-1:0];

  always_comb begin
    alloc_at_alloc = ram_rdata[COPY_ALLOC_AT_ALLOC];
    alloc_at_push  = ram_rdata[COPY_ALLOC_AT_PUSH];
    free_at_alloc  = ram_rdata[COPY_FREE_AT_ALLOC];
    free_at_push   = ram_rdata[COPY_FREE_AT_PUSH];
    if (last_alloc_we_r && last_alloc_addr_r == alloc_addr) begin
      alloc_at_alloc = last_alloc_word_r;
    end
    if (last_alloc_we_r && last_alloc_addr_r == push_addr) begin
      alloc_at_push = last_alloc_word_r;
    end
    if (last_free_we_r && last_free_addr_r == alloc_addr) begin
      free_at_alloc = last_free_word_r;
    end
    if (last_free_we_r && last_free_addr_r == push_addr) begin
      free_at_push = last_free_word_r;
    end
  end

  // The list write of a cycle is applied before its allocation.
  always_comb begin
    push_owned = alloc_at_push[push_bit] ^ free_at_push[push_bit];
    free_apply = dc_push_valid_r && push_owned;
    double_free = dc_push_valid_r && !push_owned;
    alloc_owned  = alloc_at_alloc[alloc_bit] ^ free_at_alloc[alloc_bit]
                 ^ (free_apply && (dc_push_cell_r == dc_alloc_cell_r));
    alloc_apply = dc_alloc_valid_r && !alloc_owned;
    double_alloc = dc_alloc_valid_r && alloc_owned;
  end

  // Bank writes: sweep, then the toggles of the decide stage
  always_comb begin
    if (sweeping_r) begin
      alloc_bank_we    = 1'b1;
      alloc_bank_waddr = WADDR_W'(sweep_addr_r);
      alloc_bank_wdata = '0;
      free_bank_we     = 1'b1;
      free_bank_waddr  = WADDR_W'(sweep_addr_r);
      free_bank_wdata  = '0;
    end else begin
      alloc_bank_we    = alloc_apply;
      alloc_bank_waddr = alloc_addr;
      alloc_bank_wdata = alloc_at_alloc ^ (WORD_BITS'(1) << alloc_bit);
      free_bank_we     = free_apply;
      free_bank_waddr  = push_addr;
      free_bank_wdata  = free_at_push ^ (WORD_BITS'(1) << push_bit);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_alloc_we_r <= 1'b0;
      last_free_we_r  <= 1'b0;
    end else begin
      last_alloc_we_r <= alloc_bank_we && !sweeping_r;
      last_free_we_r  <= free_bank_we && !sweeping_r;
    end
  end

  always_ff @(posedge i_clk) begin
    last_alloc_addr_r <= alloc_bank_waddr;
    last_alloc_word_r <= alloc_bank_wdata;
    last_free_addr_r  <= free_bank_waddr;
    last_free_word_r  <= free_bank_wdata;
  end

  // ---------------------------------------------------------------------------
  // Counts and report
  // ---------------------------------------------------------------------------
  // The list count is delayed to the cycle in which the owned count includes
  // the same events.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_count_r <= '0;
      list_d1_r     <= '0;
      list_d2_r     <= '0;
      report_r      <= '0;
    end else begin
      owned_count_r         <= owned_count_r + CELL_CNT_W'(alloc_apply) - CELL_CNT_W'(free_apply);
      list_d1_r             <= i_list_cells;
      list_d2_r             <= list_d1_r;
      report_r.double_free  <= double_free;
      report_r.free_cell    <= dc_push_cell_r;
      report_r.double_alloc <= double_alloc;
      report_r.alloc_cell   <= dc_alloc_cell_r;
    end
  end

  always_comb begin
    o_report             = report_r;
    o_report.list_cells  = list_d2_r;
    o_report.owned_cells = owned_count_r;
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  initial begin
    if (CELLS % WORD_BITS != 0) begin
      $error("agt_cellbuf_audit: CELLS must be a multiple of 64");
    end
  end

  // Every cell is owned at most once: allocated only while free, and written
  // back into the free list only while owned.
  ap_alloc_free_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !double_alloc);
  ap_push_owned_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !double_free);
  ap_owned_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(owned_count_r) <= CELLS);
  ap_no_event_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sweeping_r |-> !i_alloc_valid && !i_push_valid && !rd_alloc_valid_r && !rd_push_valid_r);
  ap_cell_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_alloc_valid |-> 32'(i_alloc_cell) < CELLS) and (i_push_valid |-> 32'(i_push_cell) < CELLS));
`endif

endmodule
