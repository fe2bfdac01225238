// =============================================================================
// tb_gate_egress.sv : reset of the agt_egress netlist from X
// =============================================================================

// Control outputs: every valid and ready, the budget flags, packet start
// and TLAST.
module tb_gate_egress;

  localparam string NAME = "tb_gate_egress";
  localparam int CHECK_CYCLES = 64;
  localparam int HAS_INIT = 0;
  localparam int CONTROLS = 11;
  localparam int WIDE = 1024;

  reg             clk;
  reg             rst_n;
  reg  [WIDE-1:0] zeros;
  wire [WIDE-1:0] unused_rd;
  wire [WIDE-1:0] unused_link_cell;
  wire [WIDE-1:0] unused_free_cell;
  wire [WIDE-1:0] unused_rel;
  wire [WIDE-1:0] unused_tdata;
  wire [WIDE-1:0] unused_tkeep;
  wire [WIDE-1:0] unused_tuser;
  wire [WIDE-1:0] unused_stat;
  wire [CONTROLS-1:0] control;
  wire                init_done = 1'b1;

  // Wide nets meet ports of any width; Icarus pads or truncates them
  agt_egress u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_fatal         (1'b0),
      .i_egr_valid     (1'b0),
      .i_egr           (zeros),
      .o_egr_ready     (control[0]),
      .i_refund_valid  (1'b0),
      .i_refund        (zeros),
      .i_pop_ev_valid  (1'b0),
      .i_pop_ev        (zeros),
      .o_budget_ok     (control[1]),
      .o_budget_near   (control[9]),
      .o_pkt_start     (control[10]),
      .o_rd_valid      (control[2]),
      .o_rd            (unused_rd),
      .i_rd_valid      (1'b0),
      .i_rd_data       (zeros),
      .o_link_rd_valid (control[3]),
      .o_link_rd_cell  (unused_link_cell),
      .i_link_rd_valid (1'b0),
      .i_link_rd_next  (zeros),
      .i_link_rd_uncorr(1'b0),
      .o_free_valid    (control[4]),
      .o_free_cell     (unused_free_cell),
      .o_rel_valid     (control[5]),
      .o_rel           (unused_rel),
      .i_rel_ready     (1'b1),
      .o_mac_tvalid    (control[6]),
      .i_mac_tready    (1'b1),
      .o_mac_tlast     (control[7]),
      .o_mac_tdata     (unused_tdata),
      .o_mac_tkeep     (unused_tkeep),
      .o_mac_tuser     (unused_tuser),
      .o_stat_valid    (control[8]),
      .o_stat          (unused_stat)
  );

  `include "gate_reset.svh"

endmodule
