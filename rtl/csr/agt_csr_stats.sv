// =============================================================================
// agt_csr_stats.sv : class, source and error drop counters
// =============================================================================

module agt_csr_stats
  import agt_pkg::*;
  import agt_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Events
    input logic                                  i_in_stat_valid,
    input in_stat_t                              i_in_stat,
    input logic                                  i_sent_valid,
    input logic     [CLASS_W-1:0]                i_sent_cls,
    input logic     [  LEN_W-1:0]                i_sent_len,
    input logic     [NUM_SRC-1:0][NUM_CLASS-1:0] i_xoff_ev,

    // Reads
    input  csr_region_e                                i_rd_region,
    input  logic        [  CLASS_W-1:0]                i_rd_index,
    input  logic        [CNT_SEL_W-1:0]                i_rd_counter,
    output logic        [    CNT_W-1:0]                o_cnt_value,
    output logic        [  NUM_ERR-1:1][ERR_CNT_W-1:0] o_err_count
);

  localparam int unsigned XOFF_INC_W = $clog2(NUM_SRC + 1);
  localparam int unsigned ERR_IDX_W = $clog2(NUM_ERR);

  // ---------------------------------------------------------------------------
  // Event registers
  // ---------------------------------------------------------------------------
  logic                                     in_valid_r;
  in_stat_t                                 in_r;
  logic                                     out_valid_r;
  logic     [  CLASS_W-1:0]                 out_cls_r;
  logic     [    LEN_W-1:0]                 out_len_r;
  logic     [NUM_CLASS-1:0][XOFF_INC_W-1:0] xoff_inc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
      xoff_inc_r  <= '0;
    end else begin
      in_valid_r  <= i_in_stat_valid;
      out_valid_r <= i_sent_valid;
      for (int unsigned c = 0; c < NUM_CLASS; c++) begin
        logic [XOFF_INC_W-1:0] pulses;
        pulses = '0;
        for (int unsigned s = 0; s < NUM_SRC; s++) begin
          pulses = pulses + XOFF_INC_W'(i_xoff_ev[s][c]);
        end
        xoff_inc_r[c] <= pulses;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    in_r      <= i_in_stat;
    out_cls_r <= i_sent_cls;
    out_len_r <= i_sent_len;
  end

  // ---------------------------------------------------------------------------
  // Event decode
  // ---------------------------------------------------------------------------
  logic enqueued;
  logic cong_drop;
  logic err_drop;
  logic err_known;

  assign enqueued  = in_valid_r && (in_r.outcome == IN_ENQUEUED);
  assign cong_drop = in_valid_r && (in_r.outcome == IN_DROP_CONG);
  assign err_drop  = in_valid_r && (in_r.outcome == IN_DROP_ERROR);
  assign err_known = (in_r.err != ERR_NONE) && (32'(in_r.err) < NUM_ERR);

  // ---------------------------------------------------------------------------
  // Class counters
  // ---------------------------------------------------------------------------
  logic [NUM_CLASS_CNT-1:0][NUM_CLASS-1:0][CNT_W-1:0] class_count;

  agt_csr_cnt_bank #(
      .N    (NUM_CLASS),
      .CNT_W(CNT_W),
      .INC_W(1)
  ) u_class_pkts_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(enqueued),
      .i_index(in_r.cls),
      .i_inc  (1'b1),
      .o_count(class_count[CC_PKTS_IN])
  );

  agt_csr_cnt_bank #(
      .N    (NUM_CLASS),
      .CNT_W(CNT_W),
      .INC_W(LEN_W)
  ) u_class_bytes_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(enqueued),
      .i_index(in_r.cls),
      .i_inc  (in_r.len),
      .o_count(class_count[CC_BYTES_IN])
  );

  agt_csr_cnt_bank #(
      .N    (NUM_CLASS),
      .CNT_W(CNT_W),
      .INC_W(1)
  ) u_class_pkts_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid_r),
      .i_index(out_cls_r),
      .i_inc  (1'b1),
      .o_count(class_count[CC_PKTS_OUT])
  );

  agt_csr_cnt_bank #(
      .N    (NUM_CLASS),
      .CNT_W(CNT_W),
      .INC_W(LEN_W)
  ) u_class_bytes_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_valid_r),
      .i_index(out_cls_r),
      .i_inc  (out_len_r),
      .o_count(class_count[CC_BYTES_OUT])
  );

  agt_csr_cnt_bank #(
      .N    (NUM_CLASS),
      .CNT_W(CNT_W),
      .INC_W(1)
  ) u_class_drops (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cong_drop),
      .i_index(in_r.cls),
      .i_inc  (1'b1),
      .o_count(class_count[CC_DROPS])
  );

  agt_csr_cnt_bank #(
      .N    (NUM_CLASS),
      .CNT_W(CNT_W),
      .INC_W(1)
  ) u_class_ce_marks (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(enqueued && in_r.ce),
      .i_index(in_r.cls),
      .i_inc  (1'b1),
      .o_count(class_count[CC_CE_MARKS])
  );

  // XOFF events: several sources can assert for one class in a cycle, so every
  // class has its own adder.
  for (genvar c = 0; c < NUM_CLASS; c++) begin : g_xoff
    agt_csr_cnt_bank #(
        .N    (1),
        .CNT_W(CNT_W),
        .INC_W(XOFF_INC_W)
    ) u_class_xoff (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(xoff_inc_r[c] != '0),
        .i_index(1'b0),
        .i_inc  (xoff_inc_r[c]),
        .o_count(class_count[CC_XOFF][c])
    );
  end

  // ---------------------------------------------------------------------------
  // Source counters
  // ---------------------------------------------------------------------------
  logic [NUM_SRC_CNT-1:0][NUM_SRC-1:0][CNT_W-1:0] src_count;

  agt_csr_cnt_bank #(
      .N    (NUM_SRC),
      .CNT_W(CNT_W),
      .INC_W(1)
  ) u_src_pkts_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(enqueued),
      .i_index(in_r.src),
      .i_inc  (1'b1),
      .o_count(src_count[SC_PKTS_IN])
  );

  agt_csr_cnt_bank #(
      .N    (NUM_SRC),
      .CNT_W(CNT_W),
      .INC_W(LEN_W)
  ) u_src_bytes_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(enqueued),
      .i_index(in_r.src),
      .i_inc  (in_r.len),
      .o_count(src_count[SC_BYTES_IN])
  );

  agt_csr_cnt_bank #(
      .N    (NUM_SRC),
      .CNT_W(CNT_W),
      .INC_W(1)
  ) u_src_drops (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cong_drop),
      .i_index(in_r.src),
      .i_inc  (1'b1),
      .o_count(src_count[SC_DROPS])
  );

  agt_csr_cnt_bank #(
      .N    (NUM_SRC),
      .CNT_W(CNT_W),
      .INC_W(1)
  ) u_src_err_drops (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(err_drop),
      .i_index(in_r.src),
      .i_inc  (1'b1),
      .o_count(src_count[SC_ERR_DROPS])
  );

  // ---------------------------------------------------------------------------
  // Error drops by code
  // ---------------------------------------------------------------------------
  logic [NUM_ERR-2:0][ERR_CNT_W-1:0] err_count;

  // Code e is counted at index e - 1.
  agt_csr_cnt_bank #(
      .N    (NUM_ERR - 1),
      .CNT_W(ERR_CNT_W),
      .INC_W(1)
  ) u_err_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(err_drop && err_known),
      .i_index(ERR_IDX_W'(in_r.err - 4'd1)),
      .i_inc  (1'b1),
      .o_count(err_count)
  );

  assign o_err_count = err_count;

  // ---------------------------------------------------------------------------
  // Read select
  // ---------------------------------------------------------------------------
  always_comb begin
    o_cnt_value = '0;
    if (i_rd_region == RGN_CLASS_CNT && 32'(i_rd_counter) < NUM_CLASS_CNT) begin
      o_cnt_value = class_count[i_rd_counter][i_rd_index];
    end else if (i_rd_region == RGN_SRC_CNT && 32'(i_rd_counter) < NUM_SRC_CNT) begin
      o_cnt_value = src_count[i_rd_counter[1:0]][i_rd_index[SRC_W-1:0]];
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  ap_err_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_drop |-> err_known);
  ap_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_valid_r |-> in_r.outcome inside {IN_ENQUEUED, IN_DROP_CONG, IN_DROP_ERROR});
`endif

endmodule
