// =============================================================================
// agt_top_cover.sv : reset, flush and register cover points, bound into agt_top
// =============================================================================

module agt_top_cover
  import agt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sources and MAC
    input logic [NUM_SRC-1:0]                 i_src_tvalid,
    input logic [NUM_SRC-1:0]                 o_src_tready,
    input logic [NUM_SRC-1:0]                 i_src_tlast,
    input logic [NUM_SRC-1:0][TUSER_IN_W-1:0] i_src_tuser,
    input logic [NUM_SRC-1:0][ NUM_CLASS-1:0] o_src_xoff,
    input logic                               o_mac_tvalid,
    input logic                               i_mac_tready,
    input logic                               o_mac_tlast,
    input logic [NUM_CLASS-1:0]               i_mac_pause,

    // APB
    input logic                  i_apb_psel,
    input logic                  i_apb_penable,
    input logic                  i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic                  o_apb_pready,
    input logic                  o_apb_pslverr,

    // Flow queue ports
    input logic       i_deq_valid,
    input deq_req_t   i_deq,
    input logic       o_deq_ready,
    input logic       o_egr_valid,
    input egr_desc_t  i_egr,
    input logic       i_egr_ready,
    input logic       i_flush_valid,
    input flush_req_t i_flush,
    input logic       o_flush_ready,
    input logic       o_flush_done,
    input logic       o_flush_free,
    input logic       o_flush_rel_valid,
    input adm_charge_t o_flush_rel,

    // Egress packet ends and admission occupancy
    input logic      o_out_stat_valid,
    input out_stat_t o_out_stat,
    input adm_occ_t  o_occ
);

  localparam int unsigned INFLIGHT = 8;
  localparam int unsigned INFLIGHT_W = $clog2(INFLIGHT + 1);

  // ---------------------------------------------------------------------------
  // Port state
  // ---------------------------------------------------------------------------
  // The reset points read checker state on the edge where reset falls. The
  // first edge of a power-on reset would read random initial state, so the
  // sampled reset starts low and that edge is not taken for a fall.
  logic               rst_n_r = 1'b0;
  logic [NUM_SRC-1:0] beat;
  logic [NUM_SRC-1:0] in_packet_r;
  logic               mac_in_frame_r;
  logic               traffic_seen_r;
  logic               lazy_start;

  assign beat = i_src_tvalid & o_src_tready;

  src_desc_t [NUM_SRC-1:0] desc;

  for (genvar src = 0; src < NUM_SRC; src++) begin : g_desc
    assign desc[src] = src_desc_t'(i_src_tuser[src]);
  end

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
    if (!i_rst_n) begin
      in_packet_r    <= '0;
      mac_in_frame_r <= 1'b0;
      traffic_seen_r <= 1'b0;
    end else begin
      for (int unsigned src = 0; src < NUM_SRC; src++) begin
        if (beat[src]) begin
          in_packet_r[src] <= !i_src_tlast[src];
        end
      end
      if (o_mac_tvalid && i_mac_tready) begin
        mac_in_frame_r <= !o_mac_tlast;
      end
      traffic_seen_r <= traffic_seen_r || (beat != '0);
    end
  end

  // A packet started on a source whose class is already under XOFF
  always_comb begin
    lazy_start = 1'b0;
    for (int unsigned src = 0; src < NUM_SRC; src++) begin
      if (beat[src] && !in_packet_r[src]
          && o_src_xoff[src][desc[src].cls]) begin
        lazy_start = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register accesses
  // ---------------------------------------------------------------------------
  logic apb_done;
  logic apb_write_ok;
  logic flush_ctrl;
  logic mtu;
  logic flow_cfg;
  logic cells_held;

  assign apb_done     = i_apb_psel && i_apb_penable && o_apb_pready;
  assign apb_write_ok = apb_done && i_apb_pwrite && !o_apb_pslverr;
  assign flush_ctrl   = (i_apb_paddr == APB_ADDR_W'('h24));
  assign mtu          = (i_apb_paddr == APB_ADDR_W'('h14));
  assign flow_cfg     = (i_apb_paddr[19:17] == 3'b010) && (i_apb_paddr[2:0] == 3'b000);

  always_comb begin
    cells_held = 1'b0;
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      cells_held = cells_held || (o_occ.class_cells[cls] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Flush against the state of its flow
  // ---------------------------------------------------------------------------
  // Decisions are tracked from the flow queues to the end of their packet at
  // egress, which keeps decision order.
  logic                                flush_take;
  logic                                flush_run_r;
  logic                                flush_busy_r;
  logic        [FLOW_W-1:0]            flush_flow_r;
  flush_mode_e                         flush_mode_r;
  logic        [NUM_CLASS-1:0]         paused_seen_r;
  logic        [INFLIGHT-1:0][FLOW_W-1:0] inflight_flow_r;
  logic        [INFLIGHT_W-1:0]        inflight_count_r;
  logic                                sending;
  logic                                egr_push;
  logic                                flow_deq;

  assign flush_take = i_flush_valid && o_flush_ready;
  assign egr_push   = o_egr_valid && i_egr_ready;
  assign flow_deq   = flush_run_r && i_deq_valid && o_deq_ready && (i_deq.flow == flush_flow_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_run_r      <= 1'b0;
      flush_busy_r     <= 1'b0;
      inflight_count_r <= '0;
    end else begin
      if (flush_take) begin
        flush_run_r <= 1'b1;
      end else if (o_flush_done) begin
        flush_run_r <= 1'b0;
      end
      if (apb_write_ok && flush_ctrl) begin
        flush_busy_r <= 1'b1;
      end else if (o_flush_done) begin
        flush_busy_r <= 1'b0;
      end
      inflight_count_r <= inflight_count_r
                        + INFLIGHT_W'(egr_push && 32'(inflight_count_r) < INFLIGHT)
                        - INFLIGHT_W'(o_out_stat_valid && inflight_count_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (flush_take) begin
      flush_flow_r  <= i_flush.flow;
      flush_mode_r  <= i_flush.mode;
      paused_seen_r <= i_mac_pause;
    end else begin
      paused_seen_r <= paused_seen_r | i_mac_pause;
    end
    if (o_out_stat_valid) begin
      for (int unsigned slot = 0; slot + 1 < INFLIGHT; slot++) begin
        inflight_flow_r[slot] <= inflight_flow_r[slot+1];
      end
    end
    if (egr_push && 32'(inflight_count_r) < INFLIGHT) begin
      inflight_flow_r[inflight_count_r - INFLIGHT_W'(o_out_stat_valid && inflight_count_r != '0)]
          <= i_egr.flow;
    end
  end

  always_comb begin
    sending = 1'b0;
    for (int unsigned slot = 0; slot < INFLIGHT; slot++) begin
      if (32'(slot) < 32'(inflight_count_r) && inflight_flow_r[slot] == i_flush.flow) begin
        sending = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_reset_source_in_packet :
  cover property (@(posedge i_clk) rst_n_r && !i_rst_n && (in_packet_r != '0));
  cp_reset_mac_in_frame :
  cover property (@(posedge i_clk) rst_n_r && !i_rst_n && mac_in_frame_r);
  cp_reset_in_flush :
  cover property (@(posedge i_clk) rst_n_r && !i_rst_n && flush_busy_r);
  cp_first_cycle_access_and_beat :
  cover property (@(posedge i_clk) !rst_n_r && i_rst_n && i_apb_psel && (i_src_tvalid != '0));
  cp_lazy_source :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lazy_start);
  cp_flush_ctrl_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_done && i_apb_pwrite && flush_ctrl && flush_busy_r);
  cp_mtu_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) apb_write_ok && mtu && traffic_seen_r);
  cp_flow_cfg_cells_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) apb_write_ok && flow_cfg && cells_held);

  cp_flush_discard_sending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_take && i_flush.mode == FLUSH_DISCARD && sending);
  cp_flush_drain_sending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_take && i_flush.mode == FLUSH_DRAIN && sending);
  cp_flush_discard_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_run_r && flush_mode_r == FLUSH_DISCARD && o_flush_free);
  cp_flush_drain_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    flow_deq && flush_mode_r == FLUSH_DRAIN);
  cp_flush_discard_paused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_run_r && flush_mode_r == FLUSH_DISCARD && o_flush_rel_valid
    && (paused_seen_r[o_flush_rel.cls] || i_mac_pause[o_flush_rel.cls]));
  cp_flush_drain_paused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    flow_deq && flush_mode_r == FLUSH_DRAIN && paused_seen_r[i_deq.cls]);

