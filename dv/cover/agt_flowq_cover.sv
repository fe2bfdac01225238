// =============================================================================
// agt_flowq_cover.sv : flow record forwarding cover points, bound into agt_flowq_pipe
// =============================================================================

module agt_flowq_cover (
    input logic i_clk,
    input logic i_rst_n,

    // Record forwarded from the op resolved one, two and three ahead
    input logic i_forward_1,
    input logic i_forward_2,
    input logic i_forward_3,

    // New head forwarded from the packet-next write
    input logic i_forward_next,

    // Enqueue and dequeue of one flow resolved back to back
    input logic i_enq_after_deq,
    input logic i_deq_after_enq
);

  cp_forward_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_forward_1);
  cp_forward_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_forward_2);
  cp_forward_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_forward_3);
  cp_forward_next :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_forward_next);
  cp_enq_after_deq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_enq_after_deq);
  cp_deq_after_enq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_deq_after_enq);

endmodule

bind agt_flowq_pipe agt_flowq_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_forward_1    (rs_valid && match1_r),
    .i_forward_2    (rs_valid && !match1_r && match2_r),
    .i_forward_3    (rs_valid && !match1_r && !match2_r && match3_r),
    .i_forward_next (pop1_next_read && pop1_next_fwd_r),
    .i_enq_after_deq(rs_valid && match1_r && (rs_r.kind == OP_ENQ) && pop1_pop_r),
    .i_deq_after_enq(rs_valid && match1_r && (rs_r.kind == OP_DEQ) && (pop1_kind_r == OP_ENQ))
);
