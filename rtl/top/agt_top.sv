// =============================================================================
// agt_top.sv : Agouti-TM egress traffic manager instance
// =============================================================================

module agt_top
  import agt_pkg::*;
#(
    parameter int unsigned FLOWS       = 16384,
    parameter int unsigned CELLS       = 8192,
    parameter int unsigned TIERS       = 32,
    parameter int unsigned WHEEL_SLOTS = 4096,
    parameter int unsigned SLOT_CYCLES = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // Sources
    input  logic [NUM_SRC-1:0]                 i_src_tvalid,
    output logic [NUM_SRC-1:0]                 o_src_tready,
    input  logic [NUM_SRC-1:0]                 i_src_tlast,
    input  logic [NUM_SRC-1:0][    DATA_W-1:0] i_src_tdata,
    input  logic [NUM_SRC-1:0][    KEEP_W-1:0] i_src_tkeep,
    input  logic [NUM_SRC-1:0][TUSER_IN_W-1:0] i_src_tuser,
    output logic [NUM_SRC-1:0][ NUM_CLASS-1:0] o_src_xoff,

    // MAC
    output logic                   o_mac_tvalid,
    input  logic                   i_mac_tready,
    output logic                   o_mac_tlast,
    output logic [     DATA_W-1:0] o_mac_tdata,
    output logic [     KEEP_W-1:0] o_mac_tkeep,
    output logic [TUSER_OUT_W-1:0] o_mac_tuser,
    input  logic [  NUM_CLASS-1:0] i_mac_pause,

    // APB4 slave
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic [             2:0] i_apb_pprot,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,

    // Interrupt
    output logic o_irq
);

  localparam int unsigned ENTRIES = NUM_CLASS * TIERS;

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  // Status and time
  logic        [      TIME_W-1:0]                now;
  logic        [    NUM_INIT-1:0]                unit_init_done;
  logic                                          init_done;
  logic                                          fatal;
  logic        [     NUM_ECC-1:0]                ecc_corr;
  logic        [     NUM_ECC-1:0]                ecc_fatal;

  // Error injection, capture and audit
  ecc_inject_t                                   ecc_inject;
  logic        [     NUM_ECC-1:0]                ecc_inject_done;
  ecc_capt_t   [     NUM_MEM-1:0]                ecc_capt;
  audit_rpt_t                                    audit;

  // Configuration
  class_cfg_t  [   NUM_CLASS-1:0]                class_cfg;
  logic        [   NUM_CLASS-1:0]                class_busy;
  logic        [   NUM_CLASS-1:0]                rank_class_busy;
  logic        [   NUM_CLASS-1:0]                tiers_class_busy;
  logic        [   NUM_CLASS-1:0][  VALUE_W-1:0] vtime;
  logic                                          weight_wr_valid;
  logic        [      LIST_W-1:0]                weight_wr_list;
  logic        [    WEIGHT_W-1:0]                weight_wr_value;
  logic        [      LIST_W-1:0]                weight_rd_list;
  logic        [    WEIGHT_W-1:0]                weight_rd_value;
  logic        [       LEN_W-1:0]                mtu;
  logic        [        FLOW_W:0]                flow_count;
  logic        [  CELL_CNT_W-1:0]                shared_cells;
  port_cfg_t                                     port_cfg;
  logic                                          cfg_valid;
  cfg_req_t                                      cfg;
  logic        [     NUM_CFG-1:0]                cfg_ack;
  flow_cfg_t   [     NUM_CFG-1:0]                cfg_rdata;

  // Admission
  logic                                          adm_req_valid;
  adm_req_t                                      adm_req;
  logic                                          adm_rsp_valid;
  adm_rsp_t                                      adm_rsp;
  logic        [     NUM_SRC-1:0][NUM_CLASS-1:0] adm_hold;
  logic        [     NUM_SRC-1:0]                stage_valid;
  logic        [     NUM_SRC-1:0][  CLASS_W-1:0] stage_cls;
  logic        [     NUM_SRC-1:0][    LEN_W-1:0] stage_len;
  logic        [     NUM_SRC-1:0]                stage_next_valid;
  logic        [     NUM_SRC-1:0][  CLASS_W-1:0] stage_next_cls;
  logic        [     NUM_SRC-1:0][    LEN_W-1:0] stage_next_len;
  logic        [     NUM_SRC-1:0]                stage_pop;
  logic        [     NUM_REL-1:0]                rel_valid;
  adm_charge_t [     NUM_REL-1:0]                rel;
  logic        [     NUM_REL-1:0]                rel_ready;
  adm_occ_t                                      occ;
  logic        [     NUM_SRC-1:0][NUM_CLASS-1:0] xoff_ev;

  // Cell buffer
  logic                                          alloc_valid;
  logic        [      CELL_W-1:0]                alloc_cell;
  logic                                          alloc_take;
  logic                                          cb_wr_valid;
  cb_wr_t                                        cb_wr;
  logic                                          cb_wr_ready;
  logic        [    WR_SEQ_W-1:0]                cb_wr_done_seq;
  logic                                          cb_link_wr_valid;
  cb_link_t                                      cb_link_wr;
  logic                                          cb_rd_valid;
  cb_rd_t                                        cb_rd;
  logic                                          cb_rd_data_valid;
  logic        [      DATA_W-1:0]                cb_rd_data;
  logic                                          link_rd_valid;
  logic        [      CELL_W-1:0]                link_rd_cell;
  logic                                          link_rd_data_valid;
  logic        [      CELL_W-1:0]                link_rd_next;
  logic                                          link_rd_uncorr;
  logic                                          cell_free_valid;
  logic        [      CELL_W-1:0]                cell_free;
  logic        [NUM_FREE_PKT-1:0]                free_pkt_valid;
  free_pkt_t   [NUM_FREE_PKT-1:0]                free_pkt;
  logic        [NUM_FREE_PKT-1:0]                free_pkt_ready;
  logic        [  CELL_CNT_W-1:0]                free_count;

  // Flow queues
  logic                                          enq_valid;
  enq_req_t                                      enq;
  logic                                          enq_ready;
  logic                                          deq_valid;
  deq_req_t                                      deq;
  logic                                          deq_ready;
  logic                                          egr_valid;
  egr_desc_t                                     egr;
  logic                                          egr_ready;
  logic                                          refund_valid;
  refund_t                                       refund;
  logic                                          fev_valid;
  flow_ev_t                                      fev;
  logic                                          fev_ready;
  logic                                          flush_valid;
  flush_req_t                                    flush;
  logic                                          flush_ready;
  logic                                          flush_done;
  logic        [      FLOW_W-1:0]                flush_query_flow;
  logic                                          flush_busy;

  // Scheduling
  logic                                          rank_req_valid;
  rank_req_t                                     rank_req;
  logic                                          rank_req_ready;
  logic                                          app_valid;
  tier_app_t                                     app;
  logic                                          app_ready;
  logic                                          push_valid;
  pifo_entry_t                                   push;
  logic                                          push_ready;
  logic                                          pop_valid;
  pifo_entry_t                                   pop;
  logic                                          pop_ready;
  logic                                          slot_end;
  logic                                          pop_ev_valid;
  pop_ev_t                                       pop_ev;
  logic        [   NUM_CLASS-1:0]                class_over_max;
  logic        [   NUM_CLASS-1:0]                class_under_min;
  logic        [   NUM_CLASS-1:0]                class_max_short;
  logic        [   NUM_CLASS-1:0]                class_max_near;
  logic                                          port_max_short;
  logic                                          port_max_near;
  logic                                          port_over_max;
  logic                                          budget_ok;
  logic                                          budget_near;
  logic                                          pkt_start;

  // Outputs
  logic        [     NUM_SRC-1:0]                src_tready;

  // Statistics
  logic                                          in_stat_valid;
  in_stat_t                                      in_stat;
  logic                                          out_stat_valid;
  out_stat_t                                     out_stat;
  mac_user_t                                     mac_user;

  // Ready is combinational from valid, so it is held low here while i_rst_n
  // is low. The registers are reset only at the next edge.
  assign o_src_tready = src_tready & {NUM_SRC{i_rst_n}};
  assign o_mac_tuser  = mac_user;

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------
  agt_ingress #(
      .FLOWS(FLOWS),
      .CELLS(CELLS)
  ) u_ingress (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (init_done),
      .i_fatal           (fatal),
      .i_now             (now),
      .i_src_tvalid      (i_src_tvalid),
      .o_src_tready      (src_tready),
      .i_src_tlast       (i_src_tlast),
      .i_src_tdata       (i_src_tdata),
      .i_src_tkeep       (i_src_tkeep),
      .i_src_tuser       (i_src_tuser),
      .o_adm_req_valid   (adm_req_valid),
      .o_adm_req         (adm_req),
      .i_adm_rsp_valid   (adm_rsp_valid),
      .i_adm_rsp         (adm_rsp),
      .i_adm_hold        (adm_hold),
      .o_stage_valid     (stage_valid),
      .o_stage_cls       (stage_cls),
      .o_stage_len       (stage_len),
      .o_stage_next_valid(stage_next_valid),
      .o_stage_next_cls  (stage_next_cls),
      .o_stage_next_len  (stage_next_len),
      .o_stage_pop       (stage_pop),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_cell      (alloc_cell),
      .o_alloc_take      (alloc_take),
      .o_cb_wr_valid     (cb_wr_valid),
      .o_cb_wr           (cb_wr),
      .i_cb_wr_ready     (cb_wr_ready),
      .i_cb_wr_done_seq  (cb_wr_done_seq),
      .o_cb_link_wr_valid(cb_link_wr_valid),
      .o_cb_link_wr      (cb_link_wr),
      .o_free_valid      (free_pkt_valid[FREE_INGRESS]),
      .o_free            (free_pkt[FREE_INGRESS]),
      .i_free_ready      (free_pkt_ready[FREE_INGRESS]),
      .o_rel_valid       (rel_valid[REL_INGRESS]),
      .o_rel             (rel[REL_INGRESS]),
      .i_rel_ready       (rel_ready[REL_INGRESS]),
      .o_enq_valid       (enq_valid),
      .o_enq             (enq),
      .i_enq_ready       (enq_ready),
      .i_flush_query_flow(flush_query_flow),
      .o_flush_busy      (flush_busy),
      .o_stat_valid      (in_stat_valid),
      .o_stat            (in_stat)
  );

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  agt_admit #(
      .FLOWS(FLOWS),
      .CELLS(CELLS)
  ) u_admit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (init_done),
      .i_fatal           (fatal),
      .o_init_done       (unit_init_done[INIT_ADMIT]),
      .i_adm_req_valid   (adm_req_valid),
      .i_adm_req         (adm_req),
      .o_adm_rsp_valid   (adm_rsp_valid),
      .o_adm_rsp         (adm_rsp),
      .o_adm_hold        (adm_hold),
      .i_stage_valid     (stage_valid),
      .i_stage_cls       (stage_cls),
      .i_stage_len       (stage_len),
      .i_stage_next_valid(stage_next_valid),
      .i_stage_next_cls  (stage_next_cls),
      .i_stage_next_len  (stage_next_len),
      .i_stage_pop       (stage_pop),
      .o_src_xoff        (o_src_xoff),
      .i_rel_valid       (rel_valid),
      .i_rel             (rel),
      .o_rel_ready       (rel_ready),
      .i_class_cfg       (class_cfg),
      .i_mtu             (mtu),
      .i_flow_count      (flow_count),
      .i_shared_cells    (shared_cells),
      .i_cfg_valid       (cfg_valid),
      .i_cfg             (cfg),
      .o_cfg_ack         (cfg_ack[CFG_ADMIT]),
      .o_cfg_rdata       (cfg_rdata[CFG_ADMIT]),
      .o_occ             (occ),
      .o_xoff_ev         (xoff_ev)
  );

  // ---------------------------------------------------------------------------
  // Cell buffer
  // ---------------------------------------------------------------------------
  agt_cellbuf #(
      .CELLS(CELLS)
  ) u_cellbuf (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (unit_init_done[INIT_CELLBUF]),
      .o_alloc_valid   (alloc_valid),
      .o_alloc_cell    (alloc_cell),
      .i_alloc_take    (alloc_take),
      .i_wr_valid      (cb_wr_valid),
      .i_wr            (cb_wr),
      .o_wr_ready      (cb_wr_ready),
      .o_wr_done_seq   (cb_wr_done_seq),
      .i_link_wr_valid (cb_link_wr_valid),
      .i_link_wr       (cb_link_wr),
      .i_rd_valid      (cb_rd_valid),
      .i_rd            (cb_rd),
      .o_rd_valid      (cb_rd_data_valid),
      .o_rd_data       (cb_rd_data),
      .i_link_rd_valid (link_rd_valid),
      .i_link_rd_cell  (link_rd_cell),
      .o_link_rd_valid (link_rd_data_valid),
      .o_link_rd_next  (link_rd_next),
      .o_link_rd_uncorr(link_rd_uncorr),
      .i_free_valid    (cell_free_valid),
      .i_free_cell     (cell_free),
      .i_free_pkt_valid(free_pkt_valid),
      .i_free_pkt      (free_pkt),
      .o_free_pkt_ready(free_pkt_ready),
      .o_free_count    (free_count),
      .o_ecc_corr      (ecc_corr[ECC_CELLBUF]),
      .o_ecc_fatal     (ecc_fatal[ECC_CELLBUF]),
      .i_ecc_inject    (ecc_inject),
      .o_injected      (ecc_inject_done[ECC_CELLBUF]),
      .o_ecc_capt_list (ecc_capt[MEM_FREE_LIST]),
      .o_ecc_capt_link (ecc_capt[MEM_CELL_LINK]),
      .o_audit         (audit)
  );

  // ---------------------------------------------------------------------------
  // Flow queues
  // ---------------------------------------------------------------------------
  agt_flowq #(
      .FLOWS(FLOWS),
      .CELLS(CELLS)
  ) u_flowq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_now             (now),
      .o_init_done       (unit_init_done[INIT_FLOWQ]),
      .i_enq_valid       (enq_valid),
      .i_enq             (enq),
      .o_enq_ready       (enq_ready),
      .i_deq_valid       (deq_valid),
      .i_deq             (deq),
      .o_deq_ready       (deq_ready),
      .o_egr_valid       (egr_valid),
      .o_egr             (egr),
      .i_egr_ready       (egr_ready),
      .o_refund_valid    (refund_valid),
      .o_refund          (refund),
      .o_fev_valid       (fev_valid),
      .o_fev             (fev),
      .i_fev_ready       (fev_ready),
      .i_flush_valid     (flush_valid),
      .i_flush           (flush),
      .o_flush_ready     (flush_ready),
      .o_flush_done      (flush_done),
      .o_flush_query_flow(flush_query_flow),
      .i_flush_busy      (flush_busy),
      .o_free_valid      (free_pkt_valid[FREE_FLUSH]),
      .o_free            (free_pkt[FREE_FLUSH]),
      .i_free_ready      (free_pkt_ready[FREE_FLUSH]),
      .o_rel_valid       (rel_valid[REL_FLUSH]),
      .o_rel             (rel[REL_FLUSH]),
      .i_rel_ready       (rel_ready[REL_FLUSH]),
      .o_ecc_corr        (ecc_corr[ECC_FLOWQ]),
      .o_ecc_fatal       (ecc_fatal[ECC_FLOWQ]),
      .i_ecc_inject      (ecc_inject),
      .o_injected        (ecc_inject_done[ECC_FLOWQ]),
      .o_ecc_capt_rec    (ecc_capt[MEM_FLOW_RECORD]),
      .o_ecc_capt_next   (ecc_capt[MEM_PACKET_NEXT])
  );

  // ---------------------------------------------------------------------------
  // Pacing and shapers
  // ---------------------------------------------------------------------------
  agt_pace #(
      .FLOWS      (FLOWS),
      .WHEEL_SLOTS(WHEEL_SLOTS),
      .SLOT_CYCLES(SLOT_CYCLES)
  ) u_pace (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_now            (now),
      .o_init_done      (unit_init_done[INIT_PACE]),
      .i_fev_valid      (fev_valid),
      .i_fev            (fev),
      .o_fev_ready      (fev_ready),
      .o_req_valid      (rank_req_valid),
      .o_req            (rank_req),
      .i_req_ready      (rank_req_ready),
      .i_pop_ev_valid   (pop_ev_valid),
      .i_pop_ev         (pop_ev),
      .i_refund_valid   (refund_valid),
      .i_refund         (refund),
      .o_class_over_max (class_over_max),
      .o_class_under_min(class_under_min),
      .o_port_over_max  (port_over_max),
      .o_class_max_short(class_max_short),
      .o_class_max_near (class_max_near),
      .o_port_max_short (port_max_short),
      .o_port_max_near  (port_max_near),
      .i_class_cfg      (class_cfg),
      .i_port_cfg       (port_cfg),
      .i_mtu            (mtu),
      .i_cfg_valid      (cfg_valid),
      .i_cfg            (cfg),
      .o_cfg_ack        (cfg_ack[CFG_PACE]),
      .o_cfg_rdata      (cfg_rdata[CFG_PACE]),
      .o_ecc_corr       (ecc_corr[ECC_PACE]),
      .o_ecc_fatal      (ecc_fatal[ECC_PACE]),
      .i_ecc_inject     (ecc_inject),
      .o_injected       (ecc_inject_done[ECC_PACE]),
      .o_ecc_capt_slot  (ecc_capt[MEM_WHEEL_SLOT]),
      .o_ecc_capt_node  (ecc_capt[MEM_WHEEL_NODE])
  );

  // ---------------------------------------------------------------------------
  // Rank
  // ---------------------------------------------------------------------------
  agt_rank #(
      .FLOWS(FLOWS),
      .TIERS(TIERS)
  ) u_rank (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_now            (now),
      .o_init_done      (unit_init_done[INIT_RANK]),
      .i_req_valid      (rank_req_valid),
      .i_req            (rank_req),
      .o_req_ready      (rank_req_ready),
      .o_app_valid      (app_valid),
      .o_app            (app),
      .i_app_ready      (app_ready),
      .i_pop_ev_valid   (pop_ev_valid),
      .i_pop_ev         (pop_ev),
      .i_refund_valid   (refund_valid),
      .i_refund_empty   (refund.empty),
      .i_pkt_start      (pkt_start),
      .o_vtime          (vtime),
      .i_class_cfg      (class_cfg),
      .i_cfg_valid      (cfg_valid),
      .i_cfg            (cfg),
      .o_cfg_ack        (cfg_ack[CFG_RANK]),
      .o_cfg_rdata      (cfg_rdata[CFG_RANK]),
      .o_class_busy     (rank_class_busy),
      .i_weight_wr_valid(weight_wr_valid),
      .i_weight_wr_list (weight_wr_list),
      .i_weight_wr_value(weight_wr_value),
      .i_weight_rd_list (weight_rd_list),
      .o_weight_rd_value(weight_rd_value)
  );

  // ---------------------------------------------------------------------------
  // Tier lists
  // ---------------------------------------------------------------------------
  agt_tiers #(
      .FLOWS(FLOWS),
      .TIERS(TIERS)
  ) u_tiers (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_now         (now),
      .o_init_done   (unit_init_done[INIT_TIERS]),
      .i_app_valid   (app_valid),
      .i_app         (app),
      .o_app_ready   (app_ready),
      .o_push_valid  (push_valid),
      .o_push        (push),
      .i_push_ready  (push_ready),
      .i_pop_valid   (pop_valid),
      .i_pop         (pop),
      .o_pop_ready   (pop_ready),
      .i_slot_end    (slot_end),
      .o_deq_valid   (deq_valid),
      .o_deq         (deq),
      .i_deq_ready   (deq_ready),
      .o_pop_ev_valid(pop_ev_valid),
      .o_pop_ev      (pop_ev),
      .i_class_cfg   (class_cfg),
      .o_class_busy  (tiers_class_busy),
      .o_ecc_corr    (ecc_corr[ECC_TIERS]),
      .o_ecc_fatal   (ecc_fatal[ECC_TIERS]),
      .i_ecc_inject  (ecc_inject),
      .o_injected    (ecc_inject_done[ECC_TIERS]),
      .o_ecc_capt    (ecc_capt[MEM_TIER_NODE])
  );

  // A class is busy from the lookup of its flow in the rank pipeline to the
  // decision that empties its last list
  assign class_busy = rank_class_busy | tiers_class_busy;

  // ---------------------------------------------------------------------------
  // PIFO
  // ---------------------------------------------------------------------------
  agt_pifo #(
      .ENTRIES(ENTRIES)
  ) u_pifo (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_now            (now),
      .i_push_valid     (push_valid),
      .i_push           (push),
      .o_push_ready     (push_ready),
      .o_pop_valid      (pop_valid),
      .o_pop            (pop),
      .i_pop_ready      (pop_ready),
      .o_slot_end       (slot_end),
      .i_class_paused   (i_mac_pause),
      .i_class_over_max (class_over_max),
      .i_class_under_min(class_under_min),
      .i_port_over_max  (port_over_max),
      .i_class_max_short(class_max_short),
      .i_class_max_near (class_max_near),
      .i_port_max_short (port_max_short),
      .i_port_max_near  (port_max_near),
      .i_budget_ok      (budget_ok),
      .i_budget_near    (budget_near),
      .i_class_cfg      (class_cfg),
      .i_vtime          (vtime),
      // Occupancy is read by the unit testbenches only
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count          ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Egress
  // ---------------------------------------------------------------------------
  agt_egress u_egress (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fatal         (fatal),
      .i_egr_valid     (egr_valid),
      .i_egr           (egr),
      .o_egr_ready     (egr_ready),
      .i_refund_valid  (refund_valid),
      .i_refund        (refund),
      .i_pop_ev_valid  (pop_ev_valid),
      .i_pop_ev        (pop_ev),
      .o_budget_ok     (budget_ok),
      .o_budget_near   (budget_near),
      .o_pkt_start     (pkt_start),
      .o_rd_valid      (cb_rd_valid),
      .o_rd            (cb_rd),
      .i_rd_valid      (cb_rd_data_valid),
      .i_rd_data       (cb_rd_data),
      .o_link_rd_valid (link_rd_valid),
      .o_link_rd_cell  (link_rd_cell),
      .i_link_rd_valid (link_rd_data_valid),
      .i_link_rd_next  (link_rd_next),
      .i_link_rd_uncorr(link_rd_uncorr),
      .o_free_valid    (cell_free_valid),
      .o_free_cell     (cell_free),
      .o_rel_valid     (rel_valid[REL_EGRESS]),
      .o_rel           (rel[REL_EGRESS]),
      .i_rel_ready     (rel_ready[REL_EGRESS]),
      .o_mac_tvalid    (o_mac_tvalid),
      .i_mac_tready    (i_mac_tready),
      .o_mac_tlast     (o_mac_tlast),
      .o_mac_tdata     (o_mac_tdata),
      .o_mac_tkeep     (o_mac_tkeep),
      .o_mac_tuser     (mac_user),
      .o_stat_valid    (out_stat_valid),
      .o_stat          (out_stat)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  agt_csr #(
      .FLOWS(FLOWS),
      .CELLS(CELLS),
      .TIERS(TIERS)
  ) u_csr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_apb_psel       (i_apb_psel),
      .i_apb_penable    (i_apb_penable),
      .i_apb_pwrite     (i_apb_pwrite),
      .i_apb_paddr      (i_apb_paddr),
      .i_apb_pwdata     (i_apb_pwdata),
      .i_apb_pstrb      (i_apb_pstrb),
      .i_apb_pprot      (i_apb_pprot),
      .o_apb_pready     (o_apb_pready),
      .o_apb_prdata     (o_apb_prdata),
      .o_apb_pslverr    (o_apb_pslverr),
      .o_irq            (o_irq),
      .o_now            (now),
      .i_init_done      (unit_init_done),
      .o_init_done      (init_done),
      .o_fatal          (fatal),
      .o_class_cfg      (class_cfg),
      .i_class_busy     (class_busy),
      .o_weight_wr_valid(weight_wr_valid),
      .o_weight_wr_list (weight_wr_list),
      .o_weight_wr_value(weight_wr_value),
      .o_weight_rd_list (weight_rd_list),
      .i_weight_rd_value(weight_rd_value),
      .o_mtu            (mtu),
      .o_flow_count     (flow_count),
      .o_shared_cells   (shared_cells),
      .o_port_cfg       (port_cfg),
      .o_cfg_valid      (cfg_valid),
      .o_cfg            (cfg),
      .i_cfg_ack        (cfg_ack),
      .i_cfg_rdata      (cfg_rdata),
      .o_flush_valid    (flush_valid),
      .o_flush          (flush),
      .i_flush_ready    (flush_ready),
      .i_flush_done     (flush_done),
      .i_in_stat_valid  (in_stat_valid),
      .i_in_stat        (in_stat),
      .i_out_stat_valid (out_stat_valid),
      .i_out_stat       (out_stat),
      .i_xoff_ev        (xoff_ev),
      .i_occ            (occ),
      .i_free_count     (free_count),
      .i_ecc_corr       (ecc_corr),
      .i_ecc_fatal      (ecc_fatal),
      .i_ecc_capt       (ecc_capt),
      .i_injected       (ecc_inject_done),
      .o_ecc_inject     (ecc_inject),
      .i_audit          (audit)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> o_src_tready == '0 && !o_mac_tvalid && !o_apb_pready && !o_irq);
`endif

endmodule
