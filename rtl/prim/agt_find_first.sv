// =============================================================================
// agt_find_first.sv : lowest set bit of a vector
// =============================================================================

module agt_find_first #(
    parameter int unsigned N = 16,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_vec,
    output logic             o_found,
    output logic [IDX_W-1:0] o_idx,
    output logic [    N-1:0] o_onehot
);

  // Isolate the lowest set bit, then encode it
  assign o_onehot = i_vec & (~i_vec + N'(1));
  assign o_found  = |i_vec;

  always_comb begin
    o_idx = '0;
    for (int unsigned bit_idx = 0; bit_idx < N; bit_idx++) begin
      if (o_onehot[bit_idx]) begin
        o_idx = o_idx | IDX_W'(bit_idx);
      end
    end
  end

endmodule
