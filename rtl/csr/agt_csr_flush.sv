// =============================================================================
// agt_csr_flush.sv : flow flush sequencer
// =============================================================================

module agt_csr_flush
  import agt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Start from FLUSH_CTRL
    input  logic       i_start,
    input  flush_req_t i_start_req,
    output logic       o_busy,
    output logic       o_done,

    // Configuration bus steps
    output logic                 o_cfg_valid,
    output cfg_op_e              o_cfg_op,
    output logic    [FLOW_W-1:0] o_cfg_flow,
    input  logic                 i_cfg_done,

    // Flow queue
    output logic       o_flush_valid,
    output flush_req_t o_flush,
    input  logic       i_flush_ready,
    input  logic       i_flush_done
);

  typedef enum logic [2:0] {
    FL_IDLE = 3'd0,
    FL_SET  = 3'd1,
    FL_REQ  = 3'd2,
    FL_WAIT = 3'd3,
    FL_CLR  = 3'd4
  } flush_state_e;

  flush_state_e state_r;
  flush_state_e state_nxt;
  flush_req_t   req_r;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      FL_IDLE: begin
        if (i_start) begin
          state_nxt = FL_SET;
        end
      end
      FL_SET: begin
        if (i_cfg_done) begin
          state_nxt = FL_REQ;
        end
      end
      FL_REQ: begin
        if (i_flush_ready) begin
          state_nxt = FL_WAIT;
        end
      end
      FL_WAIT: begin
        if (i_flush_done) begin
          state_nxt = FL_CLR;
        end
      end
      FL_CLR: begin
        if (i_cfg_done) begin
          state_nxt = FL_IDLE;
        end
      end
      default: begin
        state_nxt = FL_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FL_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == FL_IDLE && i_start) begin
      req_r <= i_start_req;
    end
  end

  assign o_busy        = (state_r != FL_IDLE);
  assign o_done        = (state_r == FL_CLR) && i_cfg_done;
  assign o_cfg_valid   = (state_r == FL_SET) || (state_r == FL_CLR);
  assign o_cfg_op      = (state_r == FL_CLR) ? CFG_FLUSH_CLR : CFG_FLUSH_SET;
  assign o_cfg_flow    = req_r.flow;
  assign o_flush_valid = (state_r == FL_REQ);
  assign o_flush       = req_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  ap_flush_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flush_valid && !i_flush_ready |=> o_flush_valid && $stable(
      o_flush
  ));
  ap_done_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_done |-> state_r == FL_WAIT);
  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == FL_IDLE);
`endif

endmodule
