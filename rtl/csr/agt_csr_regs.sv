// =============================================================================
// agt_csr_regs.sv : global registers, class table and tier weight access
// =============================================================================

module agt_csr_regs
  import agt_pkg::*;
  import agt_csr_pkg::*;
#(
    parameter int unsigned FLOWS = 16384,
    parameter int unsigned CELLS = 8192,
    parameter int unsigned TIERS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decoded access
    input  logic                      i_req_valid,
    input  csr_req_t                  i_req,
    output logic     [APB_DATA_W-1:0] o_rdata,
    output logic                      o_err,

    // Status sources
    input logic     [    TIME_W-1:0]                i_now,
    input logic                                     i_init_done,
    input logic                                     i_fatal,
    input logic     [   NUM_ECC-1:0]                i_ecc_corr,
    input logic     [   NUM_ECC-1:0]                i_ecc_fatal,
    input logic                                     i_flush_busy,
    input logic                                     i_flush_done,
    input adm_occ_t                                 i_occ,
    input logic     [CELL_CNT_W-1:0]                i_free_count,
    input logic     [   NUM_ERR-1:1][ERR_CNT_W-1:0] i_err_count,
    input logic                                     i_audit_fault,
    input logic                                     i_audit_done,

    // Flush start
    output logic       o_flush_start,
    output flush_req_t o_flush_start_req,

    // Tables
    output class_cfg_t [ NUM_CLASS-1:0] o_class_cfg,
    input  logic       [ NUM_CLASS-1:0] i_class_busy,
    output logic       [     LEN_W-1:0] o_mtu,
    output logic       [      FLOW_W:0] o_flow_count,
    output logic       [CELL_CNT_W-1:0] o_shared_cells,
    output port_cfg_t                   o_port_cfg,
    output logic                        o_irq,

    // Inverse weight table, held by the rank unit
    output logic                o_weight_wr_valid,
    output logic [  LIST_W-1:0] o_weight_wr_list,
    output logic [WEIGHT_W-1:0] o_weight_wr_value,
    input  logic [WEIGHT_W-1:0] i_weight_rd_value
);

  localparam int unsigned ECC_INC_W = $clog2(NUM_ECC + 1);
  localparam int unsigned CFG_BUSY_BIT = 16;
  localparam int unsigned CELL_SHIFT = $clog2(CELL_BYTES);
  localparam int unsigned NEED_W = LEN_W - CELL_SHIFT + 1;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  class_cfg_t [ NUM_CLASS-1:0] class_r;
  logic       [     LEN_W-1:0] mtu_r;
  logic       [      FLOW_W:0] flow_count_r;
  logic       [CELL_CNT_W-1:0] shared_cells_r;
  port_cfg_t                   port_r;
  logic       [     IRQ_W-1:0] irq_status_r;
  logic       [     IRQ_W-1:0] irq_enable_r;
  logic                        flush_done_r;
  logic       [ ERR_CNT_W-1:0] ecc_count_r;
  logic       [ ECC_INC_W-1:0] ecc_inc_r;
  logic                        ecc_corr_r;

  // Access decode
  logic                        wr;
  logic                        rd_global;
  logic       [   CLASS_W-1:0] cls;
  logic       [    TIER_W-1:0] tier;
  logic       [    WORD_W-1:0] word;
  logic       [APB_DATA_W-1:0] wdata;
  logic                        class_refused;
  logic                        const_refused;
  logic                        weight_refused;
  logic                        flush_refused;
  logic                        fit_refused;
  logic                        wr_ok;

  assign wr        = i_req_valid && i_req.write;
  assign cls       = i_req.index[CLASS_W-1:0];
  assign tier      = i_req.index[TIER_W-1:0];
  assign word      = i_req.word;
  assign wdata     = i_req.wdata;

  assign rd_global = (i_req.region == RGN_GLOBAL);

  // ---------------------------------------------------------------------------
  // Class configuration check
  // ---------------------------------------------------------------------------
  // Refuse a program above CONSTANT, a new priority or program while the
  // class is busy, or a class in use that would share its priority with
  // another class in use of a different program, or with any class in use
  // when the program is a tag program. A class is in use while it is enabled,
  // busy or charged with cells.
  //
  // The occupancy is taken as it is in the execute cycle, without a register.
  // A copy one cycle old would accept a write in the cycle in which the first
  // cell of the written class is charged, and refuse one in the cycle in which
  // the last cell of a class is released.
  logic [NUM_CLASS-1:0] cells_held;
  logic [NUM_CLASS-1:0] class_in_use;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASS; c++) begin
      cells_held[c]   = (i_occ.class_cells[c] != '0);
      class_in_use[c] = class_r[c].enable || i_class_busy[c] || cells_held[c];
    end
  end

  always_comb begin
    logic              new_enable;
    logic [PRIO_W-1:0] new_prio;
    logic [       2:0] new_prog;
    logic              new_tag;
    logic              new_used;
    logic              changed;

    new_enable    = wdata[0];
    new_prio      = wdata[3:1];
    new_prog      = wdata[7:5];
    new_tag       = (new_prog == RANK_START_TAG) || (new_prog == RANK_FINISH_TAG);
    new_used      = new_enable || i_class_busy[cls] || cells_held[cls];
    changed       = (new_prio != class_r[cls].prio) || (new_prog != 3'(class_r[cls].prog));
    class_refused = (new_prog > RANK_CONSTANT);
    if (i_class_busy[cls] && changed) begin
      class_refused = 1'b1;
    end
    for (int unsigned c = 0; c < NUM_CLASS; c++) begin
      if (CLASS_W'(c) != cls && new_used && class_in_use[c] &&
          class_r[c].prio == new_prio &&
          (class_r[c].prog != rank_prog_e'(new_prog) || new_tag)) begin
        class_refused = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lossless fit check
  // ---------------------------------------------------------------------------
  // Refuse a write after which an enabled lossless class would have its
  // reserve, its headroom and the shared pool all below one packet of MTU
  // size. The shared pool is taken as it will be stored, at most CELLS.
  always_comb begin
    logic                                  cfg_wr;
    logic                                  min_wr;
    logic                                  hdrm_wr;
    logic                                  mtu_wr;
    logic                                  shared_wr;
    logic [     LEN_W-1:0]                 mtu;
    logic [    NEED_W-1:0]                 need;
    logic [CELL_CNT_W-1:0]                 shared;
    logic [ NUM_CLASS-1:0]                 lossless_on;
    logic [ NUM_CLASS-1:0][CELL_CNT_W-1:0] min_cells;
    logic [ NUM_CLASS-1:0][CELL_CNT_W-1:0] hdrm_cells;

    cfg_wr    = (i_req.region == RGN_CLASS) && (word == C_CFG);
    min_wr    = (i_req.region == RGN_CLASS) && (word == C_MIN_CELLS);
    hdrm_wr   = (i_req.region == RGN_CLASS) && (word == C_HDRM_CELLS);
    mtu_wr    = rd_global && (word == G_MTU);
    shared_wr = rd_global && (word == G_SHARED_CELLS);

    // Values after the write
    mtu       = mtu_wr ? wdata[LEN_W-1:0] : mtu_r;
    need      = NEED_W'(mtu >> CELL_SHIFT) + NEED_W'(mtu[CELL_SHIFT-1:0] != '0);
    shared    = shared_cells_r;
    if (shared_wr) begin
      shared = (32'(wdata[CELL_CNT_W-1:0]) > CELLS) ? CELL_CNT_W'(CELLS) : wdata[CELL_CNT_W-1:0];
    end
    for (int unsigned c = 0; c < NUM_CLASS; c++) begin
      lossless_on[c] = class_r[c].enable && class_r[c].lossless;
      min_cells[c]   = class_r[c].min_cells;
      hdrm_cells[c]  = class_r[c].hdrm_cells;
    end
    if (cfg_wr) begin
      lossless_on[cls] = wdata[0] && wdata[4];
    end
    if (min_wr) begin
      min_cells[cls] = wdata[CELL_CNT_W-1:0];
    end
    if (hdrm_wr) begin
      hdrm_cells[cls] = wdata[CELL_CNT_W-1:0];
    end

    fit_refused = 1'b0;
    if (cfg_wr || min_wr || hdrm_wr || mtu_wr || shared_wr) begin
      for (int unsigned c = 0; c < NUM_CLASS; c++) begin
        if (lossless_on[c] && (min_cells[c] < CELL_CNT_W'(need))
            && (hdrm_cells[c] < CELL_CNT_W'(need)) && (shared < CELL_CNT_W'(need))) begin
          fit_refused = 1'b1;
        end
      end
    end
  end

  // CONSTANT values stay below 2^31, where serial order is a total order
  assign const_refused  = wdata[VALUE_W-1];

  // INV_WEIGHT stays below 2^13, so that L x INV_WEIGHT is below 2^27
  assign weight_refused = |wdata[WEIGHT_W-1:WEIGHT_LIMIT_W];
  assign flush_refused  = i_flush_busy;

  always_comb begin
    o_err = 1'b0;
    if (i_req_valid && i_req.write) begin
      if (i_req.region == RGN_CLASS && word == C_CFG) begin
        o_err = class_refused;
      end else if (i_req.region == RGN_CLASS && word == C_CONST_VALUE) begin
        o_err = const_refused;
      end else if (i_req.region == RGN_TIER) begin
        o_err = weight_refused;
      end else if (rd_global && word == G_FLUSH_CTRL) begin
        o_err = flush_refused;
      end
      if (fit_refused) begin
        o_err = 1'b1;
      end
    end
  end

  assign wr_ok = wr && !o_err;

  // ---------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mtu_r          <= MTU_RESET;
      flow_count_r   <= (FLOW_W + 1)'(FLOWS);
      shared_cells_r <= CELL_CNT_W'(CELLS);
      port_r         <= '0;
      irq_enable_r   <= '0;
    end else if (wr_ok && rd_global) begin
      unique case (word)
        G_IRQ_ENABLE: begin
          irq_enable_r <= wdata[IRQ_W-1:0];
        end
        G_FLOW_COUNT: begin
          // Values above FLOWS are held at FLOWS.
          if (32'(wdata[FLOW_W:0]) > FLOWS) begin
            flow_count_r <= (FLOW_W + 1)'(FLOWS);
          end else begin
            flow_count_r <= wdata[FLOW_W:0];
          end
        end
        G_MTU: begin
          mtu_r <= wdata[LEN_W-1:0];
        end
        G_SHARED_CELLS: begin
          // Values above CELLS are held at CELLS.
          if (32'(wdata[CELL_CNT_W-1:0]) > CELLS) begin
            shared_cells_r <= CELL_CNT_W'(CELLS);
          end else begin
            shared_cells_r <= wdata[CELL_CNT_W-1:0];
          end
        end
        G_PORT_RATE: begin
          port_r.max_rate <= wdata[RATE_W-1:0];
        end
        G_PORT_BURST: begin
          port_r.max_burst <= wdata[BURST_W-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  // Flush start and done status
  assign o_flush_start          = wr_ok && rd_global && (word == G_FLUSH_CTRL);
  assign o_flush_start_req.flow = wdata[FLOW_W-1:0];
  assign o_flush_start_req.mode = flush_mode_e'(wdata[FLUSH_MODE_BIT]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_done_r <= 1'b0;
    end else if (o_flush_start) begin
      flush_done_r <= 1'b0;
    end else if (i_flush_done) begin
      flush_done_r <= 1'b1;
    end
  end

  // Interrupt status: a new event wins over a W1C clear in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      if (wr_ok && rd_global && word == G_IRQ_STATUS) begin
        irq_status_r <= irq_status_r & ~wdata[IRQ_W-1:0];
      end
      if (ecc_corr_r) begin
        irq_status_r[IRQ_ECC_CORR] <= 1'b1;
      end
      if (|i_ecc_fatal) begin
        irq_status_r[IRQ_ECC_FATAL] <= 1'b1;
      end
      if (i_flush_done) begin
        irq_status_r[IRQ_FLUSH_DONE] <= 1'b1;
      end
      if (i_audit_fault) begin
        irq_status_r[IRQ_AUDIT] <= 1'b1;
      end
      if (i_audit_done) begin
        irq_status_r[IRQ_AUDIT_DONE] <= 1'b1;
      end
    end
  end

  assign o_irq = i_rst_n && |(irq_status_r & irq_enable_r);

  // ---------------------------------------------------------------------------
  // Corrected error count
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_inc_r   <= '0;
      ecc_corr_r  <= 1'b0;
      ecc_count_r <= '0;
    end else begin
      ecc_inc_r  <= ECC_INC_W'($countones(i_ecc_corr));
      ecc_corr_r <= |i_ecc_corr;
      begin
        logic [ERR_CNT_W:0] sum;
        sum = {1'b0, ecc_count_r} + (ERR_CNT_W + 1)'(ecc_inc_r);
        ecc_count_r <= sum[ERR_CNT_W] ? '1 : sum[ERR_CNT_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Class table
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned c = 0; c < NUM_CLASS; c++) begin
        class_r[c]           <= '0;
        class_r[c].ecn_cells <= ECN_RESET;
      end
    end else if (wr_ok && i_req.region == RGN_CLASS) begin
      unique case (word)
        C_CFG: begin
          class_r[cls].enable      <= wdata[0];
          class_r[cls].prio        <= wdata[3:1];
          class_r[cls].lossless    <= wdata[4];
          class_r[cls].prog        <= rank_prog_e'(wdata[7:5]);
          class_r[cls].alpha_shift <= wdata[11:8];
        end
        C_MIN_CELLS: begin
          class_r[cls].min_cells <= wdata[CELL_CNT_W-1:0];
        end
        C_HDRM_CELLS: begin
          class_r[cls].hdrm_cells <= wdata[CELL_CNT_W-1:0];
        end
        C_ECN_CELLS: begin
          class_r[cls].ecn_cells <= wdata[CELL_CNT_W-1:0];
        end
        C_XON_OFFSET: begin
          class_r[cls].xon_offset <= wdata[CELL_CNT_W-1:0];
        end
        C_CONST_VALUE: begin
          class_r[cls].const_value <= wdata[VALUE_W-1:0];
        end
        C_MIN_RATE: begin
          class_r[cls].min_rate <= wdata[RATE_W-1:0];
        end
        C_MIN_BURST: begin
          class_r[cls].min_burst <= wdata[BURST_W-1:0];
        end
        C_MAX_RATE: begin
          class_r[cls].max_rate <= wdata[RATE_W-1:0];
        end
        C_MAX_BURST: begin
          class_r[cls].max_burst <= wdata[BURST_W-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Tier weights
  // ---------------------------------------------------------------------------
  // The strobe takes the weight refusal directly rather than o_err, which
  // also carries the deeper class and fit checks. Neither of those applies to
  // a tier write, so the two agree.
  assign o_weight_wr_valid = wr && (i_req.region == RGN_TIER) && !weight_refused;
  assign o_weight_wr_list  = i_req.index[LIST_W-1:0];
  assign o_weight_wr_value = wdata[WEIGHT_W-1:0];

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    o_rdata = '0;
    unique case (i_req.region)
      RGN_GLOBAL: begin
        unique case (word)
          G_ID: begin
            o_rdata = ID_VALUE;
          end
          G_STATUS: begin
            o_rdata[ST_INIT_DONE]  = i_init_done;
            o_rdata[ST_FATAL]      = i_fatal;
            o_rdata[ST_FLUSH_BUSY] = i_flush_busy;
            o_rdata[ST_FLUSH_DONE] = flush_done_r;
          end
          G_IRQ_STATUS: begin
            o_rdata[IRQ_W-1:0] = irq_status_r;
          end
          G_IRQ_ENABLE: begin
            o_rdata[IRQ_W-1:0] = irq_enable_r;
          end
          G_FLOW_COUNT: begin
            o_rdata[FLOW_W:0] = flow_count_r;
          end
          G_MTU: begin
            o_rdata[LEN_W-1:0] = mtu_r;
          end
          G_SHARED_CELLS: begin
            o_rdata[CELL_CNT_W-1:0] = shared_cells_r;
          end
          G_PORT_RATE: begin
            o_rdata[RATE_W-1:0] = port_r.max_rate;
          end
          G_PORT_BURST: begin
            o_rdata[BURST_W-1:0] = port_r.max_burst;
          end
          G_ECC_CORR: begin
            o_rdata = ecc_count_r;
          end
          G_FREE_CELLS: begin
            o_rdata[CELL_CNT_W-1:0] = i_free_count;
          end
          G_SHARED_USED: begin
            o_rdata[CELL_CNT_W-1:0] = i_occ.shared_cells;
          end
          G_TIME: begin
            o_rdata = i_now;
          end
          default: begin
            for (int unsigned e = 1; e < NUM_ERR; e++) begin
              if (word == G_ERR_BASE + WORD_W'(e)) begin
                o_rdata = i_err_count[e];
              end
            end
          end
        endcase
      end
      RGN_CLASS: begin
        unique case (word)
          C_CFG: begin
            o_rdata[0]    = class_r[cls].enable;
            o_rdata[3:1]  = class_r[cls].prio;
            o_rdata[4]    = class_r[cls].lossless;
            o_rdata[7:5]  = class_r[cls].prog;
            o_rdata[11:8] = class_r[cls].alpha_shift;
            o_rdata[CFG_BUSY_BIT] = i_class_busy[cls];
          end
          C_MIN_CELLS: begin
            o_rdata[CELL_CNT_W-1:0] = class_r[cls].min_cells;
          end
          C_HDRM_CELLS: begin
            o_rdata[CELL_CNT_W-1:0] = class_r[cls].hdrm_cells;
          end
          C_ECN_CELLS: begin
            o_rdata[CELL_CNT_W-1:0] = class_r[cls].ecn_cells;
          end
          C_XON_OFFSET: begin
            o_rdata[CELL_CNT_W-1:0] = class_r[cls].xon_offset;
          end
          C_CONST_VALUE: begin
            o_rdata = class_r[cls].const_value;
          end
          C_MIN_RATE: begin
            o_rdata[RATE_W-1:0] = class_r[cls].min_rate;
          end
          C_MIN_BURST: begin
            o_rdata[BURST_W-1:0] = class_r[cls].min_burst;
          end
          C_MAX_RATE: begin
            o_rdata[RATE_W-1:0] = class_r[cls].max_rate;
          end
          C_MAX_BURST: begin
            o_rdata[BURST_W-1:0] = class_r[cls].max_burst;
          end
          C_OCC_CELLS: begin
            o_rdata[CELL_CNT_W-1:0] = i_occ.class_cells[cls];
          end
          C_HDRM_USED: begin
            o_rdata[CELL_CNT_W-1:0] = i_occ.hdrm_cells[cls];
          end
          default: begin
          end
        endcase
      end
      RGN_TIER: begin
        o_rdata[WEIGHT_W-1:0] = i_weight_rd_value;
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_class_cfg    = class_r;
  assign o_mtu          = mtu_r;
  assign o_flow_count   = flow_count_r;
  assign o_shared_cells = shared_cells_r;
  assign o_port_cfg     = port_r;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CLASS; c++) begin : g_class_check
    ap_program_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) class_r[c].prog <= RANK_CONSTANT);
    for (genvar d = c + 1; d < NUM_CLASS; d++) begin : g_pair
      ap_shared_prio :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        class_r[c].enable && class_r[d].enable && class_r[c].prio == class_r[d].prio |->
          class_r[c].prog == class_r[d].prog &&
          class_r[c].prog != RANK_START_TAG && class_r[c].prog != RANK_FINISH_TAG);
    end
  end
  for (genvar c = 0; c < NUM_CLASS; c++) begin : g_const_check
    ap_const_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !class_r[c].const_value[VALUE_W-1]);
  end
  for (genvar c = 0; c < NUM_CLASS; c++) begin : g_busy_check
    ap_busy_keeps_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_class_busy[c] |=> $stable(
        class_r[c].prio
    ) && $stable(
        class_r[c].prog
    ));
  end

  // An accepted CLASS_CFG write leaves no class in use in its execute cycle
  // sharing a priority in conflict with the written class, if that is in use
  logic                 cfg_write_ok;
  logic [NUM_CLASS-1:0] busy_or_held_r;

  assign cfg_write_ok = wr_ok && (i_req.region == RGN_CLASS) && (word == C_CFG);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_or_held_r <= '0;
    end else begin
      busy_or_held_r <= i_class_busy | cells_held;
    end
  end

  for (genvar c = 0; c < NUM_CLASS; c++) begin : g_write_check
    for (genvar d = 0; d < NUM_CLASS; d++) begin : g_other
      if (c != d) begin : g_pair
        ap_written_class_alone :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          cfg_write_ok && cls == CLASS_W'(c) |=>
            !((class_r[c].enable || busy_or_held_r[c]) &&
              (class_r[d].enable || busy_or_held_r[d]) &&
              class_r[c].prio == class_r[d].prio &&
              (class_r[c].prog != class_r[d].prog || class_r[c].prog == RANK_START_TAG ||
               class_r[c].prog == RANK_FINISH_TAG)));
      end
    end
  end

  // Every enabled lossless class fits a packet of MTU size somewhere
  logic [NEED_W-1:0] mtu_need;

  assign mtu_need = NEED_W'(mtu_r >> CELL_SHIFT) + NEED_W'(mtu_r[CELL_SHIFT-1:0] != '0);

  for (genvar c = 0; c < NUM_CLASS; c++) begin : g_fit_check
    ap_lossless_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      class_r[c].enable && class_r[c].lossless |->
        class_r[c].min_cells >= CELL_CNT_W'(mtu_need) || class_r[c].hdrm_cells >= CELL_CNT_W'(mtu_need)
        || shared_cells_r >= CELL_CNT_W'(mtu_need));
  end
  ap_flush_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush_start |-> !i_flush_busy);
  ap_flush_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_done |-> i_flush_busy);
  ap_flow_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(flow_count_r) <= FLOWS);
  ap_shared_cells_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(shared_cells_r) <= CELLS);
  ap_weight_write_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_weight_wr_valid == (wr && i_req.region == RGN_TIER && !o_err));
  ap_weight_write_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_weight_wr_valid |-> o_weight_wr_value[WEIGHT_W-1:WEIGHT_LIMIT_W] == '0);
  ap_tier_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && i_req.region == RGN_TIER |-> 32'(tier) < TIERS);
`endif

endmodule
