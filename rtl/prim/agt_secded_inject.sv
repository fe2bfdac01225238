// =============================================================================
// agt_secded_inject.sv : one-shot codeword bit flips on a memory write
// =============================================================================

module agt_secded_inject
  import agt_pkg::*;
#(
    parameter int unsigned CODE_W = 19,
    parameter ecc_mem_e    MEM    = MEM_FREE_LIST
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  ecc_inject_t              i_inject,
    input  logic                     i_we,
    input  logic        [CODE_W-1:0] i_code,
    output logic        [CODE_W-1:0] o_code,
    output logic                     o_applied
);

  // The armed flag clears two cycles after the write it hits, so the write in
  // between is kept clean by applied_r.
  logic apply;
  logic applied_r;

  // Codes narrower than the widest leave the top flip bits unused.
  /* verilator lint_off UNUSEDSIGNAL */
  ecc_inject_t inject;
  /* verilator lint_on UNUSEDSIGNAL */

  assign inject = i_inject;
  assign apply  = inject.armed && (inject.mem == MEM) && i_we && !applied_r;
  assign o_code = i_code ^ (apply ? inject.flip[CODE_W-1:0] : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      applied_r <= 1'b0;
    end else begin
      applied_r <= apply;
    end
  end

  assign o_applied = applied_r;

`ifndef SYNTHESIS
  initial begin
    if (CODE_W > ECC_CODE_MAX_W) begin
      $error("agt_secded_inject: code wider than ECC_CODE_MAX_W");
    end
  end

  ap_one_shot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) applied_r |-> !apply);
`endif

endmodule
