// =============================================================================
// agt_egress_cover.sv : MAC port cover points, bound into agt_egress
// =============================================================================

module agt_egress_cover
  import agt_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      o_mac_tvalid,
    input logic      i_mac_tready,
    input logic      o_mac_tlast,
    input mac_user_t o_mac_tuser
);

  logic in_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
    end else if (o_mac_tvalid && i_mac_tready) begin
      in_frame_r <= !o_mac_tlast;
    end
  end

  cp_mac_stall_in_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mac_tvalid && !i_mac_tready && in_frame_r);
  cp_mac_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mac_tvalid && i_mac_tready && o_mac_tlast && o_mac_tuser.aborted);

endmodule

bind agt_egress agt_egress_cover u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .o_mac_tvalid(o_mac_tvalid),
    .i_mac_tready(i_mac_tready),
    .o_mac_tlast (o_mac_tlast),
    .o_mac_tuser (o_mac_tuser)
);
