// =============================================================================
// agt_cellbuf_freelist.sv : free cell FIFO with allocation prefetch
// =============================================================================

module agt_cellbuf_freelist
  import agt_pkg::*;
#(
    parameter int unsigned CELLS    = 8192,
    parameter int unsigned PF_DEPTH = 16,
    localparam int unsigned ADDR_W  = $clog2(CELLS),
    localparam int unsigned CNT_W   = $clog2(CELLS + 1),
    localparam int unsigned PF_CNT_W = $clog2(PF_DEPTH + 1)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Allocation
    output logic              o_alloc_valid,
    output logic [CELL_W-1:0] o_alloc_cell,
    input  logic              i_alloc_take,

    // Egress frees, held back until the last read has returned
    input logic              i_free_valid,
    input logic [CELL_W-1:0] i_free_cell,

    // Walker frees, in slots the egress frees leave idle
    input  logic              i_walk_valid,
    input  logic [CELL_W-1:0] i_walk_cell,
    output logic              o_walk_ready,

    // Audit taps: list writes and cells held in the list
    output logic                  o_push_valid,
    output logic [    CELL_W-1:0] o_push_cell,
    output logic [CELL_CNT_W-1:0] o_list_cells,

    // Status
    output logic [CELL_CNT_W-1:0] o_free_count,
    output logic                  o_ecc_corr,
    output logic                  o_ecc_fatal,

    // Error injection and capture
    input  ecc_inject_t i_ecc_inject,
    output logic        o_injected,
    output ecc_capt_t   o_ecc_capt
);

  localparam int unsigned CODE_W = agt_secded_pkg::code_bits(CELL_W);
  localparam int unsigned PAR_W = agt_secded_pkg::par_bits(CELL_W);
  localparam int unsigned FREE_DELAY = CB_RD_LAT;

  // Sweep state
  logic                                   init_done_r;
  logic      [    ADDR_W-1:0]             init_cell_r;

  // Free delay line
  logic      [FREE_DELAY-1:0]             delay_valid_r;
  logic      [FREE_DELAY-1:0][CELL_W-1:0] delay_cell_r;

  // List memory
  logic      [    ADDR_W-1:0]             wr_ptr_r;
  logic      [    ADDR_W-1:0]             rd_ptr_r;
  logic      [     CNT_W-1:0]             list_count_r;
  logic                                   list_we;
  logic      [    CELL_W-1:0]             list_wcell;
  logic      [    CODE_W-1:0]             list_wcode;
  logic      [    CODE_W-1:0]             list_wcode_inj;
  logic                                   list_re;
  logic      [    CODE_W-1:0]             list_rcode;
  logic                                   rd_pending_r;
  logic      [    ADDR_W-1:0]             rd_addr_r;
  logic      [     PAR_W-1:0]             rd_syndrome;
  logic      [    CELL_W-1:0]             rd_cell;
  logic                                   rd_corrected;
  logic                                   rd_uncorr;
  logic                                   walk_take;
  logic                                   egress_take;

  // Prefetch
  logic                                   pf_push;
  logic                                   pf_room;
  logic      [  PF_CNT_W-1:0]             pf_count;
  logic                                   pf_valid;
  logic                                   alloc;

  // Status
  logic      [CELL_CNT_W-1:0]             free_count_r;
  ecc_capt_t                              capt_r;

  function automatic logic [ADDR_W-1:0] ptr_inc(input logic [ADDR_W-1:0] ptr);
    return (32'(ptr) == CELLS - 1) ? '0 : ptr + ADDR_W'(1);
  endfunction

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_cell_r <= '0;
    end else if (!init_done_r) begin
      init_cell_r <= init_cell_r + ADDR_W'(1);
      if (32'(init_cell_r) == CELLS - 1) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------------
  // Egress free delay
  // ---------------------------------------------------------------------------
  // A freed cell reaches the list CB_RD_LAT cycles after the free, when the
  // read of its last beat has returned its data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_valid_r <= '0;
    end else begin
      delay_valid_r <= {delay_valid_r[FREE_DELAY-2:0], i_free_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    delay_cell_r <= {delay_cell_r[FREE_DELAY-2:0], i_free_cell};
  end

  // ---------------------------------------------------------------------------
  // List write port
  // ---------------------------------------------------------------------------
  // Priority: sweep, delayed egress free, walker.
  assign egress_take  = delay_valid_r[FREE_DELAY-1];
  assign o_walk_ready = init_done_r && !egress_take;
  assign walk_take    = i_walk_valid && o_walk_ready;
  assign list_we      = !init_done_r || egress_take || walk_take;

  always_comb begin
    if (!init_done_r) begin
      list_wcell = CELL_W'(init_cell_r);
    end else if (egress_take) begin
      list_wcell = delay_cell_r[FREE_DELAY-1];
    end else begin
      list_wcell = i_walk_cell;
    end
  end

  agt_secded_enc #(
      .DATA_W(CELL_W)
  ) u_enc (
      .i_data(list_wcell),
      .o_code(list_wcode)
  );

  agt_secded_inject #(
      .CODE_W(CODE_W),
      .MEM   (MEM_FREE_LIST)
  ) u_inject (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_inject (i_ecc_inject),
      .i_we     (list_we && init_done_r),
      .i_code   (list_wcode),
      .o_code   (list_wcode_inj),
      .o_applied(o_injected)
  );

  assign o_push_valid = list_we && init_done_r;
  assign o_push_cell = list_wcell;

  // ---------------------------------------------------------------------------
  // List read port
  // ---------------------------------------------------------------------------
  // Refill the prefetch while it has room for the entry in flight as well.
  assign list_re = (list_count_r != '0) && (32'(pf_count) + 32'(rd_pending_r) < PF_DEPTH);

  agt_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CODE_W)
  ) u_list_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (list_re),
      .i_raddr(rd_ptr_r),
      .o_rdata(list_rcode),
      .i_we   (list_we),
      .i_waddr(wr_ptr_r),
      .i_wdata(list_wcode_inj)
  );

  agt_secded_dec #(
      .DATA_W(CELL_W)
  ) u_dec (
      .i_code         (list_rcode),
      .o_data         (rd_cell),
      .o_corrected    (rd_corrected),
      .o_uncorrectable(rd_uncorr),
      .o_syndrome     (rd_syndrome)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      list_count_r <= '0;
      rd_pending_r <= 1'b0;
    end else begin
      if (list_we) begin
        wr_ptr_r <= ptr_inc(wr_ptr_r);
      end
      if (list_re) begin
        rd_ptr_r <= ptr_inc(rd_ptr_r);
      end
      list_count_r <= list_count_r + CNT_W'(list_we) - CNT_W'(list_re);
      rd_pending_r <= list_re;
    end
  end

  always_ff @(posedge i_clk) begin
    if (list_re) begin
      rd_addr_r <= rd_ptr_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch
  // ---------------------------------------------------------------------------
  // An entry with an uncorrectable error is dropped, because its cell id
  // cannot be trusted.
  assign pf_push       = rd_pending_r && !rd_uncorr;
  assign o_alloc_valid = init_done_r && pf_valid;
  assign alloc         = o_alloc_valid && i_alloc_take;

  agt_fifo #(
      .T    (logic [CELL_W-1:0]),
      .DEPTH(PF_DEPTH)
  ) u_prefetch (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(pf_push),
      .o_wr_ready(pf_room),
      .i_wr_data (rd_cell),
      .o_rd_valid(pf_valid),
      .i_rd_ready(alloc),
      .o_rd_data (o_alloc_cell),
      .o_count   (pf_count)
  );

  // Cells from their list write to their allocation
  assign o_list_cells = CELL_CNT_W'(list_count_r) + CELL_CNT_W'(rd_pending_r) + CELL_CNT_W'(pf_count);

  // ---------------------------------------------------------------------------
  // Free count and ECC status
  // ---------------------------------------------------------------------------
  // Counts cells from their free (or sweep write) to their allocation, so the
  // delay line and the prefetch are included.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r <= '0;
      capt_r       <= '0;
    end else begin
      free_count_r <= free_count_r
                    + CELL_CNT_W'(!init_done_r)
                    + CELL_CNT_W'(i_free_valid)
                    + CELL_CNT_W'(walk_take)
                    - CELL_CNT_W'(alloc)
                    - CELL_CNT_W'(rd_pending_r && rd_uncorr);
      capt_r.corr <= rd_pending_r && rd_corrected;
      capt_r.fatal <= rd_pending_r && rd_uncorr;
      capt_r.addr <= ECC_ADDR_W'(rd_addr_r);
      capt_r.syndrome <= ECC_SYND_W'(rd_syndrome);
    end
  end

  assign o_free_count = free_count_r;
  assign o_ecc_corr   = capt_r.corr;
  assign o_ecc_fatal  = capt_r.fatal;
  assign o_ecc_capt   = capt_r;

`ifndef SYNTHESIS
  ap_pf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_push |-> pf_room);
  ap_alloc_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_take |-> o_alloc_valid);
  ap_list_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    list_we |-> (32'(list_count_r) < CELLS) || list_re);
  ap_list_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(list_count_r) <= CELLS);
  ap_same_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    list_we && list_re |-> wr_ptr_r != rd_ptr_r);
  ap_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(free_count_r) <= CELLS);
  ap_no_free_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !init_done_r |-> !i_free_valid && !i_walk_valid);
  ap_walk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_valid && !o_walk_ready |=> i_walk_valid && $stable(
      i_walk_cell
  ));
`endif

endmodule
