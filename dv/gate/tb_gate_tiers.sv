// =============================================================================
// tb_gate_tiers.sv : reset of the agt_tiers netlist from X
// =============================================================================

// Control outputs: init done, every valid and ready, the class busy flags,
// the error and injection flags and the flags of the capture. The window
// covers the FLOWS-cycle node sweep of the reduced size.
module tb_gate_tiers;

  localparam string NAME = "tb_gate_tiers";
  localparam int CHECK_CYCLES = 2048;
  localparam int HAS_INIT = 1;
  localparam int CAPT_W = 23;
  localparam int CLASSES = 8;
  localparam int CONTROLS = 9 + 2 + CLASSES;
  localparam int WIDE = 4096;

  reg                 clk;
  reg                 rst_n;
  reg  [    WIDE-1:0] zeros;
  wire [    WIDE-1:0] unused_push;
  wire [    WIDE-1:0] unused_deq;
  wire [    WIDE-1:0] unused_pop_ev;
  wire [  CAPT_W-1:0] capt;
  wire [CONTROLS-1:0] control;
  wire                init_done = control[0];

  // Capture flags: corrected, then fatal, above address and syndrome
  assign control[9+:2] = capt[CAPT_W-1-:2];

  // Wide nets meet ports of any width; Icarus pads or truncates them
  agt_tiers u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_now         (zeros),
      .o_init_done   (control[0]),
      .i_app_valid   (1'b0),
      .i_app         (zeros),
      .o_app_ready   (control[1]),
      .o_push_valid  (control[2]),
      .o_push        (unused_push),
      .i_push_ready  (1'b1),
      .i_pop_valid   (1'b0),
      .i_pop         (zeros),
      .o_pop_ready   (control[3]),
      .i_slot_end    (1'b0),
      .o_deq_valid   (control[4]),
      .o_deq         (unused_deq),
      .i_deq_ready   (1'b1),
      .o_pop_ev_valid(control[5]),
      .o_pop_ev      (unused_pop_ev),
      .i_class_cfg   (zeros),
      .o_class_busy  (control[11+:CLASSES]),
      .o_ecc_corr    (control[6]),
      .o_ecc_fatal   (control[7]),
      .i_ecc_inject  (zeros),
      .o_injected    (control[8]),
      .o_ecc_capt    (capt)
  );

  `include "gate_reset.svh"

endmodule
