// =============================================================================
// agt_pace.sv : flow pacing, timing wheel and shapers
// =============================================================================

module agt_pace
  import agt_pkg::*;
  import agt_pace_pkg::*;
#(
    parameter int unsigned FLOWS        = 16384,
    parameter int unsigned WHEEL_SLOTS  = 4096,
    parameter int unsigned SLOT_CYCLES  = 256,
    parameter int unsigned RELEASE_LEAD = 24,
    parameter int unsigned HOLD_DEPTH   = 16,
    parameter int unsigned SCRUB_W      = 17
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [TIME_W-1:0] i_now,
    output logic              o_init_done,

    // Flow events
    input  logic     i_fev_valid,
    input  flow_ev_t i_fev,
    output logic     o_fev_ready,

    // Requests to rank
    output logic      o_req_valid,
    output rank_req_t o_req,
    input  logic      i_req_ready,

    // Shaper charges and refunds
    input  logic                    i_pop_ev_valid,
    input  pop_ev_t                 i_pop_ev,
    input  logic                    i_refund_valid,
    input  refund_t                 i_refund,
    output logic    [NUM_CLASS-1:0] o_class_over_max,
    output logic    [NUM_CLASS-1:0] o_class_under_min,
    output logic                    o_port_over_max,
    output logic    [NUM_CLASS-1:0] o_class_max_short,
    output logic    [NUM_CLASS-1:0] o_class_max_near,
    output logic                    o_port_max_short,
    output logic                    o_port_max_near,

    // Configuration
    input  class_cfg_t [NUM_CLASS-1:0] i_class_cfg,
    input  port_cfg_t                  i_port_cfg,
    input  logic       [    LEN_W-1:0] i_mtu,
    input  logic                       i_cfg_valid,
    input  cfg_req_t                   i_cfg,
    output logic                       o_cfg_ack,
    output flow_cfg_t                  o_cfg_rdata,

    // Status
    output logic o_ecc_corr,
    output logic o_ecc_fatal,

    // Error injection and capture
    input  ecc_inject_t i_ecc_inject,
    output logic        o_injected,
    output ecc_capt_t   o_ecc_capt_slot,
    output ecc_capt_t   o_ecc_capt_node
);

  localparam int unsigned FIDX_W = $clog2(FLOWS);
  localparam int unsigned NUM_SRC_OUT = 3;
  localparam int unsigned SRC_RELEASE = 0;
  localparam int unsigned SRC_PASS = 1;
  localparam int unsigned SRC_DIRECT = 2;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                        event_init_done;
  logic                        wheel_init_done;
  logic                        event_fev_ready;
  logic                        file_valid;
  rank_req_t                   file;
  logic                        file_ready;
  logic                        head_we;
  logic      [     FIDX_W-1:0] head_waddr;
  head_rec_t                   head_wdata;
  logic      [NUM_SRC_OUT-1:0] src_valid;
  rank_req_t [NUM_SRC_OUT-1:0] src_req;
  logic      [NUM_SRC_OUT-1:0] src_ready;
  logic                        arb_valid;
  logic      [NUM_SRC_OUT-1:0] arb_grant;
  logic      [            1:0] arb_idx;
  logic                        out_load;
  logic                        out_valid_r;
  rank_req_t                   out_r;

  assign o_init_done = event_init_done && wheel_init_done;
  assign o_fev_ready = event_fev_ready && o_init_done;

  // ---------------------------------------------------------------------------
  // Event pipeline
  // ---------------------------------------------------------------------------
  agt_pace_event #(
      .FLOWS  (FLOWS),
      .SCRUB_W(SCRUB_W)
  ) u_event (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_now         (i_now),
      .o_init_done   (event_init_done),
      .i_fev_valid   (i_fev_valid && o_init_done),
      .i_fev         (i_fev),
      .o_fev_ready   (event_fev_ready),
      .o_direct_valid(src_valid[SRC_DIRECT]),
      .o_direct      (src_req[SRC_DIRECT]),
      .i_direct_ready(src_ready[SRC_DIRECT]),
      .o_file_valid  (file_valid),
      .o_file        (file),
      .i_file_ready  (file_ready),
      .o_head_we     (head_we),
      .o_head_waddr  (head_waddr),
      .o_head_wdata  (head_wdata),
      .i_cfg_valid   (i_cfg_valid),
      .i_cfg         (i_cfg),
      .o_cfg_ack     (o_cfg_ack),
      .o_cfg_rdata   (o_cfg_rdata)
  );

  // ---------------------------------------------------------------------------
  // Timing wheel
  // ---------------------------------------------------------------------------
  agt_pace_wheel #(
      .FLOWS       (FLOWS),
      .WHEEL_SLOTS (WHEEL_SLOTS),
      .SLOT_CYCLES (SLOT_CYCLES),
      .RELEASE_LEAD(RELEASE_LEAD),
      .HOLD_DEPTH  (HOLD_DEPTH)
  ) u_wheel (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_now          (i_now),
      .o_init_done    (wheel_init_done),
      .i_file_valid   (file_valid),
      .i_file         (file),
      .o_file_ready   (file_ready),
      .i_head_we      (head_we),
      .i_head_waddr   (head_waddr),
      .i_head_wdata   (head_wdata),
      .o_release_valid(src_valid[SRC_RELEASE]),
      .o_release      (src_req[SRC_RELEASE]),
      .i_release_ready(src_ready[SRC_RELEASE]),
      .o_pass_valid   (src_valid[SRC_PASS]),
      .o_pass         (src_req[SRC_PASS]),
      .i_pass_ready   (src_ready[SRC_PASS]),
      .o_ecc_corr     (o_ecc_corr),
      .o_ecc_fatal    (o_ecc_fatal),
      .i_ecc_inject   (i_ecc_inject),
      .o_injected     (o_injected),
      .o_ecc_capt_slot(o_ecc_capt_slot),
      .o_ecc_capt_node(o_ecc_capt_node)
  );

  // ---------------------------------------------------------------------------
  // Output merge
  // ---------------------------------------------------------------------------
  assign out_load = !out_valid_r || i_req_ready;

  agt_rr_arb #(
      .N(NUM_SRC_OUT)
  ) u_out_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (src_valid),
      .i_advance  (out_load),
      .o_valid    (arb_valid),
      .o_grant    (arb_grant),
      .o_grant_idx(arb_idx)
  );

  assign src_ready = out_load ? arb_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= arb_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load && arb_valid) begin
      out_r <= src_req[arb_idx];
    end
  end

  assign o_req_valid = out_valid_r;
  assign o_req       = out_r;

  // ---------------------------------------------------------------------------
  // Shapers
  // ---------------------------------------------------------------------------
  agt_pace_shaper u_shaper (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_pop_ev_valid   (i_pop_ev_valid),
      .i_pop_ev         (i_pop_ev),
      .i_refund_valid   (i_refund_valid),
      .i_refund         (i_refund),
      .i_class_cfg      (i_class_cfg),
      .i_port_cfg       (i_port_cfg),
      .i_mtu            (i_mtu),
      .o_class_over_max (o_class_over_max),
      .o_class_under_min(o_class_under_min),
      .o_port_over_max  (o_port_over_max),
      .o_class_max_short(o_class_max_short),
      .o_class_max_near (o_class_max_near),
      .o_port_max_short (o_port_max_short),
      .o_port_max_near  (o_port_max_near)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  ap_no_fev_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_init_done |-> !o_fev_ready);
`endif

endmodule
