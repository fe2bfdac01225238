// =============================================================================
// agt_admit_cover.sv : admission and XOFF cover points, bound into agt_admit
// =============================================================================

module agt_admit_cover
  import agt_pkg::*;
#(
    parameter int unsigned FLOWS = 16384
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ports of agt_admit
    input logic                                       i_init_done,
    input logic                                       i_fatal,
    input logic                                       i_adm_req_valid,
    input adm_req_t                                   i_adm_req,
    input logic                                       o_adm_rsp_valid,
    input adm_rsp_t                                   o_adm_rsp,
    input logic       [   NUM_SRC-1:0][NUM_CLASS-1:0] o_adm_hold,
    input logic       [   NUM_SRC-1:0]                i_stage_valid,
    input logic       [   NUM_SRC-1:0][  CLASS_W-1:0] i_stage_cls,
    input logic       [   NUM_SRC-1:0]                i_stage_next_valid,
    input logic       [   NUM_SRC-1:0]                i_stage_pop,
    input logic                                       i_cfg_hold,
    input logic       [   NUM_SRC-1:0][NUM_CLASS-1:0] o_src_xoff,
    input logic       [   NUM_SRC-1:0][NUM_CLASS-1:0] o_xoff_ev,
    input class_cfg_t [ NUM_CLASS-1:0]                i_class_cfg,
    input logic       [     LEN_W-1:0]                i_mtu,
    input logic       [      FLOW_W:0]                i_flow_count,
    input logic       [CELL_CNT_W-1:0]                i_shared_cells,
    input adm_occ_t                                   o_occ
);

  // Jumbo: more cells than the largest standard frame
  localparam logic [LEN_W-1:0] JUMBO_LEN = LEN_W'(9000);

  // ---------------------------------------------------------------------------
  // Terms
  // ---------------------------------------------------------------------------
  logic                              running_r;
  logic [NUM_SRC-1:0]                xon;
  logic [NUM_SRC-1:0][NUM_CLASS-1:0] xoff_r;
  logic                              jumbo_hdrm_full;
  logic [CLASS_W-1:0]                req_cls;
  logic                              cfg_hold_r;
  logic                              pool_hold;
  logic [NUM_SRC-1:0]                staged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= i_init_done && !i_fatal;
    end
    xoff_r     <= o_src_xoff;
    cfg_hold_r <= i_cfg_hold;
    for (int unsigned src = 0; src < NUM_SRC; src++) begin
      staged_r[src] <= i_stage_pop[src] ? i_stage_next_valid[src] : i_stage_valid[src];
    end
  end

  always_comb begin
    for (int unsigned src = 0; src < NUM_SRC; src++) begin
      xon[src] = running_r && i_init_done && !i_fatal && ((xoff_r[src] & ~o_src_xoff[src]) != '0);
    end
  end

  // A table access holds every source for a cycle, and a first beat staged in
  // the last cycle is held for one. Only the pool hold of a lossless first beat
  // staged before counts.
  always_comb begin
    pool_hold = 1'b0;
    for (int unsigned src = 0; src < NUM_SRC; src++) begin
      pool_hold = pool_hold || (i_stage_valid[src] && staged_r[src] &&
          o_adm_hold[src][i_stage_cls[src]] && i_class_cfg[i_stage_cls[src]].lossless);
    end
    pool_hold = pool_hold && !cfg_hold_r;
  end

  assign req_cls = i_adm_req.desc.cls;
  assign jumbo_hdrm_full = i_adm_req_valid && i_class_cfg[req_cls].lossless
                           && (i_adm_req.desc.len >= JUMBO_LEN)
                           && (i_class_cfg[req_cls].hdrm_cells != '0)
                           && (o_occ.hdrm_cells[req_cls] == i_class_cfg[req_cls].hdrm_cells);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // Cover points in a generate loop are merged into one by Verilator, so every source is
  // written out.
  cp_xoff_source_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_xoff_ev[0] != '0);
  cp_xoff_source_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_xoff_ev[1] != '0);
  cp_xoff_source_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_xoff_ev[2] != '0);
  cp_xoff_source_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_xoff_ev[3] != '0);
  cp_xon_source_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) xon[0]);
  cp_xon_source_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) xon[1]);
  cp_xon_source_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) xon[2]);
  cp_xon_source_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) xon[3]);

  cp_pool_headroom :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adm_rsp_valid && o_adm_rsp.verdict == ADM_ACCEPT && o_adm_rsp.charge.pool == POOL_HEADROOM);
  cp_pool_beyond :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adm_rsp_valid && o_adm_rsp.verdict == ADM_ACCEPT && o_adm_rsp.charge.pool == POOL_BEYOND);
  cp_jumbo_headroom_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) jumbo_hdrm_full);
  cp_hold_no_shared :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pool_hold && (o_occ.shared_cells >= i_shared_cells));
  cp_len_mtu :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_adm_req_valid && i_adm_req.desc.len == i_mtu);
  cp_flow_at_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_adm_req_valid && (FLOW_W + 1)'(i_adm_req.desc.flow) == i_flow_count);

  // A flow id equal to FLOWS exists only below the full flow id range
  if (FLOWS < (1 << FLOW_W)) begin : g_reduced
    cp_flow_at_flows :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_adm_req_valid && 32'(i_adm_req.desc.flow) == FLOWS);
  end

endmodule

bind agt_admit agt_admit_cover #(
    .FLOWS(FLOWS)
) u_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_init_done       (i_init_done),
    .i_fatal           (i_fatal),
    .i_adm_req_valid   (i_adm_req_valid),
    .i_adm_req         (i_adm_req),
    .o_adm_rsp_valid   (o_adm_rsp_valid),
    .o_adm_rsp         (o_adm_rsp),
    .o_adm_hold        (o_adm_hold),
    .i_stage_valid     (i_stage_valid),
    .i_stage_cls       (i_stage_cls),
    .i_stage_next_valid(i_stage_next_valid),
    .i_stage_pop       (i_stage_pop),
    .i_cfg_hold        (cfg_state_nxt == CFG_ST_SLOT),
    .o_src_xoff        (o_src_xoff),
    .o_xoff_ev         (o_xoff_ev),
    .i_class_cfg       (i_class_cfg),
    .i_mtu             (i_mtu),
    .i_flow_count      (i_flow_count),
    .i_shared_cells    (i_shared_cells),
    .o_occ             (o_occ)
);
