// =============================================================================
// agt_fifo.sv : flop FIFO with valid/ready on both sides
// =============================================================================

module agt_fifo #(
    parameter  type         T     = logic                           [7:0],
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_wr_valid,
    output logic             o_wr_ready,
    input  T                 i_wr_data,
    output logic             o_rd_valid,
    input  logic             i_rd_ready,
    output T                 o_rd_data,
    output logic [CNT_W-1:0] o_count
);

  T                 data_r   [DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic             push;
  logic             pop;

  assign o_wr_ready = (count_r != CNT_W'(DEPTH));
  assign o_rd_valid = (count_r != '0);
  assign o_rd_data  = data_r[rd_ptr_r];
  assign o_count    = count_r;
  assign push       = i_wr_valid && o_wr_ready;
  assign pop        = o_rd_valid && i_rd_ready;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  // Storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      data_r[wr_ptr_r] <= i_wr_data;
    end
  end

  // Pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= ptr_inc(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= ptr_inc(rd_ptr_r);
      end
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

`ifndef SYNTHESIS
  ap_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);
  ap_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && !o_wr_ready |=> i_wr_valid);
`endif

endmodule
