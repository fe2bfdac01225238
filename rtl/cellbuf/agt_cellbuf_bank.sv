// =============================================================================
// agt_cellbuf_bank.sv : one cell data bank with its write skid FIFO
// =============================================================================

module agt_cellbuf_bank
  import agt_pkg::*;
#(
    parameter  int unsigned CELLS      = 8192,
    parameter  int unsigned SKID_DEPTH = 4,
    localparam int unsigned ADDR_W     = $clog2(CELLS),
    localparam int unsigned SKID_CNT_W = $clog2(SKID_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read, data in the second cycle after i_rd
    input  logic              i_rd,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [DATA_W-1:0] o_rd_data,

    // Write
    input logic                i_wr,
    input logic [  ADDR_W-1:0] i_wr_addr,
    input logic [WR_SEQ_W-1:0] i_wr_seq,
    input logic [  DATA_W-1:0] i_wr_data,

    // Skid state
    output logic                o_skid_room,
    output logic                o_skid_valid,
    output logic [WR_SEQ_W-1:0] o_skid_seq
);

  typedef struct packed {
    logic [ADDR_W-1:0]   addr;
    logic [WR_SEQ_W-1:0] seq;
    logic [DATA_W-1:0]   data;
  } skid_entry_t;

  skid_entry_t                  skid_in;
  skid_entry_t                  skid_head;
  logic                         skid_push;
  logic                         skid_pop;
  logic                         skid_valid;
  logic                         skid_ready;
  logic        [SKID_CNT_W-1:0] skid_count;
  logic                         direct;
  logic                         ram_req;
  logic                         ram_we;
  logic        [    ADDR_W-1:0] ram_addr;
  logic        [    DATA_W-1:0] ram_wdata;

  // ---------------------------------------------------------------------------
  // Bank port
  // ---------------------------------------------------------------------------
  // A read always wins. Otherwise the oldest skid entry is written, and a new
  // write goes straight to the bank only when the skid FIFO is empty, so the
  // bank sees its writes in arrival order. The RAM registers every access
  // per group of macros, so a write reaches the macros one cycle after its
  // request and a read returns its data two cycles after.
  assign skid_pop  = !i_rd && skid_valid;
  assign direct    = !i_rd && !skid_valid && i_wr;
  assign skid_push = i_wr && !direct;

  assign ram_req   = i_rd || skid_pop || direct;
  assign ram_we    = !i_rd;
  assign ram_addr  = i_rd ? i_rd_addr : (skid_valid ? skid_head.addr : i_wr_addr);
  assign ram_wdata = skid_valid ? skid_head.data : i_wr_data;

  agt_ram_1p #(
      .DEPTH       (CELLS),
      .WIDTH       (DATA_W),
      .READ_LATENCY(2)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (ram_req),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(o_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Skid FIFO
  // ---------------------------------------------------------------------------
  assign skid_in.addr = i_wr_addr;
  assign skid_in.seq  = i_wr_seq;
  assign skid_in.data = i_wr_data;

  agt_fifo #(
      .T    (skid_entry_t),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(skid_push),
      .o_wr_ready(skid_ready),
      .i_wr_data (skid_in),
      .o_rd_valid(skid_valid),
      .i_rd_ready(skid_pop),
      .o_rd_data (skid_head),
      .o_count   (skid_count)
  );

  assign o_skid_room  = skid_ready;
  assign o_skid_valid = skid_valid;
  assign o_skid_seq   = skid_head.seq;

`ifndef SYNTHESIS
  ap_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_push |-> skid_ready);
  ap_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_rd, skid_pop, direct}));
  ap_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid && !i_rd |-> skid_pop);
  ap_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(skid_count) <= SKID_DEPTH);
`endif

endmodule
