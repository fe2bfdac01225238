// =============================================================================
// agt_pace_shaper.sv : class and port token buckets
// =============================================================================

module agt_pace_shaper
  import agt_pkg::*;
  import agt_pace_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_pop_ev_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the class and length of a pop are charged.
    input  pop_ev_t                    i_pop_ev,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_refund_valid,
    input  refund_t                    i_refund,
    input  class_cfg_t [NUM_CLASS-1:0] i_class_cfg,
    input  port_cfg_t                  i_port_cfg,
    input  logic       [    LEN_W-1:0] i_mtu,
    output logic       [NUM_CLASS-1:0] o_class_over_max,
    output logic       [NUM_CLASS-1:0] o_class_under_min,
    output logic                       o_port_over_max,
    output logic       [NUM_CLASS-1:0] o_class_max_short,
    output logic       [NUM_CLASS-1:0] o_class_max_near,
    output logic                       o_port_max_short,
    output logic                       o_port_max_near
);

  // ---------------------------------------------------------------------------
  // Event capture
  // ---------------------------------------------------------------------------
  logic                      charge_valid_r;
  logic        [CLASS_W-1:0] charge_cls_r;
  logic        [DELTA_W-1:0] charge_r;
  logic                      refund_valid_r;
  logic        [CLASS_W-1:0] refund_cls_r;
  logic signed [DELTA_W-1:0] refund_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_valid_r <= 1'b0;
      refund_valid_r <= 1'b0;
    end else begin
      charge_valid_r <= i_pop_ev_valid;
      refund_valid_r <= i_refund_valid;
    end
  end

  // Refund: (charged + 20) - (actual + 20), or all of the charge for an empty pop
  always_ff @(posedge i_clk) begin
    charge_cls_r <= i_pop_ev.list[LIST_W-1-:CLASS_W];
    charge_r     <= DELTA_W'(i_pop_ev.len) + DELTA_W'(FRAME_GAP);
    refund_cls_r <= i_refund.cls;
    if (i_refund.empty) begin
      refund_r <= DELTA_W'(i_refund.charged_len) + DELTA_W'(FRAME_GAP);
    end else begin
      refund_r <= DELTA_W'(i_refund.charged_len) - DELTA_W'(i_refund.actual_len);
    end
  end

  // ---------------------------------------------------------------------------
  // Net change per bucket
  // ---------------------------------------------------------------------------
  logic signed [NUM_CLASS-1:0][DELTA_W-1:0] class_delta_r;
  logic signed [  DELTA_W-1:0]              port_delta_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      class_delta_r[cls] <= ((refund_valid_r && (32'(refund_cls_r) == cls)) ? refund_r : '0)
                            - ((charge_valid_r && (32'(charge_cls_r) == cls)) ? charge_r : '0);
    end
    port_delta_r <= (refund_valid_r ? refund_r : '0) - (charge_valid_r ? charge_r : '0);
  end

  // ---------------------------------------------------------------------------
  // Buckets
  // ---------------------------------------------------------------------------
  logic        [NUM_CLASS-1:0] min_above;
  logic        [NUM_CLASS-1:0] max_below;
  logic        [NUM_CLASS-1:0] min_below_unused;
  logic        [NUM_CLASS-1:0] max_above_unused;
  logic                        port_above_unused;
  logic signed [  LEVEL_W-1:0] max_level         [NUM_CLASS];
  logic signed [  LEVEL_W-1:0] min_level_unused  [NUM_CLASS];
  logic signed [  LEVEL_W-1:0] port_level;

  for (genvar cls = 0; cls < NUM_CLASS; cls++) begin : g_class
    agt_pace_bucket u_min (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_rate (i_class_cfg[cls].min_rate),
        .i_burst(i_class_cfg[cls].min_burst),
        .i_delta(class_delta_r[cls]),
        .o_below(min_below_unused[cls]),
        .o_above(min_above[cls]),
        .o_level(min_level_unused[cls])
    );

    agt_pace_bucket u_max (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_rate (i_class_cfg[cls].max_rate),
        .i_burst(i_class_cfg[cls].max_burst),
        .i_delta(class_delta_r[cls]),
        .o_below(max_below[cls]),
        .o_above(max_above_unused[cls]),
        .o_level(max_level[cls])
    );
  end

  agt_pace_bucket u_port (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_rate (i_port_cfg.max_rate),
      .i_burst(i_port_cfg.max_burst),
      .i_delta(port_delta_r),
      .o_below(o_port_over_max),
      .o_above(port_above_unused),
      .o_level(port_level)
  );

  assign o_class_over_max  = max_below;
  assign o_class_under_min = min_above;

  // ---------------------------------------------------------------------------
  // Maximum buckets with the charges not yet applied
  // ---------------------------------------------------------------------------
  // A level is projected with the pop arriving now and the charges and
  // refunds still in the two stages above, so that the PIFO sees every pop
  // but the one it makes in the same cycle. A class is short when the
  // projection is below zero and near when it is below MTU + 20 bytes, where
  // one more packet could take it below zero.
  logic signed [PEND_W-1:0] in_charge;
  logic signed [PEND_W-1:0] near_gap;
  logic signed [PEND_W-1:0] class_pend[NUM_CLASS];
  logic signed [PEND_W-1:0] port_pend;

  assign in_charge = PEND_W'(i_pop_ev.len) + PEND_W'(FRAME_GAP);
  assign near_gap  = PEND_W'(i_mtu) + PEND_W'(FRAME_GAP);

  always_comb begin
    port_pend = PEND_W'(port_delta_r);
    if (refund_valid_r) begin
      port_pend = port_pend + PEND_W'(refund_r);
    end
    if (charge_valid_r) begin
      port_pend = port_pend - PEND_W'(charge_r);
    end
    if (i_pop_ev_valid) begin
      port_pend = port_pend - in_charge;
    end
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      class_pend[cls] = PEND_W'($signed(class_delta_r[cls]));
      if (refund_valid_r && (32'(refund_cls_r) == cls)) begin
        class_pend[cls] = class_pend[cls] + PEND_W'(refund_r);
      end
      if (charge_valid_r && (32'(charge_cls_r) == cls)) begin
        class_pend[cls] = class_pend[cls] - PEND_W'(charge_r);
      end
      if (i_pop_ev_valid && (32'(i_pop_ev.list[LIST_W-1-:CLASS_W]) == cls)) begin
        class_pend[cls] = class_pend[cls] - in_charge;
      end
    end
  end

  // The fraction bits are at least zero, so the whole bytes decide the sign.
  function automatic logic proj_below(input logic signed [LEVEL_W-1:0] level,
                                      input logic signed [PEND_W-1:0] pend);
    logic signed [LEVEL_W-RATE_FRAC_W:0] whole;
    whole = (LEVEL_W - RATE_FRAC_W + 1)'(level >>> RATE_FRAC_W)
            + (LEVEL_W - RATE_FRAC_W + 1)'(pend);
    return whole[LEVEL_W-RATE_FRAC_W];
  endfunction

  for (genvar cls = 0; cls < NUM_CLASS; cls++) begin : g_proj
    logic enable;
    assign enable = (i_class_cfg[cls].max_rate != '0);
    assign o_class_max_short[cls] = enable && proj_below(max_level[cls], class_pend[cls]);
    assign o_class_max_near[cls] = enable && proj_below(max_level[cls], class_pend[cls] - near_gap);
  end

  assign o_port_max_short = (i_port_cfg.max_rate != '0) && proj_below(port_level, port_pend);
  assign o_port_max_near = (i_port_cfg.max_rate != '0) && proj_below(
      port_level, port_pend - near_gap
  );

endmodule