endmodule

bind agt_top agt_top_cover u_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_src_tvalid     (i_src_tvalid),
    .o_src_tready     (o_src_tready),
    .i_src_tlast      (i_src_tlast),
    .i_src_tuser      (i_src_tuser),
    .o_src_xoff       (o_src_xoff),
    .o_mac_tvalid     (o_mac_tvalid),
    .i_mac_tready     (i_mac_tready),
    .o_mac_tlast      (o_mac_tlast),
    .i_mac_pause      (i_mac_pause),
    .i_apb_psel       (i_apb_psel),
    .i_apb_penable    (i_apb_penable),
    .i_apb_pwrite     (i_apb_pwrite),
    .i_apb_paddr      (i_apb_paddr),
    .o_apb_pready     (o_apb_pready),
    .o_apb_pslverr    (o_apb_pslverr),
    .i_deq_valid      (deq_valid),
    .i_deq            (deq),
    .o_deq_ready      (deq_ready),
    .o_egr_valid      (egr_valid),
    .i_egr            (egr),
    .i_egr_ready      (egr_ready),
    .i_flush_valid    (flush_valid),
    .i_flush          (flush),
    .o_flush_ready    (flush_ready),
    .o_flush_done     (flush_done),
    .o_flush_free     (free_pkt_valid[FREE_FLUSH] && free_pkt_ready[FREE_FLUSH]),
    .o_flush_rel_valid(rel_valid[REL_FLUSH] && rel_ready[REL_FLUSH]),
    .o_flush_rel      (rel[REL_FLUSH]),
    .o_out_stat_valid (out_stat_valid),
    .o_out_stat       (out_stat),
    .o_occ            (occ)
);
