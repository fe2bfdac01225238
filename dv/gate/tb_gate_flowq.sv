// =============================================================================
// tb_gate_flowq.sv : reset of the agt_flowq netlist from X
// =============================================================================

// Control outputs: init done, every valid and ready, flush done, the error
// and injection flags, the corrected and fatal flags of both captures, and
// the flush query flow, which is zero after reset.
module tb_gate_flowq;

  localparam string NAME = "tb_gate_flowq";
  localparam int CHECK_CYCLES = 2048;
  localparam int HAS_INIT = 1;
  localparam int FLOW_W = 14;
  localparam int CAPT_W = 23;
  localparam int CONTROLS = 13 + 4 + FLOW_W;
  localparam int WIDE = 4096;

  reg                 clk;
  reg                 rst_n;
  reg  [    WIDE-1:0] zeros;
  wire [    WIDE-1:0] unused_egr;
  wire [    WIDE-1:0] unused_refund;
  wire [    WIDE-1:0] unused_fev;
  wire [    WIDE-1:0] unused_free;
  wire [    WIDE-1:0] unused_rel;
  wire [  CAPT_W-1:0] capt_rec;
  wire [  CAPT_W-1:0] capt_next;
  wire [CONTROLS-1:0] control;
  wire                init_done = control[0];

  // Capture flags: corrected, then fatal, above address and syndrome
  assign control[13+:4] = {capt_rec[CAPT_W-1-:2], capt_next[CAPT_W-1-:2]};

  // Wide nets meet ports of any width; Icarus pads or truncates them
  agt_flowq u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_now             (zeros),
      .o_init_done       (control[0]),
      .i_enq_valid       (1'b0),
      .i_enq             (zeros),
      .o_enq_ready       (control[1]),
      .i_deq_valid       (1'b0),
      .i_deq             (zeros),
      .o_deq_ready       (control[2]),
      .o_egr_valid       (control[3]),
      .o_egr             (unused_egr),
      .i_egr_ready       (1'b1),
      .o_refund_valid    (control[4]),
      .o_refund          (unused_refund),
      .o_fev_valid       (control[5]),
      .o_fev             (unused_fev),
      .i_fev_ready       (1'b1),
      .i_flush_valid     (1'b0),
      .i_flush           (zeros),
      .o_flush_ready     (control[6]),
      .o_flush_done      (control[7]),
      .o_flush_query_flow(control[17+:FLOW_W]),
      .i_flush_busy      (1'b0),
      .o_free_valid      (control[8]),
      .o_free            (unused_free),
      .i_free_ready      (1'b1),
      .o_rel_valid       (control[9]),
      .o_rel             (unused_rel),
      .i_rel_ready       (1'b1),
      .o_ecc_corr        (control[10]),
      .o_ecc_fatal       (control[11]),
      .i_ecc_inject      (zeros),
      .o_injected        (control[12]),
      .o_ecc_capt_rec    (capt_rec),
      .o_ecc_capt_next   (capt_next)
  );

  `include "gate_reset.svh"

endmodule
