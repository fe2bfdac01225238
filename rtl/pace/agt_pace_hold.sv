// =============================================================================
// agt_pace_hold.sv : released flows held to their release cycle
// =============================================================================

module agt_pace_hold
  import agt_pkg::*;
#(
    parameter  int unsigned DEPTH      = 16,
    parameter  int unsigned SLOT_SHIFT = 8,
    localparam int unsigned IDX_W      = $clog2(DEPTH)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Entries live within one slot, so the low bits of time are enough.
    input logic [TIME_W-1:0] i_now,
    /* verilator lint_on UNUSEDSIGNAL */

    // Flow due later in the current slot
    input  logic                       i_wr_valid,
    input  rank_req_t                  i_wr,
    input  logic      [SLOT_SHIFT-1:0] i_wr_at,
    output logic                       o_wr_room,

    // Flow whose release cycle has come
    output logic      o_rd_valid,
    output rank_req_t o_rd,
    input  logic      i_rd_ready,

    output logic [IDX_W:0] o_count
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  logic      [     DEPTH-1:0] valid_r;
  logic      [     DEPTH-1:0] due_r;
  logic      [     DEPTH-1:0] parity_r;
  logic      [SLOT_SHIFT-1:0] at_r        [DEPTH];
  rank_req_t                  req_r       [DEPTH];

  logic                       free_found;
  logic      [     DEPTH-1:0] free_onehot;
  logic      [     DEPTH-1:0] out_onehot;
  logic      [     IDX_W-1:0] out_idx;
  logic      [     DEPTH-1:0] wr_onehot;
  logic      [     DEPTH-1:0] rd_onehot;
  logic      [     DEPTH-1:0] reached;
  logic                       now_parity;
  logic      [SLOT_SHIFT-1:0] now_at;

  assign now_parity = i_now[SLOT_SHIFT];
  assign now_at     = i_now[SLOT_SHIFT-1:0];

  agt_find_first #(
      .N(DEPTH)
  ) u_free (
      .i_vec   (~valid_r),
      .o_found (free_found),
      // The free entry is written through its one-hot select
      /* verilator lint_off PINCONNECTEMPTY */
      .o_idx   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_onehot(free_onehot)
  );

  agt_find_first #(
      .N(DEPTH)
  ) u_out (
      .i_vec   (valid_r & due_r),
      .o_found (o_rd_valid),
      .o_idx   (out_idx),
      .o_onehot(out_onehot)
  );

  assign o_wr_room = free_found;
  assign wr_onehot = i_wr_valid ? free_onehot : '0;
  assign rd_onehot = (o_rd_valid && i_rd_ready) ? out_onehot : '0;
  assign o_rd      = req_r[out_idx];

  // An entry is due once its cycle is reached or its slot has ended. Due is
  // kept, so an entry that waits for the output never looks early again.
  always_comb begin
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      reached[idx] = (parity_r[idx] != now_parity) || (now_at >= at_r[idx]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      due_r   <= '0;
    end else begin
      valid_r <= (valid_r & ~rd_onehot) | wr_onehot;
      due_r   <= (due_r | reached) & valid_r & ~rd_onehot;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      if (wr_onehot[idx]) begin
        at_r[idx]     <= i_wr_at;
        parity_r[idx] <= now_parity;
        req_r[idx]    <= i_wr;
      end
    end
  end

  always_comb begin
    o_count = '0;
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      o_count = o_count + (IDX_W + 1)'(valid_r[idx]);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_write_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> o_wr_room);
  ap_write_future :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> i_wr_at > now_at);
  ap_out_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid && (parity_r[out_idx] == now_parity) |-> now_at > at_r[out_idx]);
`endif

endmodule
