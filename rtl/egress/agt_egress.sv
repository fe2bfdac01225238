// =============================================================================
// agt_egress.sv : cell fetch, beat budget and MAC master
// =============================================================================

module agt_egress
  import agt_pkg::*;
  import agt_egress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_fatal,

    // Decisions
    input  logic      i_egr_valid,
    input  egr_desc_t i_egr,
    output logic      o_egr_ready,
    input  logic      i_refund_valid,
    // The budget takes only the lengths of refunds and pop events.
    /* verilator lint_off UNUSEDSIGNAL */
    input  refund_t   i_refund,
    input  logic      i_pop_ev_valid,
    input  pop_ev_t   i_pop_ev,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_budget_ok,
    output logic      o_budget_near,
    output logic      o_pkt_start,

    // Cell buffer reads
    output logic                o_rd_valid,
    output cb_rd_t              o_rd,
    input  logic                i_rd_valid,
    input  logic   [DATA_W-1:0] i_rd_data,
    output logic                o_link_rd_valid,
    output logic   [CELL_W-1:0] o_link_rd_cell,
    input  logic                i_link_rd_valid,
    input  logic   [CELL_W-1:0] i_link_rd_next,
    input  logic                i_link_rd_uncorr,

    // Cell free and charge release
    output logic                     o_free_valid,
    output logic        [CELL_W-1:0] o_free_cell,
    output logic                     o_rel_valid,
    output adm_charge_t              o_rel,
    input  logic                     i_rel_ready,

    // MAC
    output logic                   o_mac_tvalid,
    input  logic                   i_mac_tready,
    output logic                   o_mac_tlast,
    output logic      [DATA_W-1:0] o_mac_tdata,
    output logic      [KEEP_W-1:0] o_mac_tkeep,
    output mac_user_t              o_mac_tuser,

    // Statistics
    output logic      o_stat_valid,
    output out_stat_t o_stat
);

  localparam int unsigned DESC_CNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned REL_CNT_W = $clog2(REL_DEPTH + 1);


  logic                         desc_room;
  logic                         desc_valid;
  egr_desc_t                    desc_head;
  logic                         desc_take;
  logic        [DESC_CNT_W-1:0] desc_count;

  logic                         meta_valid;
  beat_meta_t                   meta;
  out_beat_t                    out_in;
  out_beat_t                    out_head;
  logic                         out_room;
  logic                         out_valid;
  logic        [ OUT_CNT_W-1:0] out_count;
  logic                         beat_sent;

  logic                         rel_push;
  adm_charge_t                  rel_in;
  logic                         rel_room;
  logic        [ REL_CNT_W-1:0] rel_count;
  logic                         rel_valid;

  logic                         in_packet_r;
  logic                         pkt_start_r;

  logic                         stat_valid_r;
  out_stat_t                    stat_r;

  // ---------------------------------------------------------------------------
  // Decision queue
  // ---------------------------------------------------------------------------
  // Ports that face other units are closed as soon as reset is asserted,
  // not one edge later.
  assign o_egr_ready = i_rst_n && desc_room;

  agt_fifo #(
      .T    (egr_desc_t),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_egr_valid && o_egr_ready),
      .o_wr_ready(desc_room),
      .i_wr_data (i_egr),
      .o_rd_valid(desc_valid),
      .i_rd_ready(desc_take),
      .o_rd_data (desc_head),
      .o_count   (desc_count)
  );

  // ---------------------------------------------------------------------------
  // Fetch
  // ---------------------------------------------------------------------------
  agt_egress_fetch u_fetch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fatal         (i_fatal),
      .i_desc_valid    (desc_valid),
      .i_desc          (desc_head),
      .o_desc_take     (desc_take),
      .i_out_count     (out_count),
      .o_rd_valid      (o_rd_valid),
      .o_rd            (o_rd),
      .o_link_rd_valid (o_link_rd_valid),
      .o_link_rd_cell  (o_link_rd_cell),
      .i_link_rd_valid (i_link_rd_valid),
      .i_link_rd_next  (i_link_rd_next),
      .i_link_rd_uncorr(i_link_rd_uncorr),
      .o_meta_valid    (meta_valid),
      .o_meta          (meta),
      .o_free_valid    (o_free_valid),
      .o_free_cell     (o_free_cell),
      .o_rel_push      (rel_push),
      .o_rel           (rel_in),
      .i_rel_room      (rel_room)
  );

  // ---------------------------------------------------------------------------
  // Output FIFO and MAC master
  // ---------------------------------------------------------------------------
  // An aborted beat is a full beat cut short, so it keeps every byte.
  assign out_in.data = i_rd_data;
  assign out_in.keep = (meta.last && !meta.aborted) ? last_keep(meta.len[BEAT_OFS_W-1:0]) : '1;
  assign out_in.meta = meta;

  agt_fifo #(
      .T    (out_beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(meta_valid),
      .o_wr_ready(out_room),
      .i_wr_data (out_in),
      .o_rd_valid(out_valid),
      .i_rd_ready(i_mac_tready),
      .o_rd_data (out_head),
      .o_count   (out_count)
  );

  // The output FIFO storage has no reset, so TLAST is gated to stay known
  // while the port is idle.
  assign beat_sent           = out_valid && i_mac_tready;
  assign o_mac_tvalid        = i_rst_n && out_valid;
  assign o_mac_tlast         = out_valid && out_head.meta.last;
  assign o_mac_tdata         = out_head.data;
  assign o_mac_tkeep         = out_head.keep;
  assign o_mac_tuser.aborted = out_head.meta.aborted;
  assign o_mac_tuser.ce      = out_head.meta.ce;
  assign o_mac_tuser.cls     = out_head.meta.cls;

  // ---------------------------------------------------------------------------
  // Packet start
  // ---------------------------------------------------------------------------
  // The first beat of every packet, aborted ones included, is reported in the
  // cycle after its transfer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
      pkt_start_r <= 1'b0;
    end else begin
      pkt_start_r <= beat_sent && !in_packet_r;
      if (beat_sent) begin
        in_packet_r <= !out_head.meta.last;
      end
    end
  end

  assign o_pkt_start = pkt_start_r;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_valid_r <= 1'b0;
    end else begin
      stat_valid_r <= beat_sent && out_head.meta.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_sent && out_head.meta.last) begin
      stat_r.flow    <= out_head.meta.flow;
      stat_r.cls     <= out_head.meta.cls;
      stat_r.len     <= out_head.meta.len;
      stat_r.aborted <= out_head.meta.aborted;
    end
  end

  assign o_stat_valid = stat_valid_r;
  assign o_stat       = stat_r;

  // ---------------------------------------------------------------------------
  // Charge release
  // ---------------------------------------------------------------------------
  agt_fifo #(
      .T    (adm_charge_t),
      .DEPTH(REL_DEPTH)
  ) u_rel_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(rel_push),
      .o_wr_ready(rel_room),
      .i_wr_data (rel_in),
      .o_rd_valid(rel_valid),
      .i_rd_ready(i_rel_ready),
      .o_rd_data (o_rel),
      .o_count   (rel_count)
  );

  assign o_rel_valid = i_rst_n && rel_valid;

  // ---------------------------------------------------------------------------
  // Beat budget
  // ---------------------------------------------------------------------------
  agt_egress_budget u_budget (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_pop_valid         (i_pop_ev_valid),
      .i_pop_len           (i_pop_ev.len),
      .i_refund_valid      (i_refund_valid),
      .i_refund_charged_len(i_refund.charged_len),
      .i_refund_actual_len (i_refund.actual_len),
      .i_beat_sent         (beat_sent),
      .o_budget_ok         (o_budget_ok),
      .o_budget_near       (o_budget_near)
  );

`ifndef SYNTHESIS
  ap_egr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_egr_valid && !o_egr_ready |=> i_egr_valid && $stable(
      i_egr
  ));
  ap_read_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid == meta_valid);
  ap_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_valid |-> out_room);
  ap_rel_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_push |-> rel_room);
  ap_mac_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mac_tvalid && !i_mac_tready |=> o_mac_tvalid && $stable(
      o_mac_tdata
  ) && $stable(
      o_mac_tkeep
  ) && $stable(
      o_mac_tlast
  ) && $stable(
      o_mac_tuser
  ));
  ap_rel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
      o_rel
  ));
  ap_mac_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_packet_r |-> o_mac_tvalid);
  ap_desc_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(desc_count) <= DESC_DEPTH);
  ap_rel_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(rel_count) <= REL_DEPTH);
`endif

endmodule
