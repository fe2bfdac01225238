// =============================================================================
// agt_rank_vtime.sv : per-class virtual time and lap count
// =============================================================================

module agt_rank_vtime
  import agt_pkg::*;
  import agt_rank_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pops
    input logic    i_pop_ev_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The popped flow id does not move virtual time.
    input pop_ev_t i_pop_ev,
    /* verilator lint_on UNUSEDSIGNAL */

    // Configuration
    input class_cfg_t [NUM_CLASS-1:0]               i_class_cfg,
    input logic       [MAX_LISTS-1:0][WEIGHT_W-1:0] i_inv_weight,

    // Virtual time
    output logic [NUM_CLASS-1:0][VALUE_W-1:0] o_vtime,
    output logic [NUM_CLASS-1:0][  LAP_W-1:0] o_lap
);

  // ---------------------------------------------------------------------------
  // Stage 1: capture pop and weight
  // ---------------------------------------------------------------------------
  logic                      capture_valid_r;
  logic       [ CLASS_W-1:0] capture_cls_r;
  logic                      capture_finish_r;
  logic       [ VALUE_W-1:0] capture_value_r;
  logic       [   LEN_W-1:0] capture_len_r;
  logic       [WEIGHT_W-1:0] capture_weight_r;

  logic       [ CLASS_W-1:0] pop_cls;
  rank_prog_e                pop_prog;

  assign pop_cls  = i_pop_ev.list[LIST_W-1-:CLASS_W];
  assign pop_prog = i_class_cfg[pop_cls].prog;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_valid_r <= 1'b0;
    end else begin
      capture_valid_r <= i_pop_ev_valid && is_tag_prog(pop_prog);
    end
  end

  always_ff @(posedge i_clk) begin
    capture_cls_r    <= pop_cls;
    capture_finish_r <= (pop_prog == RANK_FINISH_TAG);
    capture_value_r  <= i_pop_ev.value;
    capture_len_r    <= i_pop_ev.len;
    capture_weight_r <= i_inv_weight[i_pop_ev.list];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: packet span L x inv_weight
  // ---------------------------------------------------------------------------
  logic               span_valid_r;
  logic [CLASS_W-1:0] span_cls_r;
  logic [VALUE_W-1:0] span_value_r;
  logic [ SPAN_W-1:0] span_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_valid_r <= 1'b0;
    end else begin
      span_valid_r <= capture_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    span_cls_r   <= capture_cls_r;
    span_value_r <= capture_value_r;
    span_r       <= capture_finish_r ? SPAN_W'(capture_len_r) * SPAN_W'(capture_weight_r) : '0;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: candidate start tag
  // ---------------------------------------------------------------------------
  logic               cand_valid_r;
  logic [CLASS_W-1:0] cand_cls_r;
  logic [VALUE_W-1:0] cand_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= span_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_cls_r <= span_cls_r;
    cand_r     <= span_value_r - VALUE_W'(span_r);
  end

  // ---------------------------------------------------------------------------
  // Stage 4: forward-only update
  // ---------------------------------------------------------------------------
  logic [NUM_CLASS-1:0][VALUE_W-1:0] vtime_r;
  logic [NUM_CLASS-1:0][  LAP_W-1:0] lap_r;
  logic                              advance;

  assign advance = cand_valid_r && serial_lt(vtime_r[cand_cls_r], cand_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vtime_r <= '0;
      lap_r   <= '0;
    end else if (advance) begin
      vtime_r[cand_cls_r] <= cand_r;
      lap_r[cand_cls_r] <= lap_r[cand_cls_r] + lap_step(
          vtime_r[cand_cls_r][VALUE_W-1-:QUARTER_W], cand_r[VALUE_W-1-:QUARTER_W]
      );
    end
  end

  assign o_vtime = vtime_r;
  assign o_lap   = lap_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar cls = 0; cls < NUM_CLASS; cls++) begin : g_check
    ap_never_back :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> !serial_lt(
        vtime_r[cls], $past(vtime_r[cls])
    ));
    ap_lap_quarter :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lap_r[cls][QUARTER_W-1:0] == vtime_r[cls][VALUE_W-1-:QUARTER_W]);
  end
`endif

endmodule
