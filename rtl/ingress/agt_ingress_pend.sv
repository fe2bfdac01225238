// =============================================================================
// agt_ingress_pend.sv : admission requests awaiting their first beat's write
// =============================================================================

module agt_ingress_pend
  import agt_pkg::*;
#(
    parameter  int unsigned DEPTH = 6,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request merged
    input logic              i_push,
    input logic [FLOW_W-1:0] i_push_flow,

    // Response from admission
    input logic     i_rsp_valid,
    input adm_rsp_t i_rsp,

    // Oldest request
    output logic     o_head_valid,
    output adm_rsp_t o_head_rsp,
    input  logic     i_pop,

    // Flush query
    input  logic [FLOW_W-1:0] i_query_flow,
    output logic              o_query_hit
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  logic     [DEPTH-1:0]             valid_r;
  logic     [DEPTH-1:0]             answered_r;
  logic     [DEPTH-1:0][FLOW_W-1:0] flow_r;
  adm_rsp_t [DEPTH-1:0]             rsp_r;
  logic     [PTR_W-1:0]             wr_ptr_r;
  logic     [PTR_W-1:0]             rsp_ptr_r;
  logic     [PTR_W-1:0]             rd_ptr_r;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      answered_r <= '0;
      wr_ptr_r   <= '0;
      rsp_ptr_r  <= '0;
      rd_ptr_r   <= '0;
    end else begin
      if (i_push) begin
        valid_r[wr_ptr_r]    <= 1'b1;
        answered_r[wr_ptr_r] <= 1'b0;
        wr_ptr_r             <= ptr_inc(wr_ptr_r);
      end
      if (i_rsp_valid) begin
        answered_r[rsp_ptr_r] <= 1'b1;
        rsp_ptr_r             <= ptr_inc(rsp_ptr_r);
      end
      if (i_pop) begin
        valid_r[rd_ptr_r] <= 1'b0;
        rd_ptr_r          <= ptr_inc(rd_ptr_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      flow_r[wr_ptr_r] <= i_push_flow;
    end
    if (i_rsp_valid) begin
      rsp_r[rsp_ptr_r] <= i_rsp;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_head_valid = valid_r[rd_ptr_r] && answered_r[rd_ptr_r];
  assign o_head_rsp   = rsp_r[rd_ptr_r];

  always_comb begin
    o_query_hit = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      o_query_hit = o_query_hit || (valid_r[e] && (flow_r[e] == i_query_flow));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_push_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !valid_r[wr_ptr_r]);
  ap_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_valid |-> valid_r[rsp_ptr_r] && !answered_r[rsp_ptr_r]);
  ap_pop_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);
`endif

endmodule
