// =============================================================================
// tb_gate_csr.sv : reset of the agt_csr netlist from X
// =============================================================================

// Control outputs: PREADY, PSLVERR, the interrupt, init done, the fatal flag,
// the three valids and the injection word. The tables, the time base and the
// reset values they drive into the other units are checked with them. The
// six unit init done inputs rise PEER_INIT cycles after reset, and the
// window covers the FLOWS-cycle counter sweep of the reduced size.
module tb_gate_csr;

  localparam string NAME = "tb_gate_csr";
  localparam int CHECK_CYCLES = 2048;
  localparam int HAS_INIT = 1;
  localparam int PEER_INIT = 64;
  localparam int UNIT_INITS = 6;
  localparam int FLAGS = 8;
  localparam int INJECT_W = 76;
  localparam int CLASS_CFG_W = 8 * 180;
  localparam int MTU_W = 14;
  localparam int FLOW_COUNT_W = 15;
  localparam int SHARED_W = 14;
  localparam int PORT_CFG_W = 40;
  localparam int NOW_W = 32;
  localparam int INJECT_AT = FLAGS;
  localparam int CLASS_AT = INJECT_AT + INJECT_W;
  localparam int MTU_AT = CLASS_AT + CLASS_CFG_W;
  localparam int FLOW_COUNT_AT = MTU_AT + MTU_W;
  localparam int SHARED_AT = FLOW_COUNT_AT + FLOW_COUNT_W;
  localparam int PORT_AT = SHARED_AT + SHARED_W;
  localparam int NOW_AT = PORT_AT + PORT_CFG_W;
  localparam int CONTROLS = NOW_AT + NOW_W;
  localparam int WIDE = 4096;

  reg                   clk;
  reg                   rst_n;
  reg  [UNIT_INITS-1:0] unit_init_done;
  reg  [      WIDE-1:0] zeros;
  wire [      WIDE-1:0] unused_prdata;
  wire [      WIDE-1:0] unused_cfg;
  wire [      WIDE-1:0] unused_flush;
  wire [      WIDE-1:0] unused_weight_wr;
  wire [      WIDE-1:0] unused_weight_rd;
  wire [  CONTROLS-1:0] control;
  wire                  init_done = control[3];

  // Wide nets meet ports of any width; Icarus pads or truncates them
  agt_csr u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_apb_psel       (1'b0),
      .i_apb_penable    (1'b0),
      .i_apb_pwrite     (1'b0),
      .i_apb_paddr      (zeros),
      .i_apb_pwdata     (zeros),
      .i_apb_pstrb      (zeros),
      .i_apb_pprot      (zeros),
      .o_apb_pready     (control[0]),
      .o_apb_prdata     (unused_prdata),
      .o_apb_pslverr    (control[1]),
      .o_irq            (control[2]),
      .o_now            (control[NOW_AT+:NOW_W]),
      .i_init_done      (unit_init_done),
      .o_init_done      (control[3]),
      .o_fatal          (control[4]),
      .o_class_cfg      (control[CLASS_AT+:CLASS_CFG_W]),
      .i_class_busy     (zeros),
      .o_mtu            (control[MTU_AT+:MTU_W]),
      .o_flow_count     (control[FLOW_COUNT_AT+:FLOW_COUNT_W]),
      .o_shared_cells   (control[SHARED_AT+:SHARED_W]),
      .o_port_cfg       (control[PORT_AT+:PORT_CFG_W]),
      .o_weight_wr_valid(control[7]),
      .o_weight_wr_list (unused_weight_wr[7:0]),
      .o_weight_wr_value(unused_weight_wr[31:16]),
      .o_weight_rd_list (unused_weight_rd),
      .i_weight_rd_value(zeros),
      .o_cfg_valid      (control[5]),
      .o_cfg            (unused_cfg),
      .i_cfg_ack        (zeros),
      .i_cfg_rdata      (zeros),
      .o_flush_valid    (control[6]),
      .o_flush          (unused_flush),
      .i_flush_ready    (1'b1),
      .i_flush_done     (1'b0),
      .i_in_stat_valid  (1'b0),
      .i_in_stat        (zeros),
      .i_out_stat_valid (1'b0),
      .i_out_stat       (zeros),
      .i_xoff_ev        (zeros),
      .i_occ            (zeros),
      .i_free_count     (zeros),
      .i_ecc_corr       (zeros),
      .i_ecc_fatal      (zeros),
      .i_ecc_capt       (zeros),
      .i_injected       (zeros),
      .o_ecc_inject     (control[INJECT_AT+:INJECT_W]),
      .i_audit          (zeros)
  );

  initial begin
    unit_init_done = '0;
    @(posedge rst_n);
    repeat (PEER_INIT) @(negedge clk);
    unit_init_done = '1;
  end

  `include "gate_reset.svh"

endmodule
