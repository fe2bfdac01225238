// =============================================================================
// agt_scrub.sv : stale flow record scrubber
// =============================================================================

// KEEP_MASK is left untyped, because Verilator 5.052 sizes a parameter typed
// [REC_W-1:0] by the default REC_W and truncates the mask.
module agt_scrub #(
    parameter  int unsigned FLOWS     = 16384,
    parameter  int unsigned SCRUB_W   = 17,
    parameter  int unsigned REC_W     = 8,
    parameter  int unsigned STAMP_W   = 16,
    parameter  int unsigned MIN_AGE   = 0,
    parameter               KEEP_MASK = 0,
    localparam int unsigned FIDX_W    = $clog2(FLOWS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Read slot
    output logic               o_want,
    output logic               o_force,
    output logic [ FIDX_W-1:0] o_rd_flow,
    input  logic               i_rd_grant,
    input  logic [  REC_W-1:0] i_rd_rec,
    input  logic               i_rd_valid,
    input  logic [STAMP_W-1:0] i_rd_stamp,
    input  logic [STAMP_W-1:0] i_cur_stamp,

    // Other writes to the record memory this cycle
    input logic              i_upd_wr,
    input logic [FIDX_W-1:0] i_upd_flow,

    // Write slot
    output logic              o_wr_valid,
    output logic [FIDX_W-1:0] o_wr_flow,
    output logic [ REC_W-1:0] o_wr_rec,
    input  logic              i_wr_grant
);

  // One visit at most VISIT_GAP cycles apart keeps a full pass within
  // 2^SCRUB_W cycles.
  localparam int unsigned VISIT_GAP = (2 ** SCRUB_W) / FLOWS - 1;
  localparam int unsigned GAP_W = $clog2(VISIT_GAP + 1);

  // ---------------------------------------------------------------------------
  // Visit pacing
  // ---------------------------------------------------------------------------
  logic [ GAP_W-1:0] gap_r;
  logic [FIDX_W-1:0] ptr_r;
  logic              check_valid_r;
  logic [FIDX_W-1:0] check_flow_r;
  logic              check_cancel_r;
  logic              pend_valid_r;
  logic [FIDX_W-1:0] pend_flow_r;
  logic [ REC_W-1:0] pend_rec_r;

  assign o_want    = i_enable && !check_valid_r && !pend_valid_r;
  assign o_force   = i_enable && (gap_r == GAP_W'(VISIT_GAP - 1));
  assign o_rd_flow = ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
      ptr_r <= '0;
    end else if (i_rd_grant) begin
      gap_r <= '0;
      ptr_r <= (32'(ptr_r) == FLOWS - 1) ? '0 : ptr_r + FIDX_W'(1);
    end else if (i_enable && !o_force) begin
      gap_r <= gap_r + GAP_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Check
  // ---------------------------------------------------------------------------
  // The stamp difference is signed, so a record ahead of the current stamp is
  // never stale.
  logic [STAMP_W-1:0] age;
  logic               old_enough;
  logic               stale;
  logic               upd_hit_check;

  assign age = i_cur_stamp - i_rd_stamp;

  if (MIN_AGE == 0) begin : g_any_age
    assign old_enough = 1'b1;
  end else begin : g_min_age
    assign old_enough = (age >= STAMP_W'(MIN_AGE));
  end

  assign stale         = i_rd_valid && !age[STAMP_W-1] && old_enough;
  assign upd_hit_check = i_upd_wr && (i_upd_flow == check_flow_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
    end else begin
      check_valid_r <= i_rd_grant;
    end
  end

  // A write in the read cycle is not in the read data, so it cancels.
  always_ff @(posedge i_clk) begin
    if (i_rd_grant) begin
      check_flow_r   <= ptr_r;
      check_cancel_r <= i_upd_wr && (i_upd_flow == ptr_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Pending stale mark
  // ---------------------------------------------------------------------------
  // A newer write to the flow replaces the mark, because its record is fresh.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (check_valid_r) begin
      pend_valid_r <= stale && !check_cancel_r && !upd_hit_check;
    end else if (i_wr_grant || (i_upd_wr && (i_upd_flow == pend_flow_r))) begin
      pend_valid_r <= 1'b0;
    end
  end

  // The write-back keeps the record bits set in KEEP_MASK and clears the rest,
  // which must include the valid flag.
  always_ff @(posedge i_clk) begin
    if (check_valid_r) begin
      pend_flow_r <= check_flow_r;
      pend_rec_r  <= i_rd_rec & REC_W'(KEEP_MASK);
    end
  end

  assign o_wr_valid = pend_valid_r;
  assign o_wr_flow  = pend_flow_r;
  assign o_wr_rec   = pend_rec_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (VISIT_GAP >= 3)
    else $fatal(1, "scrub period too short for the flow count");
  end

  ap_grant_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_grant |-> o_want);
  ap_wr_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_grant |-> pend_valid_r);
  ap_no_wr_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_grant |-> !i_upd_wr);
`endif

endmodule
