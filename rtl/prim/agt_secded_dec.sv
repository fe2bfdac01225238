// =============================================================================
// agt_secded_dec.sv : extended Hamming SECDED decoder
// =============================================================================

module agt_secded_dec #(
    parameter  int unsigned DATA_W = 13,
    localparam int unsigned PAR_W  = agt_secded_pkg::par_bits(DATA_W),
    localparam int unsigned CODE_W = DATA_W + PAR_W + 1
) (
    input  logic [CODE_W-1:0] i_code,
    output logic [DATA_W-1:0] o_data,
    output logic              o_corrected,
    output logic              o_uncorrectable,
    output logic [ PAR_W-1:0] o_syndrome
);

  logic [ PAR_W-1:0] syndrome;
  logic              parity_odd;
  logic [CODE_W-1:0] fixed;

  // Syndrome
  always_comb begin
    syndrome = '0;
    for (int unsigned par = 0; par < PAR_W; par++) begin
      for (int unsigned pos = 1; pos < CODE_W; pos++) begin
        if (((pos >> par) & 1) == 1) begin
          syndrome[par] = syndrome[par] ^ i_code[pos];
        end
      end
    end
    parity_odd = ^i_code;
  end

  // Correction: odd parity is a single error at the syndrome position (0 is
  // the overall parity bit); even parity with a syndrome is a double error.
  always_comb begin
    fixed = i_code;
    if (parity_odd && 32'(syndrome) < CODE_W) begin
      fixed[syndrome] = ~i_code[syndrome];
    end
    o_corrected     = parity_odd;
    o_uncorrectable = !parity_odd && (syndrome != '0);
  end

  assign o_syndrome = syndrome;

  // Data extraction
  always_comb begin
    int unsigned data_idx;
    o_data   = '0;
    data_idx = 0;
    for (int unsigned pos = 1; pos < CODE_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        o_data[data_idx] = fixed[pos];
        data_idx++;
      end
    end
  end

endmodule
