// =============================================================================
// agt_secded_pkg.sv : SECDED code sizes
// =============================================================================

package agt_secded_pkg;

  // Hamming check bits for a data width, not counting the overall parity
  function automatic int unsigned par_bits(input int unsigned data_w);
    int unsigned par;
    par = 1;
    while ((1 << par) < data_w + par + 1) begin
      par++;
    end
    return par;
  endfunction

  function automatic int unsigned code_bits(input int unsigned data_w);
    return data_w + par_bits(data_w) + 1;
  endfunction

endpackage
