// =============================================================================
// tb_gate_pace.sv : reset of the agt_pace netlist from X
// =============================================================================

// Control outputs: init done, every valid and ready, config ack, the bucket
// flags of every class and the port, the error and injection flags and the
// flags of both captures. The window covers the WHEEL_SLOTS-cycle slot sweep,
// the longer of the two.
module tb_gate_pace;

  localparam string NAME = "tb_gate_pace";
  localparam int CHECK_CYCLES = 8192;
  localparam int HAS_INIT = 1;
  localparam int CLASSES = 8;
  localparam int CAPT_W = 23;
  localparam int FLAGS = 7;
  localparam int CONTROLS = FLAGS + 4 * CLASSES + 3 + 4;
  localparam int WIDE = 4096;

  reg                 clk;
  reg                 rst_n;
  reg  [    WIDE-1:0] zeros;
  wire [    WIDE-1:0] unused_req;
  wire [    WIDE-1:0] unused_cfg_rdata;
  wire [  CAPT_W-1:0] capt_slot;
  wire [  CAPT_W-1:0] capt_node;
  wire [CONTROLS-1:0] control;
  wire                init_done = control[0];

  // Capture flags: corrected, then fatal, above address and syndrome
  assign control[FLAGS+4*CLASSES+3+:4] = {capt_slot[CAPT_W-1-:2], capt_node[CAPT_W-1-:2]};

  // Wide nets meet ports of any width; Icarus pads or truncates them
  agt_pace u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_now            (zeros),
      .o_init_done      (control[0]),
      .i_fev_valid      (1'b0),
      .i_fev            (zeros),
      .o_fev_ready      (control[1]),
      .o_req_valid      (control[2]),
      .o_req            (unused_req),
      .i_req_ready      (1'b1),
      .i_pop_ev_valid   (1'b0),
      .i_pop_ev         (zeros),
      .i_refund_valid   (1'b0),
      .i_refund         (zeros),
      .o_class_over_max (control[FLAGS+:CLASSES]),
      .o_class_under_min(control[FLAGS+CLASSES+:CLASSES]),
      .o_port_over_max  (control[FLAGS+4*CLASSES]),
      .o_class_max_short(control[FLAGS+2*CLASSES+:CLASSES]),
      .o_class_max_near (control[FLAGS+3*CLASSES+:CLASSES]),
      .o_port_max_short (control[FLAGS+4*CLASSES+1]),
      .o_port_max_near  (control[FLAGS+4*CLASSES+2]),
      .i_class_cfg      (zeros),
      .i_port_cfg       (zeros),
      .i_mtu            (zeros),
      .i_cfg_valid      (1'b0),
      .i_cfg            (zeros),
      .o_cfg_ack        (control[3]),
      .o_cfg_rdata      (unused_cfg_rdata),
      .o_ecc_corr       (control[4]),
      .o_ecc_fatal      (control[5]),
      .i_ecc_inject     (zeros),
      .o_injected       (control[6]),
      .o_ecc_capt_slot  (capt_slot),
      .o_ecc_capt_node  (capt_node)
  );

  `include "gate_reset.svh"

endmodule
