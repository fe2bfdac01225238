// =============================================================================
// agt_csr_cnt_bank.sv : counter bank with one shared adder
// =============================================================================

module agt_csr_cnt_bank #(
    parameter  int unsigned N     = 8,
    parameter  int unsigned CNT_W = 48,
    parameter  int unsigned INC_W = 1,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic [IDX_W-1:0]            i_index,
    input  logic [INC_W-1:0]            i_inc,
    output logic [    N-1:0][CNT_W-1:0] o_count
);

  logic [    N-1:0][CNT_W-1:0] count_r;
  logic [CNT_W-1:0]            sum;

  // One counter moves per cycle, so one adder serves the bank. Counters wrap.
  assign sum = count_r[i_index] + CNT_W'(i_inc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_valid) begin
      count_r[i_index] <= sum;
    end
  end

  assign o_count = count_r;

`ifndef SYNTHESIS
  ap_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> 32'(i_index) < N);
`endif

endmodule
