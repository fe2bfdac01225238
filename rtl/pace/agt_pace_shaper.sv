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
  // Refund: (charged + 20) - (actual + 20), or all of the charge for an empty
  // pop. The four sums a bucket can see are formed once and picked per class.
  logic        [  CLASS_W-1:0]              pop_cls;
  logic signed [  DELTA_W-1:0]              charge;
  logic signed [  DELTA_W-1:0]              refund;
  logic signed [  DELTA_W-1:0]              net;
  logic signed [NUM_CLASS-1:0][DELTA_W-1:0] class_delta_nxt;
  logic signed [  DELTA_W-1:0]              port_delta_nxt;
  logic signed [NUM_CLASS-1:0][DELTA_W-1:0] class_delta_r;
  logic signed [  DELTA_W-1:0]              port_delta_r;

  assign pop_cls = i_pop_ev.list[LIST_W-1-:CLASS_W];
  assign charge  = DELTA_W'(i_pop_ev.len) + DELTA_W'(FRAME_GAP);

  always_comb begin
    if (i_refund.empty) begin
      refund = DELTA_W'(i_refund.charged_len) + DELTA_W'(FRAME_GAP);
    end else begin
      refund = DELTA_W'(i_refund.charged_len) - DELTA_W'(i_refund.actual_len);
    end
  end

  assign net = refund - charge;

  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      case ({
        i_refund_valid && (32'(i_refund.cls) == cls), i_pop_ev_valid && (32'(pop_cls) == cls)
      })
        2'b11:   class_delta_nxt[cls] = net;
        2'b10:   class_delta_nxt[cls] = refund;
        2'b01:   class_delta_nxt[cls] = -charge;
        default: class_delta_nxt[cls] = '0;
      endcase
    end
    case ({
      i_refund_valid, i_pop_ev_valid
    })
      2'b11:   port_delta_nxt = net;
      2'b10:   port_delta_nxt = refund;
      2'b01:   port_delta_nxt = -charge;
      default: port_delta_nxt = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_delta_r <= '0;
      port_delta_r  <= '0;
    end else begin
      class_delta_r <= class_delta_nxt;
      port_delta_r  <= port_delta_nxt;
    end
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
  // Projected maximum levels
  // ---------------------------------------------------------------------------
  // The projection is the level plus the captured delta, less the pop of this
  // cycle. Everything but that pop comes from registers, so the pop enters
  // only through a compare of its length with a base that has its 20 bytes
  // taken off. The compare is split in two halves behind kept nets, because
  // ABC maps to the clock period without the port delays and would otherwise
  // chain it bit by bit. The near offset is registered, so a new MTU reaches
  // the near flags one cycle late.
  localparam int unsigned NUM_BUCKET = NUM_CLASS + 1;
  localparam int unsigned PORT_BUCKET = NUM_CLASS;
  localparam int unsigned LOW_W = LEN_W / 2;
  localparam logic signed [PROJ_W-1:0] GAP_FLOOR = -$signed(PROJ_W'(FRAME_GAP));

  logic        [    PROJ_W-1:0] near_offset_r;
  logic signed [   LEVEL_W-1:0] bucket_level  [NUM_BUCKET];
  logic signed [   DELTA_W-1:0] bucket_delta  [NUM_BUCKET];
  logic        [NUM_BUCKET-1:0] bucket_hit;
  logic        [NUM_BUCKET-1:0] bucket_enable;
  logic        [NUM_BUCKET-1:0] bucket_over;
  logic        [NUM_BUCKET-1:0] short_flag;
  logic        [NUM_BUCKET-1:0] near_flag;

  // MTU + 20 for the threshold and 20 for the base. Loaded in reset as well,
  // so that the first cycle after reset has it.
  always_ff @(posedge i_clk) begin
    near_offset_r <= PROJ_W'(i_mtu) + PROJ_W'(2 * FRAME_GAP);
  end

  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      bucket_level[cls]  = max_level[cls];
      bucket_delta[cls]  = $signed(class_delta_r[cls]);
      bucket_hit[cls]    = i_pop_ev_valid && (32'(pop_cls) == cls);
      bucket_enable[cls] = (i_class_cfg[cls].max_rate != '0);
    end
    bucket_level[PORT_BUCKET]  = port_level;
    bucket_delta[PORT_BUCKET]  = port_delta_r;
    bucket_hit[PORT_BUCKET]    = i_pop_ev_valid;
    bucket_enable[PORT_BUCKET] = (i_port_cfg.max_rate != '0);
    bucket_over                = {o_port_over_max, o_class_over_max};
  end

  for (genvar bkt = 0; bkt < NUM_BUCKET; bkt++) begin : g_proj
    logic signed [PROJ_W-1:0] whole;
    logic signed [PROJ_W-1:0] pend;
    (* keep *)
    logic signed [PROJ_W-1:0] short_base;
    (* keep *)
    logic signed [PROJ_W-1:0] near_base;
    logic        [       1:0] below;

    // The fraction bits are at least zero, so the whole bytes decide the sign.
    assign whole      = PROJ_W'(bucket_level[bkt] >>> RATE_FRAC_W);
    assign pend       = PROJ_W'(bucket_delta[bkt]);
    assign short_base = whole + pend - PROJ_W'(FRAME_GAP);
    assign near_base  = whole + pend - $signed(near_offset_r);

    // Below zero when base + 20 is, or when the pop is of this bucket and
    // base is below its length
    for (genvar kind = 0; kind < 2; kind++) begin : g_kind
      logic signed [PROJ_W-1:0] base;
      logic                     fits;
      (* keep *)
      logic                     high_less;
      (* keep *)
      logic                     high_equal;
      (* keep *)
      logic                     low_less;

      assign base = (kind == 0) ? short_base : near_base;
      assign fits = (base[PROJ_W-1:LEN_W] == '0);
      assign high_less = (base[LEN_W-1:LOW_W] < i_pop_ev.len[LEN_W-1:LOW_W]);
      assign high_equal = (base[LEN_W-1:LOW_W] == i_pop_ev.len[LEN_W-1:LOW_W]);
      assign low_less = (base[LOW_W-1:0] < i_pop_ev.len[LOW_W-1:0]);
      assign below[kind] = (base < GAP_FLOOR) || (bucket_hit[bkt] && (base[PROJ_W-1]
          || (fits && (high_less || (high_equal && low_less)))));
    end

    assign short_flag[bkt] = bucket_enable[bkt] && below[0];
    assign near_flag[bkt]  = bucket_enable[bkt] && below[1];
  end

  assign o_class_max_short = short_flag[NUM_CLASS-1:0];
  assign o_class_max_near  = near_flag[NUM_CLASS-1:0];
  assign o_port_max_short  = short_flag[PORT_BUCKET];
  assign o_port_max_near   = near_flag[PORT_BUCKET];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_short_is_near :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_class_max_short & ~o_class_max_near) == '0) && (!o_port_max_short || o_port_max_near));

  for (genvar bkt = 0; bkt < NUM_BUCKET; bkt++) begin : g_assert
    ap_over_is_short :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bucket_delta[bkt] <= 0) && bucket_over[bkt] |-> short_flag[bkt]);
  end
`endif

endmodule
