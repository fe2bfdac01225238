// =============================================================================
// tb_gate_admit.sv : reset of the agt_admit netlist from X
// =============================================================================

// Control outputs: init done, response valid, the hold, XOFF and XOFF event
// flags, release ready, config ack and the occupancy counts. The cell buffer
// init done input rises PEER_INIT cycles after reset, so both states of the
// XOFF override are seen.
module tb_gate_admit;

  localparam string NAME = "tb_gate_admit";
  localparam int CHECK_CYCLES = 2048;
  localparam int HAS_INIT = 1;
  localparam int PEER_INIT = 64;
  localparam int FLAGS = 32;
  localparam int RELEASES = 3;
  localparam int OCC_W = 238;
  localparam int CONTROLS = 3 + 3 * FLAGS + RELEASES + OCC_W;
  localparam int WIDE = 4096;

  reg                 clk;
  reg                 rst_n;
  reg                 peer_init_done;
  reg  [    WIDE-1:0] zeros;
  wire [    WIDE-1:0] unused_rsp;
  wire [    WIDE-1:0] unused_cfg_rdata;
  wire [CONTROLS-1:0] control;
  wire                init_done = control[0];

  // Wide nets meet ports of any width; Icarus pads or truncates them
  agt_admit u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_init_done       (peer_init_done),
      .i_fatal           (1'b0),
      .o_init_done       (control[0]),
      .i_adm_req_valid   (1'b0),
      .i_adm_req         (zeros),
      .o_adm_rsp_valid   (control[1]),
      .o_adm_rsp         (unused_rsp),
      .o_adm_hold        (control[2+:FLAGS]),
      .i_stage_valid     (zeros),
      .i_stage_cls       (zeros),
      .i_stage_len       (zeros),
      .i_stage_next_valid(zeros),
      .i_stage_next_cls  (zeros),
      .i_stage_next_len  (zeros),
      .i_stage_pop       (zeros),
      .o_src_xoff        (control[2+FLAGS+:FLAGS]),
      .i_rel_valid       (zeros),
      .i_rel             (zeros),
      .o_rel_ready       (control[2+2*FLAGS+:RELEASES]),
      .i_class_cfg       (zeros),
      .i_mtu             (zeros),
      .i_flow_count      (zeros),
      .i_shared_cells    (zeros),
      .i_cfg_valid       (1'b0),
      .i_cfg             (zeros),
      .o_cfg_ack         (control[2+2*FLAGS+RELEASES]),
      .o_cfg_rdata       (unused_cfg_rdata),
      .o_occ             (control[3+2*FLAGS+RELEASES+:OCC_W]),
      .o_xoff_ev         (control[3+2*FLAGS+RELEASES+OCC_W+:FLAGS])
  );

  initial begin
    peer_init_done = 1'b0;
    @(posedge rst_n);
    repeat (PEER_INIT) @(negedge clk);
    peer_init_done = 1'b1;
  end

  `include "gate_reset.svh"

endmodule
