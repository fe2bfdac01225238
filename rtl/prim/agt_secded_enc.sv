// =============================================================================
// agt_secded_enc.sv : extended Hamming SECDED encoder
// =============================================================================

module agt_secded_enc #(
    parameter  int unsigned DATA_W = 13,
    localparam int unsigned PAR_W  = agt_secded_pkg::par_bits(DATA_W),
    localparam int unsigned CODE_W = DATA_W + PAR_W + 1
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  // Code bit 0 is the overall parity. Bits 1 to CODE_W-1 are Hamming
  // positions with check bits at the powers of two.
  always_comb begin
    int unsigned data_idx;
    o_code   = '0;
    data_idx = 0;
    for (int unsigned pos = 1; pos < CODE_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        o_code[pos] = i_data[data_idx];
        data_idx++;
      end
    end
    for (int unsigned par = 0; par < PAR_W; par++) begin
      for (int unsigned pos = 1; pos < CODE_W; pos++) begin
        if (((pos >> par) & 1) == 1 && pos != (1 << par)) begin
          o_code[1<<par] = o_code[1<<par] ^ o_code[pos];
        end
      end
    end
    o_code[0] = ^o_code[CODE_W-1:1];
  end

endmodule
