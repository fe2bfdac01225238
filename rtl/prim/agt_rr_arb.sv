// =============================================================================
// agt_rr_arb.sv : round-robin arbiter
// =============================================================================

module agt_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic             o_valid,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_grant_idx
);

  // The requester after the last one granted has the highest priority. The
  // pointer moves only when the grant is used (i_advance).
  logic [IDX_W-1:0] last_r;

  always_comb begin
    o_valid     = 1'b0;
    o_grant     = '0;
    o_grant_idx = '0;
    for (int unsigned step = 1; step <= N; step++) begin
      logic [IDX_W-1:0] idx;
      idx = IDX_W'((32'(last_r) + step) % N);
      if (!o_valid && i_req[idx]) begin
        o_valid     = 1'b1;
        o_grant_idx = IDX_W'(idx);
      end
    end
    if (o_valid) begin
      o_grant[o_grant_idx] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= IDX_W'(N - 1);
    end else if (i_advance && o_valid) begin
      last_r <= o_grant_idx;
    end
  end

`ifndef SYNTHESIS
  ap_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  ap_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
`endif

endmodule
