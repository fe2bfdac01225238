// =============================================================================
// agt_cellbuf_links.sv : cell-link memory with SECDED
// =============================================================================

module agt_cellbuf_links
  import agt_pkg::*;
#(
    parameter  int unsigned CELLS  = 8192,
    localparam int unsigned ADDR_W = $clog2(CELLS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Link write
    input logic     i_link_wr_valid,
    input cb_link_t i_link_wr,

    // Egress read, first priority
    input  logic              i_link_rd_valid,
    input  logic [CELL_W-1:0] i_link_rd_cell,
    output logic              o_link_rd_valid,
    output logic [CELL_W-1:0] o_link_rd_next,
    output logic              o_link_rd_uncorr,

    // Walker read, in cycles without an egress read
    input  logic              i_walk_rd_valid,
    input  logic [ADDR_W-1:0] i_walk_rd_cell,
    output logic              o_walk_rd_ready,
    output logic              o_walk_res_valid,

    // Status
    output logic o_ecc_corr,
    output logic o_ecc_fatal,

    // Error injection and capture
    input  ecc_inject_t i_ecc_inject,
    output logic        o_injected,
    output ecc_capt_t   o_ecc_capt
);

  localparam int unsigned CODE_W = agt_secded_pkg::code_bits(CELL_W);
  localparam int unsigned PAR_W = agt_secded_pkg::par_bits(CELL_W);

  logic      [CODE_W-1:0] wr_code;
  logic      [CODE_W-1:0] wr_code_inj;
  logic                   ram_re;
  logic      [ADDR_W-1:0] ram_raddr;
  logic      [CODE_W-1:0] ram_rcode;
  logic      [CELL_W-1:0] dec_next;
  logic                   dec_corrected;
  logic                   dec_uncorr;
  logic      [ PAR_W-1:0] dec_syndrome;
  logic      [ADDR_W-1:0] raddr_d1_r;

  logic                   egress_d1_r;
  logic                   walk_d1_r;
  logic                   egress_d2_r;
  logic                   walk_d2_r;
  logic      [CELL_W-1:0] next_d2_r;
  logic                   uncorr_d2_r;
  ecc_capt_t              capt_r;

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------
  agt_secded_enc #(
      .DATA_W(CELL_W)
  ) u_enc (
      .i_data(i_link_wr.next),
      .o_code(wr_code)
  );

  agt_secded_inject #(
      .CODE_W(CODE_W),
      .MEM   (MEM_CELL_LINK)
  ) u_inject (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_inject (i_ecc_inject),
      .i_we     (i_link_wr_valid),
      .i_code   (wr_code),
      .o_code   (wr_code_inj),
      .o_applied(o_injected)
  );

  assign o_walk_rd_ready = !i_link_rd_valid;
  assign ram_re          = i_link_rd_valid || i_walk_rd_valid;
  assign ram_raddr       = i_link_rd_valid ? ADDR_W'(i_link_rd_cell) : i_walk_rd_cell;

  agt_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CODE_W)
  ) u_link_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rcode),
      .i_we   (i_link_wr_valid),
      .i_waddr(ADDR_W'(i_link_wr.cell_id)),
      .i_wdata(wr_code_inj)
  );

  // ---------------------------------------------------------------------------
  // Decode and result register
  // ---------------------------------------------------------------------------
  agt_secded_dec #(
      .DATA_W(CELL_W)
  ) u_dec (
      .i_code         (ram_rcode),
      .o_data         (dec_next),
      .o_corrected    (dec_corrected),
      .o_uncorrectable(dec_uncorr),
      .o_syndrome     (dec_syndrome)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      egress_d1_r <= 1'b0;
      walk_d1_r   <= 1'b0;
      egress_d2_r <= 1'b0;
      walk_d2_r   <= 1'b0;
      uncorr_d2_r <= 1'b0;
      capt_r      <= '0;
    end else begin
      egress_d1_r     <= i_link_rd_valid;
      walk_d1_r       <= i_walk_rd_valid && !i_link_rd_valid;
      egress_d2_r     <= egress_d1_r;
      walk_d2_r       <= walk_d1_r;
      capt_r.corr     <= (egress_d1_r || walk_d1_r) && dec_corrected;
      capt_r.fatal    <= (egress_d1_r || walk_d1_r) && dec_uncorr;
      capt_r.addr     <= ECC_ADDR_W'(raddr_d1_r);
      capt_r.syndrome <= ECC_SYND_W'(dec_syndrome);
      if (egress_d1_r || walk_d1_r) begin
        uncorr_d2_r <= dec_uncorr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_re) begin
      raddr_d1_r <= ram_raddr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (egress_d1_r || walk_d1_r) begin
      next_d2_r <= dec_next;
    end
  end

  assign o_link_rd_valid  = egress_d2_r;
  assign o_link_rd_next   = next_d2_r;
  assign o_link_rd_uncorr = uncorr_d2_r;
  assign o_walk_res_valid = walk_d2_r;
  assign o_ecc_corr       = capt_r.corr;
  assign o_ecc_fatal      = capt_r.fatal;
  assign o_ecc_capt       = capt_r;

`ifndef SYNTHESIS
  ap_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(egress_d2_r && walk_d2_r));
  ap_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_link_rd_valid |-> 32'(i_link_rd_cell) < CELLS);
  ap_wr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_link_wr_valid |-> 32'(i_link_wr.cell_id) < CELLS && 32'(i_link_wr.next) < CELLS);
`endif

endmodule
