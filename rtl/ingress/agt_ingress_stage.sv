// =============================================================================
// agt_ingress_stage.sv : source staging, beat control in flops, data in RAM
// =============================================================================

module agt_ingress_stage
  import agt_pkg::*;
  import agt_ingress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_accept_en,

    // Sources
    input  logic [NUM_SRC-1:0]                 i_src_tvalid,
    output logic [NUM_SRC-1:0]                 o_src_tready,
    input  logic [NUM_SRC-1:0]                 i_src_tlast,
    input  logic [NUM_SRC-1:0][    DATA_W-1:0] i_src_tdata,
    input  logic [NUM_SRC-1:0][    KEEP_W-1:0] i_src_tkeep,
    input  logic [NUM_SRC-1:0][TUSER_IN_W-1:0] i_src_tuser,

    // Staged beat at the head of each source
    output logic        [NUM_SRC-1:0]             o_head_valid,
    output stage_beat_t [NUM_SRC-1:0]             o_head,
    output logic        [NUM_SRC-1:0][SLOT_W-1:0] o_head_slot,
    input  logic        [NUM_SRC-1:0]             i_head_pop,

    // Staged beat behind the head
    output logic      [NUM_SRC-1:0] o_next_valid,
    output src_desc_t [NUM_SRC-1:0] o_next_desc,

    // Data read
    input  logic                    i_data_re,
    input  logic [STAGE_ADDR_W-1:0] i_data_raddr,
    output logic [      DATA_W-1:0] o_data
);

  // ---------------------------------------------------------------------------
  // Write arbiter
  // ---------------------------------------------------------------------------
  // The staging RAM takes one beat per cycle, as many as the merge can pass
  // on. Ready therefore follows valid, which AXI4-Stream allows.
  logic [NUM_SRC-1:0] room;
  logic [NUM_SRC-1:0] wr_req;
  logic [NUM_SRC-1:0] wr_grant;
  logic [  SRC_W-1:0] wr_src;
  logic               wr_valid;

  assign wr_req = i_src_tvalid & room & {NUM_SRC{i_accept_en}};

  agt_rr_arb #(
      .N(NUM_SRC)
  ) u_wr_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (wr_req),
      .i_advance  (1'b1),
      .o_valid    (wr_valid),
      .o_grant    (wr_grant),
      .o_grant_idx(wr_src)
  );

  assign o_src_tready = wr_grant;

  // ---------------------------------------------------------------------------
  // Beat control
  // ---------------------------------------------------------------------------
  stage_beat_t in_beat;

  assign in_beat.last = i_src_tlast[wr_src];
  assign in_beat.keep = keep_encode(i_src_tkeep[wr_src]);
  assign in_beat.desc = src_desc_t'(i_src_tuser[wr_src]);

  // The control store is read at the head and at the place behind it, so the
  // admission hold can be prepared for whichever beat is the head next cycle.
  localparam int unsigned PTR_W = $clog2(STAGE_BEATS);
  localparam int unsigned CNT_W = $clog2(STAGE_BEATS + 1);

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == STAGE_BEATS - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  stage_beat_t [NUM_SRC-1:0][STAGE_BEATS-1:0] ctrl_r;
  logic        [NUM_SRC-1:0][      PTR_W-1:0] ctrl_wr_r;
  logic        [NUM_SRC-1:0][      PTR_W-1:0] ctrl_rd_r;
  logic        [NUM_SRC-1:0][      CNT_W-1:0] ctrl_count_r;
  logic        [NUM_SRC-1:0]                  ctrl_pop;

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    assign room[s]         = (ctrl_count_r[s] != CNT_W'(STAGE_BEATS));
    assign o_head_valid[s] = (ctrl_count_r[s] != '0);
    assign o_next_valid[s] = (ctrl_count_r[s] > CNT_W'(1));
    assign o_head[s]       = ctrl_r[s][ctrl_rd_r[s]];
    assign o_next_desc[s]  = ctrl_r[s][ptr_inc(ctrl_rd_r[s])].desc;
    assign ctrl_pop[s]     = o_head_valid[s] && i_head_pop[s];
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_SRC; s++) begin
      if (wr_grant[s]) begin
        ctrl_r[s][ctrl_wr_r[s]] <= in_beat;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_wr_r    <= '0;
      ctrl_rd_r    <= '0;
      ctrl_count_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (wr_grant[s]) begin
          ctrl_wr_r[s] <= ptr_inc(ctrl_wr_r[s]);
        end
        if (ctrl_pop[s]) begin
          ctrl_rd_r[s] <= ptr_inc(ctrl_rd_r[s]);
        end
        ctrl_count_r[s] <= ctrl_count_r[s] + CNT_W'(wr_grant[s]) - CNT_W'(ctrl_pop[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  logic [NUM_SRC-1:0][SLOT_W-1:0] wr_slot_r;
  logic [NUM_SRC-1:0][SLOT_W-1:0] rd_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_slot_r <= '0;
      rd_slot_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (wr_grant[s]) begin
          wr_slot_r[s] <= wr_slot_r[s] + SLOT_W'(1);
        end
        if (ctrl_pop[s]) begin
          rd_slot_r[s] <= rd_slot_r[s] + SLOT_W'(1);
        end
      end
    end
  end

  assign o_head_slot = rd_slot_r;

  // ---------------------------------------------------------------------------
  // Data RAM
  // ---------------------------------------------------------------------------
  agt_ram_1r1w #(
      .DEPTH(NUM_SRC * SLOTS),
      .WIDTH(DATA_W)
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (i_data_re),
      .i_raddr(i_data_raddr),
      .o_rdata(o_data),
      .i_we   (wr_valid),
      .i_waddr({wr_src, wr_slot_r[wr_src]}),
      .i_wdata(i_src_tdata[wr_src])
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_ready_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_src_tready));
  ap_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_src_tready & ~room) == '0);
  ap_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_head_pop & ~o_head_valid) == '0);
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_ctrl_check
    ap_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ctrl_count_r[s]) <= STAGE_BEATS);
  end
`endif

endmodule
