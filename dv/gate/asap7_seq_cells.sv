// =============================================================================
// asap7_seq_cells.sv : ASAP7 flop cells for Verilator netlist runs
// =============================================================================

// Replaces the platform's sequential cell models in Verilator builds only.
// The UDP tables of those models compile in Verilator 5.052, but the flop
// state is written with blocking assignments, and the agt_egress netlist then
// fails its own unit testbench at cycle 14, where this model passes it.
// Icarus keeps the platform models.
//
// The function follows the Liberty view of the cell in library
// asap7sc7p5t_SEQ_RVT_TT_nldm_220123: ff (IQ, IQN) clocked_on "CLK",
// next_state "D", and pin Q with function "IQ". The synthesized netlists of
// the units use no other sequential cell, and a netlist that does fails to
// elaborate.

`timescale 1ns / 10ps

module DFFHQx4_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  always @(posedge CLK) Q <= D;

endmodule
