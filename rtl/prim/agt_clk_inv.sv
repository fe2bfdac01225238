// =============================================================================
// agt_clk_inv.sv : clock inverter for falling-edge macro writes
// =============================================================================

module agt_clk_inv (
    input  logic i_clk,
    output logic o_clk
);

`ifdef AGT_ASAP7_CELLS
  // The clock tree stops at this input, so the cell alone drives its macro
  // pin. A fixed x4 drive keeps that slew within the limit, where the x1
  // inverter that synthesis maps to left 480 ps.
  INVx4_ASAP7_75t_R u_cell (
      .A(i_clk),
      .Y(o_clk)
  );
`else
  assign o_clk = ~i_clk;
`endif

endmodule
