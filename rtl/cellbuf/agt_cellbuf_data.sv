// =============================================================================
// agt_cellbuf_data.sv : striped cell data banks and write numbering
// =============================================================================

module agt_cellbuf_data
  import agt_pkg::*;
#(
    parameter  int unsigned CELLS      = 8192,
    parameter  int unsigned SKID_DEPTH = 4,
    localparam int unsigned ADDR_W     = $clog2(CELLS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Writes
    input  logic                  i_wr_valid,
    input  cb_wr_t                i_wr,
    output logic                  o_wr_ready,
    output logic   [WR_SEQ_W-1:0] o_wr_done_seq,

    // Reads
    input  logic                i_rd_valid,
    input  cb_rd_t              i_rd,
    output logic                o_rd_valid,
    output logic   [DATA_W-1:0] o_rd_data
);

  localparam int unsigned BANKS = CELL_BEATS;

  logic [BEAT_SEL_W-1:0]               rd_bank;
  logic [BEAT_SEL_W-1:0]               wr_bank;
  logic                                wr_accept;
  logic [     BANKS-1:0]               bank_rd;
  logic [     BANKS-1:0]               bank_wr;
  logic [     BANKS-1:0][  DATA_W-1:0] bank_rdata;
  logic [     BANKS-1:0]               skid_room;
  logic [     BANKS-1:0]               skid_valid;
  logic [     BANKS-1:0][WR_SEQ_W-1:0] skid_seq;
  logic [     BANKS-1:0][WR_SEQ_W-1:0] skid_age;
  logic [           1:0][WR_SEQ_W-1:0] pair_age;
  logic [  WR_SEQ_W-1:0]               oldest_age;

  logic                                rd_valid_d1_r;
  logic [BEAT_SEL_W-1:0]               rd_bank_d1_r;
  logic                                rd_valid_d2_r;
  logic [BEAT_SEL_W-1:0]               rd_bank_d2_r;
  logic [  WR_SEQ_W-1:0]               wr_seq_r;
  logic [  WR_SEQ_W-1:0]               done_seq_r;

  // ---------------------------------------------------------------------------
  // Bank select
  // ---------------------------------------------------------------------------
  // Beat b of cell c is held in bank (b + c) mod 4 at address c.
  assign rd_bank    = i_rd.beat + i_rd.cell_id[BEAT_SEL_W-1:0];
  assign wr_bank    = i_wr.beat + i_wr.cell_id[BEAT_SEL_W-1:0];

  assign o_wr_ready = i_enable && (&skid_room);
  assign wr_accept  = i_wr_valid && o_wr_ready;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_rd[bank] = i_rd_valid && (rd_bank == BEAT_SEL_W'(bank));
      bank_wr[bank] = wr_accept && (wr_bank == BEAT_SEL_W'(bank));
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    agt_cellbuf_bank #(
        .CELLS     (CELLS),
        .SKID_DEPTH(SKID_DEPTH)
    ) u_bank (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_rd        (bank_rd[bank]),
        .i_rd_addr   (ADDR_W'(i_rd.cell_id)),
        .o_rd_data   (bank_rdata[bank]),
        .i_wr        (bank_wr[bank]),
        .i_wr_addr   (ADDR_W'(i_wr.cell_id)),
        .i_wr_seq    (wr_seq_r),
        .i_wr_data   (i_wr.data),
        .o_skid_room (skid_room[bank]),
        .o_skid_valid(skid_valid[bank]),
        .o_skid_seq  (skid_seq[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Read data pipeline
  // ---------------------------------------------------------------------------
  // The banks return a read two cycles after the request, so the bank data
  // is selected in that cycle and leaves without a further register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_d1_r <= 1'b0;
      rd_valid_d2_r <= 1'b0;
    end else begin
      rd_valid_d1_r <= i_rd_valid;
      rd_valid_d2_r <= rd_valid_d1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_bank_d1_r <= rd_bank;
    rd_bank_d2_r <= rd_bank_d1_r;
  end

  assign o_rd_valid = rd_valid_d2_r;
  assign o_rd_data  = bank_rdata[rd_bank_d2_r];

  // ---------------------------------------------------------------------------
  // Write numbering
  // ---------------------------------------------------------------------------
  // The oldest pending write is the skid head furthest behind the next number.
  // Ages are taken from wr_seq_r so that wrap needs no serial compare, and an
  // empty FIFO has age 0. The result is registered, so o_wr_done_seq trails
  // the bank writes by one cycle and never runs ahead of them.
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      skid_age[bank] = skid_valid[bank] ? (wr_seq_r - skid_seq[bank]) : '0;
    end
    for (int unsigned pair = 0; pair < 2; pair++) begin
      pair_age[pair] = (skid_age[2*pair] > skid_age[2*pair+1]) ? skid_age[2*pair]
                                                                : skid_age[2*pair+1];
    end
    oldest_age = (pair_age[0] > pair_age[1]) ? pair_age[0] : pair_age[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_seq_r   <= '0;
      done_seq_r <= '0;
    end else begin
      wr_seq_r   <= wr_seq_r + WR_SEQ_W'(wr_accept);
      done_seq_r <= wr_seq_r - oldest_age;
    end
  end

  assign o_wr_done_seq = done_seq_r;

`ifndef SYNTHESIS
  ap_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && !o_wr_ready |=> i_wr_valid && $stable(
      i_wr
  ));
  ap_done_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !serial_lt(
      32'(wr_seq_r) << 16, 32'(done_seq_r) << 16
  ));
  ap_done_mono :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> !serial_lt(
      32'(done_seq_r) << 16, 32'($past(done_seq_r)) << 16
  ));
`endif

endmodule
