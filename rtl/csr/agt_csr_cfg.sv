// =============================================================================
// agt_csr_cfg.sv : flow table configuration bus master
// =============================================================================

module agt_csr_cfg
  import agt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Flush engine requests (first priority)
    input  logic                 i_flush_valid,
    input  cfg_op_e              i_flush_op,
    input  logic    [FLOW_W-1:0] i_flush_flow,
    output logic                 o_flush_done,

    // Register requests
    input  logic                   i_apb_valid,
    input  cfg_op_e                i_apb_op,
    input  logic      [FLOW_W-1:0] i_apb_flow,
    input  flow_cfg_t              i_apb_data,
    output logic                   o_apb_done,
    output flow_cfg_t              o_apb_rdata,

    // Bus to the flow table copies
    output logic                    o_cfg_valid,
    output cfg_req_t                o_cfg,
    input  logic      [NUM_CFG-1:0] i_cfg_ack,
    input  flow_cfg_t [NUM_CFG-1:0] i_cfg_rdata
);

  typedef enum logic {
    OWNER_APB   = 1'b0,
    OWNER_FLUSH = 1'b1
  } cfg_owner_e;

  logic                     busy_r;
  cfg_owner_e               owner_r;
  logic       [NUM_CFG-1:0] ack_seen_r;
  flow_cfg_t                rdata_r;
  logic                     valid_r;
  cfg_req_t                 cfg_r;
  logic                     done_r;

  logic                     issue;
  logic                     issue_flush;
  logic       [NUM_CFG-1:0] ack_all;
  flow_cfg_t                rdata_nxt;

  // An operation starts only when the previous done pulse has passed, because
  // its requester still holds valid in the done cycle.
  assign issue       = !busy_r && !done_r && i_init_done && (i_flush_valid || i_apb_valid);
  assign issue_flush = i_flush_valid;
  assign ack_all     = ack_seen_r | i_cfg_ack;

  always_comb begin
    rdata_nxt = rdata_r;
    for (int unsigned u = 0; u < NUM_CFG; u++) begin
      if (i_cfg_ack[u]) begin
        rdata_nxt = rdata_nxt | i_cfg_rdata[u];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operation state
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= 1'b0;
      owner_r    <= OWNER_APB;
      ack_seen_r <= '0;
      valid_r    <= 1'b0;
      done_r     <= 1'b0;
    end else begin
      valid_r <= issue;
      done_r  <= 1'b0;
      if (issue) begin
        busy_r     <= 1'b1;
        owner_r    <= issue_flush ? OWNER_FLUSH : OWNER_APB;
        ack_seen_r <= '0;
      end else if (busy_r) begin
        if (&ack_all) begin
          busy_r     <= 1'b0;
          done_r     <= 1'b1;
          ack_seen_r <= '0;
        end else begin
          ack_seen_r <= ack_all;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rdata_r <= '0;
      if (issue_flush) begin
        cfg_r.op            <= i_flush_op;
        cfg_r.flow          <= i_flush_flow;
        cfg_r.data          <= '0;
        cfg_r.data.flushing <= (i_flush_op == CFG_FLUSH_SET);
      end else begin
        cfg_r.op   <= i_apb_op;
        cfg_r.flow <= i_apb_flow;
        cfg_r.data <= i_apb_data;
      end
    end else if (busy_r) begin
      rdata_r <= rdata_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_cfg_valid  = valid_r;
  assign o_cfg        = cfg_r;
  assign o_flush_done = done_r && (owner_r == OWNER_FLUSH);
  assign o_apb_done   = done_r && (owner_r == OWNER_APB);
  assign o_apb_rdata  = rdata_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  ap_ack_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_cfg_ack |-> busy_r);
  ap_one_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ack_seen_r & i_cfg_ack) == '0);
  ap_valid_starts_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cfg_valid |-> busy_r && ack_seen_r == '0);
  ap_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r && !(&ack_all) |=> $stable(
      o_cfg
  ));
  ap_flush_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flush_valid |-> i_flush_op inside {CFG_FLUSH_SET, CFG_FLUSH_CLR});
  ap_apb_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_valid |-> i_apb_op inside {CFG_WRITE, CFG_READ});
  ap_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cfg_valid |-> (owner_r == OWNER_FLUSH) ? i_flush_valid : i_apb_valid);
`endif

endmodule
