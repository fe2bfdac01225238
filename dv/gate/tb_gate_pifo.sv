// =============================================================================
// tb_gate_pifo.sv : reset of the agt_pifo netlist from X
// =============================================================================

// Control outputs: push ready, pop valid, slot end and the entry count.
module tb_gate_pifo;

  localparam string NAME = "tb_gate_pifo";
  localparam int CHECK_CYCLES = 256;
  localparam int HAS_INIT = 0;
  localparam int COUNT_W = 6;
  localparam int CONTROLS = 3 + COUNT_W;
  localparam int WIDE = 4096;

  reg                 clk;
  reg                 rst_n;
  reg  [    WIDE-1:0] zeros;
  wire [    WIDE-1:0] unused_pop;
  wire [CONTROLS-1:0] control;
  wire                init_done = 1'b1;

  // Wide nets meet ports of any width; Icarus pads or truncates them
  agt_pifo u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_now            (zeros),
      .i_push_valid     (1'b0),
      .i_push           (zeros),
      .o_push_ready     (control[0]),
      .o_pop_valid      (control[1]),
      .o_pop            (unused_pop),
      .i_pop_ready      (1'b1),
      .o_slot_end       (control[2]),
      .i_class_paused   (zeros),
      .i_class_over_max (zeros),
      .i_class_under_min(zeros),
      .i_port_over_max  (1'b0),
      .i_class_max_short(zeros),
      .i_class_max_near (zeros),
      .i_port_max_short (1'b0),
      .i_port_max_near  (1'b0),
      .i_budget_ok      (1'b1),
      .i_budget_near    (1'b0),
      .i_class_cfg      (zeros),
      .i_vtime          (zeros),
      .o_count          (control[3+:COUNT_W])
  );

  `include "gate_reset.svh"

endmodule
