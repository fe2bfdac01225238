// =============================================================================
// tb_gate_cellbuf.sv : reset of the agt_cellbuf netlist from X
// =============================================================================

// Control outputs: init done, every valid and ready, the uncorrectable link
// flag, the error and injection flags, the flags of both captures and of the
// audit, the write sequence, the free count and the audit counts. The window
// covers the CELLS-cycle free-list sweep of the reduced size.
module tb_gate_cellbuf;

  localparam string NAME = "tb_gate_cellbuf";
  localparam int CHECK_CYCLES = 2048;
  localparam int HAS_INIT = 1;
  localparam int FREE_PORTS = 2;
  localparam int CAPT_W = 23;
  localparam int AUDIT_W = 56;
  localparam int SEQ_W = 16;
  localparam int COUNT_W = 14;
  localparam int FLAGS = 9 + FREE_PORTS + 4 + 2;
  localparam int CONTROLS = FLAGS + SEQ_W + 3 * COUNT_W;
  localparam int WIDE = 4096;

  reg                 clk;
  reg                 rst_n;
  reg  [    WIDE-1:0] zeros;
  wire [    WIDE-1:0] unused_alloc_cell;
  wire [    WIDE-1:0] unused_rd_data;
  wire [    WIDE-1:0] unused_link_next;
  wire [  CAPT_W-1:0] capt_list;
  wire [  CAPT_W-1:0] capt_link;
  wire [ AUDIT_W-1:0] audit;
  wire [CONTROLS-1:0] control;
  wire                init_done = control[0];

  // Capture flags above address and syndrome. The audit holds double free,
  // its cell, double alloc, its cell, then the list and owned counts.
  assign control[11+:4] = {capt_list[CAPT_W-1-:2], capt_link[CAPT_W-1-:2]};
  assign control[15]    = audit[AUDIT_W-1];
  assign control[16]    = audit[2*COUNT_W+13];
  assign control[FLAGS+SEQ_W+COUNT_W+:2*COUNT_W] = audit[2*COUNT_W-1:0];

  // Wide nets meet ports of any width; Icarus pads or truncates them
  agt_cellbuf u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .o_init_done     (control[0]),
      .o_alloc_valid   (control[1]),
      .o_alloc_cell    (unused_alloc_cell),
      .i_alloc_take    (1'b0),
      .i_wr_valid      (1'b0),
      .i_wr            (zeros),
      .o_wr_ready      (control[2]),
      .o_wr_done_seq   (control[FLAGS+:SEQ_W]),
      .i_link_wr_valid (1'b0),
      .i_link_wr       (zeros),
      .i_rd_valid      (1'b0),
      .i_rd            (zeros),
      .o_rd_valid      (control[3]),
      .o_rd_data       (unused_rd_data),
      .i_link_rd_valid (1'b0),
      .i_link_rd_cell  (zeros),
      .o_link_rd_valid (control[4]),
      .o_link_rd_next  (unused_link_next),
      .o_link_rd_uncorr(control[5]),
      .i_free_valid    (1'b0),
      .i_free_cell     (zeros),
      .i_free_pkt_valid(zeros),
      .i_free_pkt      (zeros),
      .o_free_pkt_ready(control[9+:FREE_PORTS]),
      .o_free_count    (control[FLAGS+SEQ_W+:COUNT_W]),
      .o_ecc_corr      (control[6]),
      .o_ecc_fatal     (control[7]),
      .i_ecc_inject    (zeros),
      .o_injected      (control[8]),
      .o_ecc_capt_list (capt_list),
      .o_ecc_capt_link (capt_link),
      .o_audit         (audit)
  );

  `include "gate_reset.svh"

endmodule
