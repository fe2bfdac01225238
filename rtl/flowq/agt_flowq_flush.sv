// =============================================================================
// agt_flowq_flush.sv : flush engine for one flow at a time
// =============================================================================

module agt_flowq_flush
  import agt_pkg::*;
  import agt_flowq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Request and status
    input  logic                    i_flush_valid,
    input  flush_req_t              i_flush,
    output logic                    o_flush_ready,
    output logic                    o_flush_done,
    output logic       [FLOW_W-1:0] o_flush_query_flow,
    input  logic                    i_flush_busy,

    // Slot use
    input  logic   i_slot_start,
    input  logic   i_deq_take,
    input  logic   i_pop_room,
    output logic   o_issue,
    output fq_op_t o_op,

    // Pipeline status
    output logic o_run,
    input  logic i_hit,
    input  logic i_inflight,
    input  logic i_out_idle
);

  fl_state_e                    state_r;
  logic        [    FLOW_W-1:0] flow_r;
  flush_mode_e                  mode_r;
  logic        [BUSY_CNT_W-1:0] busy_wait_r;
  logic                         take;

  assign o_flush_ready      = i_init_done && (state_r == FL_IDLE) && !i_inflight;
  assign take               = i_flush_valid && o_flush_ready;
  assign o_flush_query_flow = flow_r;
  assign o_run              = (state_r == FL_RUN);

  // Probe or discard op in a slot the dequeue port leaves idle
  always_comb begin
    o_issue = o_run && i_slot_start && !i_deq_take &&
              ((mode_r == FLUSH_DRAIN) || i_pop_room);
    o_op.kind    = OP_FLUSH;
    o_op.flow    = flow_r;
    o_op.mode    = mode_r;
    o_op.busy_ok = !i_flush_busy && (busy_wait_r == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= FL_IDLE;
      busy_wait_r  <= '0;
      o_flush_done <= 1'b0;
    end else begin
      o_flush_done <= 1'b0;
      if (busy_wait_r != '0) begin
        busy_wait_r <= busy_wait_r - BUSY_CNT_W'(1);
      end
      unique case (state_r)
        FL_IDLE: begin
          if (take) begin
            state_r     <= FL_RUN;
            busy_wait_r <= BUSY_CNT_W'(FLUSH_BUSY_LAT);
          end
        end
        FL_RUN: begin
          if (i_hit) begin
            state_r <= FL_OUT;
          end
        end
        FL_OUT: begin
          if (i_out_idle) begin
            state_r      <= FL_IDLE;
            o_flush_done <= 1'b1;
          end
        end
        default: begin
          state_r <= FL_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flow_r <= '0;
      mode_r <= FLUSH_DISCARD;
    end else if (take) begin
      flow_r <= i_flush.flow;
      mode_r <= i_flush.mode;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush_done |=> !o_flush_done);
  ap_hit_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hit |-> (state_r == FL_RUN));
  ap_issue_spare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue |-> !i_deq_take);
  ap_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_flush_valid && !o_flush_ready) |=> i_flush_valid);
`endif

endmodule
