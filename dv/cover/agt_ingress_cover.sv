// =============================================================================
// agt_ingress_cover.sv : source and outcome cover points, bound into agt_ingress
// =============================================================================

module agt_ingress_cover
  import agt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Ports of agt_ingress
    input logic     [NUM_SRC-1:0]                 i_src_tvalid,
    input logic     [NUM_SRC-1:0]                 o_src_tready,
    input logic     [NUM_SRC-1:0]                 i_src_tlast,
    input logic     [NUM_SRC-1:0][TUSER_IN_W-1:0] i_src_tuser,
    input logic                                   o_stat_valid,
    input in_stat_t                               o_stat
);

  // ---------------------------------------------------------------------------
  // Packets in progress per source
  // ---------------------------------------------------------------------------
  logic [NUM_SRC-1:0]              beat;
  logic [NUM_SRC-1:0]              in_packet_r;
  logic [NUM_SRC-1:0][FLOW_W-1:0]  flow_r;
  logic                            same_flow;

  assign beat = i_src_tvalid & o_src_tready;

  src_desc_t [NUM_SRC-1:0] desc;

  for (genvar src = 0; src < NUM_SRC; src++) begin : g_desc
    assign desc[src] = src_desc_t'(i_src_tuser[src]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= '0;
    end else begin
      for (int unsigned src = 0; src < NUM_SRC; src++) begin
        if (beat[src]) begin
          in_packet_r[src] <= !i_src_tlast[src];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned src = 0; src < NUM_SRC; src++) begin
      if (beat[src] && !in_packet_r[src]) begin
        flow_r[src] <= desc[src].flow;
      end
    end
  end

  always_comb begin
    same_flow = 1'b0;
    for (int unsigned src = 0; src < NUM_SRC; src++) begin
      for (int unsigned other = src + 1; other < NUM_SRC; other++) begin
        if (in_packet_r[src] && in_packet_r[other] && flow_r[src] == flow_r[other]) begin
          same_flow = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outcomes
  // ---------------------------------------------------------------------------
  logic enqueued;

  assign enqueued = o_stat_valid && (o_stat.outcome == IN_ENQUEUED);

  cp_four_sources_interleaved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (&in_packet_r) && (beat != '0));
  cp_one_flow_two_sources :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) same_flow);
  cp_len_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) enqueued && o_stat.len == LEN_W'(1));
  cp_len_63 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) enqueued && o_stat.len == LEN_W'(63));
  cp_len_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) enqueued && o_stat.len == LEN_W'(64));
  cp_len_65 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) enqueued && o_stat.len == LEN_W'(65));
  cp_len_256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) enqueued && o_stat.len == LEN_W'(256));
  cp_len_257 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) enqueued && o_stat.len == LEN_W'(257));
  cp_drop_congestion :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stat_valid && o_stat.outcome == IN_DROP_CONG);
  cp_ce_mark :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) enqueued && o_stat.ce);

  // Every error code on every source
  function automatic logic error_drop(input int unsigned src, input int unsigned code);
    return o_stat_valid && (o_stat.outcome == IN_DROP_ERROR) && (o_stat.err == err_e'(code))
           && (o_stat.src == SRC_W'(src));
  endfunction

  // Cover points in a generate loop are merged into one by Verilator, so every pair is
  // written out.
  cp_error_1_source_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(0, 1));
  cp_error_2_source_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(0, 2));
  cp_error_3_source_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(0, 3));
  cp_error_4_source_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(0, 4));
  cp_error_5_source_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(0, 5));
  cp_error_6_source_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(0, 6));
  cp_error_7_source_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(0, 7));
  cp_error_8_source_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(0, 8));
  cp_error_9_source_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(0, 9));
  cp_error_1_source_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(1, 1));
  cp_error_2_source_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(1, 2));
  cp_error_3_source_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(1, 3));
  cp_error_4_source_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(1, 4));
  cp_error_5_source_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(1, 5));
  cp_error_6_source_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(1, 6));
  cp_error_7_source_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(1, 7));
  cp_error_8_source_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(1, 8));
  cp_error_9_source_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(1, 9));
  cp_error_1_source_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(2, 1));
  cp_error_2_source_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(2, 2));
  cp_error_3_source_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(2, 3));
  cp_error_4_source_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(2, 4));
  cp_error_5_source_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(2, 5));
  cp_error_6_source_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(2, 6));
  cp_error_7_source_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(2, 7));
  cp_error_8_source_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(2, 8));
  cp_error_9_source_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(2, 9));
  cp_error_1_source_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(3, 1));
  cp_error_2_source_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(3, 2));
  cp_error_3_source_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(3, 3));
  cp_error_4_source_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(3, 4));
  cp_error_5_source_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(3, 5));
  cp_error_6_source_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(3, 6));
  cp_error_7_source_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(3, 7));
  cp_error_8_source_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(3, 8));
  cp_error_9_source_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) error_drop(3, 9));

endmodule

bind agt_ingress agt_ingress_cover u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_src_tvalid(i_src_tvalid),
    .o_src_tready(o_src_tready),
    .i_src_tlast (i_src_tlast),
    .i_src_tuser (i_src_tuser),
    .o_stat_valid(o_stat_valid),
    .o_stat      (o_stat)
);
