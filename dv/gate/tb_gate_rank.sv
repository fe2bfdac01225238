// =============================================================================
// tb_gate_rank.sv : reset of the agt_rank netlist from X
// =============================================================================

// Control outputs: init done, request ready, append valid, config ack, the
// class busy flags and the weight read, which returns the reset weight of
// list 0. The window covers the FLOWS-cycle table sweep of the reduced size.
module tb_gate_rank;

  localparam string NAME = "tb_gate_rank";
  localparam int CHECK_CYCLES = 2048;
  localparam int HAS_INIT = 1;
  localparam int WEIGHT_W = 16;
  localparam int CLASSES = 8;
  localparam int CONTROLS = 4 + WEIGHT_W + CLASSES;
  localparam int WIDE = 4096;

  reg                 clk;
  reg                 rst_n;
  reg  [    WIDE-1:0] zeros;
  wire [    WIDE-1:0] unused_app;
  wire [    WIDE-1:0] unused_cfg_rdata;
  wire [    WIDE-1:0] unused_vtime;
  wire [CONTROLS-1:0] control;
  wire                init_done = control[0];

  // Wide nets meet ports of any width; Icarus pads or truncates them
  agt_rank u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_now            (zeros),
      .o_init_done      (control[0]),
      .i_req_valid      (1'b0),
      .i_req            (zeros),
      .o_req_ready      (control[1]),
      .o_app_valid      (control[2]),
      .o_app            (unused_app),
      .i_app_ready      (1'b1),
      .i_pop_ev_valid   (1'b0),
      .i_pop_ev         (zeros),
      .i_refund_valid   (1'b0),
      .i_refund_empty   (1'b0),
      .i_pkt_start      (1'b0),
      .o_vtime          (unused_vtime),
      .i_class_cfg      (zeros),
      .i_cfg_valid      (1'b0),
      .i_cfg            (zeros),
      .o_cfg_ack        (control[3]),
      .o_cfg_rdata      (unused_cfg_rdata),
      .i_weight_wr_valid(1'b0),
      .i_weight_wr_list (zeros),
      .i_weight_wr_value(zeros),
      .i_weight_rd_list (zeros),
      .o_weight_rd_value(control[4+:WEIGHT_W]),
      .o_class_busy     (control[4+WEIGHT_W+:CLASSES])
  );

  `include "gate_reset.svh"

endmodule
