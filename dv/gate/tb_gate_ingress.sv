// =============================================================================
// tb_gate_ingress.sv : reset of the agt_ingress netlist from X
// =============================================================================

// Control outputs: TREADY of every source, every valid, the staging head,
// next and pop flags of every source, the cell take and the flush busy flag.
// The unit has no sweep of its own. TREADY is formed from TVALID in the same
// cycle, so every source offers beats of zeros from SOURCE_START cycles after
// reset. The init done input rises PEER_INIT cycles after reset, so TREADY is
// seen gated, then granting until the staging is full and the write stage
// waits for a verdict that never comes.
module tb_gate_ingress;

  localparam string NAME = "tb_gate_ingress";
  localparam int CHECK_CYCLES = 256;
  localparam int HAS_INIT = 0;
  localparam int SOURCE_START = 16;
  localparam int PEER_INIT = 64;
  localparam int SOURCES = 4;
  localparam int STAGE_AT = SOURCES + 9;
  localparam int CONTROLS = STAGE_AT + 3 * SOURCES;
  localparam int WIDE = 4096;

  reg                 clk;
  reg                 rst_n;
  reg                 peer_init_done;
  reg  [ SOURCES-1:0] src_valid;
  reg  [    WIDE-1:0] zeros;
  wire [    WIDE-1:0] unused_adm_req;
  wire [    WIDE-1:0] unused_stage_cls;
  wire [    WIDE-1:0] unused_stage_len;
  wire [    WIDE-1:0] unused_stage_next_cls;
  wire [    WIDE-1:0] unused_stage_next_len;
  wire [    WIDE-1:0] unused_cb_wr;
  wire [    WIDE-1:0] unused_cb_link_wr;
  wire [    WIDE-1:0] unused_free;
  wire [    WIDE-1:0] unused_rel;
  wire [    WIDE-1:0] unused_enq;
  wire [    WIDE-1:0] unused_stat;
  wire [CONTROLS-1:0] control;
  wire                init_done = 1'b1;

  // Wide nets meet ports of any width; Icarus pads or truncates them
  agt_ingress u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_init_done       (peer_init_done),
      .i_fatal           (1'b0),
      .i_now             (zeros),
      .i_src_tvalid      (src_valid),
      .o_src_tready      (control[0+:SOURCES]),
      .i_src_tlast       (zeros),
      .i_src_tdata       (zeros),
      .i_src_tkeep       (zeros),
      .i_src_tuser       (zeros),
      .o_adm_req_valid   (control[SOURCES]),
      .o_adm_req         (unused_adm_req),
      .i_adm_rsp_valid   (1'b0),
      .i_adm_rsp         (zeros),
      .i_adm_hold        (zeros),
      .o_stage_valid     (control[STAGE_AT+:SOURCES]),
      .o_stage_cls       (unused_stage_cls),
      .o_stage_len       (unused_stage_len),
      .o_stage_next_valid(control[STAGE_AT+SOURCES+:SOURCES]),
      .o_stage_next_cls  (unused_stage_next_cls),
      .o_stage_next_len  (unused_stage_next_len),
      .o_stage_pop       (control[STAGE_AT+2*SOURCES+:SOURCES]),
      .i_alloc_valid     (1'b0),
      .i_alloc_cell      (zeros),
      .o_alloc_take      (control[SOURCES+1]),
      .o_cb_wr_valid     (control[SOURCES+2]),
      .o_cb_wr           (unused_cb_wr),
      .i_cb_wr_ready     (1'b1),
      .i_cb_wr_done_seq  (zeros),
      .o_cb_link_wr_valid(control[SOURCES+3]),
      .o_cb_link_wr      (unused_cb_link_wr),
      .o_free_valid      (control[SOURCES+4]),
      .o_free            (unused_free),
      .i_free_ready      (1'b1),
      .o_rel_valid       (control[SOURCES+5]),
      .o_rel             (unused_rel),
      .i_rel_ready       (1'b1),
      .o_enq_valid       (control[SOURCES+6]),
      .o_enq             (unused_enq),
      .i_enq_ready       (1'b1),
      .i_flush_query_flow(zeros),
      .o_flush_busy      (control[SOURCES+7]),
      .o_stat_valid      (control[SOURCES+8]),
      .o_stat            (unused_stat)
  );

  initial begin
    src_valid = '0;
    @(posedge rst_n);
    repeat (SOURCE_START) @(negedge clk);
    src_valid = '1;
  end

  initial begin
    peer_init_done = 1'b0;
    @(posedge rst_n);
    repeat (PEER_INIT) @(negedge clk);
    peer_init_done = 1'b1;
  end

  `include "gate_reset.svh"

endmodule
