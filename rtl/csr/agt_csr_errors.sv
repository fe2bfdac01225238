// =============================================================================
// agt_csr_errors.sv : error injection, error capture and audit registers
// =============================================================================

module agt_csr_errors
  import agt_pkg::*;
  import agt_csr_pkg::*;
#(
    parameter int unsigned FLOWS = 16384,
    parameter int unsigned CELLS = 8192
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register access, executed in the cycle of i_req_valid
    input  logic                      i_req_valid,
    // Global words only, so the table index is unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  csr_req_t                  i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [APB_DATA_W-1:0] o_rdata,
    output logic                      o_err,

    input logic i_init_done,

    // Memory errors
    input  logic        [NUM_ECC-1:0] i_ecc_fatal,
    input  ecc_capt_t   [NUM_MEM-1:0] i_ecc_capt,
    input  logic        [NUM_ECC-1:0] i_injected,
    output ecc_inject_t               o_ecc_inject,

    // Cell audit
    input  audit_rpt_t                                 i_audit,
    input  logic       [NUM_CLASS-1:0][CELL_CNT_W-1:0] i_class_cells,
    output logic                                       o_audit_fault,
    output logic                                       o_audit_done
);

  localparam int unsigned FATAL_INC_W = $clog2(NUM_ECC + 1);
  localparam int unsigned MEM_W = $bits(ecc_mem_e);
  localparam int unsigned CELL_AW = $clog2(CELLS);
  localparam int unsigned FLOW_AW = $clog2(FLOWS);

  // Code width of each memory, for the injection range check
  localparam int unsigned CODE_FREE_LIST = agt_secded_pkg::code_bits(CELL_W);
  localparam int unsigned CODE_CELL_LINK = agt_secded_pkg::code_bits(CELL_W);
  localparam int unsigned CODE_FLOW_RECORD = agt_secded_pkg::code_bits(2 * CELL_AW + 2);
  localparam int unsigned CODE_PACKET_NEXT = agt_secded_pkg::code_bits(CELL_AW);
  localparam int unsigned CODE_TIER_NODE = agt_secded_pkg::code_bits(agt_tiers_pkg::NODE_W);
  localparam int unsigned CODE_WHEEL_NODE = agt_secded_pkg::code_bits(FLOW_AW);
  localparam int unsigned CODE_WHEEL_SLOT = agt_secded_pkg::code_bits(2 * FLOW_AW + 1);

  typedef struct packed {
    logic                  valid;
    ecc_mem_e              mem;
    logic [ECC_ADDR_W-1:0] addr;
    logic [ECC_SYND_W-1:0] syndrome;
  } capt_reg_t;

  // ---------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------
  logic                  wr;
  logic [    WORD_W-1:0] word;
  logic [APB_DATA_W-1:0] wdata;
  logic                  wr_inject;
  logic                  wr_corr_capt;
  logic                  wr_fatal_capt;
  logic                  wr_audit_ctrl;
  logic                  wr_audit_status;
  logic                  wr_audit_cell;

  assign wr              = i_req_valid && i_req.write && (i_req.region == RGN_GLOBAL);
  assign word            = i_req.word;
  assign wdata           = i_req.wdata;

  assign wr_inject       = wr && (word == G_ECC_INJECT) && !o_err;
  assign wr_corr_capt    = wr && (word == G_ECC_CORR_CAPT);
  assign wr_fatal_capt   = wr && (word == G_ECC_FATAL_CAPT);
  assign wr_audit_ctrl   = wr && (word == G_AUDIT_CTRL);
  assign wr_audit_status = wr && (word == G_AUDIT_STATUS);
  assign wr_audit_cell   = wr && (word == G_AUDIT_CELL);

  // ---------------------------------------------------------------------------
  // Injection
  // ---------------------------------------------------------------------------
  logic                             armed_r;
  logic        [         MEM_W-1:0] inj_mem_r;
  logic                             inj_double_r;
  logic        [    ECC_SYND_W-1:0] inj_bit_r;
  logic        [    ECC_SYND_W-1:0] inj_bit2_r;
  logic        [ECC_CODE_MAX_W-1:0] flip_r;

  logic        [         MEM_W-1:0] new_mem;
  logic                             new_double;
  logic        [    ECC_SYND_W-1:0] new_bit;
  logic        [    ECC_SYND_W-1:0] new_bit2;
  logic                             new_arm;
  int unsigned                      new_width;

  assign new_mem    = wdata[INJ_MEM_LSB+:MEM_W];
  assign new_double = wdata[INJ_DOUBLE];
  assign new_bit    = wdata[INJ_BIT_LSB+:ECC_SYND_W];
  assign new_bit2   = wdata[INJ_BIT2_LSB+:ECC_SYND_W];
  assign new_arm    = wdata[INJ_ARM];

  always_comb begin
    unique case (new_mem)
      MEM_FREE_LIST:   new_width = CODE_FREE_LIST;
      MEM_CELL_LINK:   new_width = CODE_CELL_LINK;
      MEM_FLOW_RECORD: new_width = CODE_FLOW_RECORD;
      MEM_PACKET_NEXT: new_width = CODE_PACKET_NEXT;
      MEM_TIER_NODE:   new_width = CODE_TIER_NODE;
      MEM_WHEEL_NODE:  new_width = CODE_WHEEL_NODE;
      MEM_WHEEL_SLOT:  new_width = CODE_WHEEL_SLOT;
      default:         new_width = 0;
    endcase
  end

  // Only an arming write is checked; a disarming write is always taken.
  always_comb begin
    o_err = 1'b0;
    if (wr && word == G_ECC_INJECT && new_arm) begin
      o_err = armed_r || (32'(new_bit) >= new_width)
           || (new_double && ((32'(new_bit2) >= new_width) || (new_bit2 == new_bit)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r      <= 1'b0;
      inj_mem_r    <= '0;
      inj_double_r <= 1'b0;
      inj_bit_r    <= '0;
      inj_bit2_r   <= '0;
      flip_r       <= '0;
    end else begin
      if (wr_inject) begin
        armed_r <= new_arm;
        inj_mem_r <= new_mem;
        inj_double_r <= new_double;
        inj_bit_r <= new_bit;
        inj_bit2_r <= new_bit2;
        flip_r       <= (ECC_CODE_MAX_W'(1) << new_bit)
                      | (new_double ? (ECC_CODE_MAX_W'(1) << new_bit2) : '0);
      end else if (|i_injected) begin
        armed_r <= 1'b0;
      end
    end
  end

  // Held back until every sweep is done, so that no sweep write is hit
  assign o_ecc_inject.armed = armed_r && i_init_done;
  assign o_ecc_inject.mem   = ecc_mem_e'(inj_mem_r);
  assign o_ecc_inject.flip  = flip_r;

  // ---------------------------------------------------------------------------
  // Error capture and uncorrectable count
  // ---------------------------------------------------------------------------
  ecc_capt_t [    NUM_MEM-1:0] capt_in_r;
  logic      [FATAL_INC_W-1:0] fatal_inc_r;
  logic      [  ERR_CNT_W-1:0] fatal_count_r;
  capt_reg_t                   corr_capt_r;
  capt_reg_t                   fatal_capt_r;
  capt_reg_t                   corr_first;
  capt_reg_t                   fatal_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capt_in_r   <= '0;
      fatal_inc_r <= '0;
    end else begin
      capt_in_r   <= i_ecc_capt;
      fatal_inc_r <= FATAL_INC_W'($countones(i_ecc_fatal));
    end
  end

  // Lowest memory number first
  always_comb begin
    corr_first  = '0;
    fatal_first = '0;
    for (int mem = NUM_MEM - 1; mem >= 0; mem--) begin
      if (capt_in_r[mem].corr) begin
        corr_first.valid    = 1'b1;
        corr_first.mem      = ecc_mem_e'(mem);
        corr_first.addr     = capt_in_r[mem].addr;
        corr_first.syndrome = capt_in_r[mem].syndrome;
      end
      if (capt_in_r[mem].fatal) begin
        fatal_first.valid    = 1'b1;
        fatal_first.mem      = ecc_mem_e'(mem);
        fatal_first.addr     = capt_in_r[mem].addr;
        fatal_first.syndrome = capt_in_r[mem].syndrome;
      end
    end
  end

  // A W1C clear and a new error in one cycle leave the new error captured.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_capt_r   <= '0;
      fatal_capt_r  <= '0;
      fatal_count_r <= '0;
    end else begin
      if (wr_corr_capt && wdata[CAPT_VALID]) begin
        corr_capt_r.valid <= 1'b0;
      end
      if (corr_first.valid && (!corr_capt_r.valid || (wr_corr_capt && wdata[CAPT_VALID]))) begin
        corr_capt_r <= corr_first;
      end

      if (wr_fatal_capt && wdata[CAPT_VALID]) begin
        fatal_capt_r.valid <= 1'b0;
      end
      if (fatal_first.valid && (!fatal_capt_r.valid || (wr_fatal_capt && wdata[CAPT_VALID]))) begin
        fatal_capt_r <= fatal_first;
      end

      begin
        logic [ERR_CNT_W:0] sum;
        sum = {1'b0, fatal_count_r} + (ERR_CNT_W + 1)'(fatal_inc_r);
        fatal_count_r <= sum[ERR_CNT_W] ? '1 : sum[ERR_CNT_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Audit faults
  // ---------------------------------------------------------------------------
  audit_rpt_t                 audit_r;
  logic                       double_free_r;
  logic                       double_alloc_r;
  logic                       lost_r;
  logic                       check_done_r;
  logic                       idle_r;
  logic       [   CELL_W-1:0] fault_cell_r;
  logic                       fault_alloc_r;
  logic                       fault_valid_r;
  logic       [AUD_CNT_W-1:0] free_faults_r;
  logic       [AUD_CNT_W-1:0] alloc_faults_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      audit_r <= '0;
    end else begin
      audit_r <= i_audit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      double_free_r  <= 1'b0;
      double_alloc_r <= 1'b0;
      fault_cell_r   <= '0;
      fault_alloc_r  <= 1'b0;
      fault_valid_r  <= 1'b0;
      free_faults_r  <= '0;
      alloc_faults_r <= '0;
    end else begin
      if (wr_audit_status) begin
        double_free_r  <= double_free_r && !wdata[AUD_DOUBLE_FREE];
        double_alloc_r <= double_alloc_r && !wdata[AUD_DOUBLE_ALLOC];
      end
      if (audit_r.double_free) begin
        double_free_r <= 1'b1;
      end
      if (audit_r.double_alloc) begin
        double_alloc_r <= 1'b1;
      end

      if (wr_audit_cell && wdata[AUD_CELL_VALID]) begin
        fault_valid_r <= 1'b0;
      end
      if ((audit_r.double_free || audit_r.double_alloc)
          && (!fault_valid_r || (wr_audit_cell && wdata[AUD_CELL_VALID]))) begin
        fault_valid_r <= 1'b1;
        fault_alloc_r <= !audit_r.double_free;
        fault_cell_r  <= audit_r.double_free ? audit_r.free_cell : audit_r.alloc_cell;
      end

      if (audit_r.double_free && free_faults_r != '1) begin
        free_faults_r <= free_faults_r + AUD_CNT_W'(1);
      end
      if (audit_r.double_alloc && alloc_faults_r != '1) begin
        alloc_faults_r <= alloc_faults_r + AUD_CNT_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Conservation check
  // ---------------------------------------------------------------------------
  // The charged total is summed over two stages. It is compared only in an
  // idle block, so its lag does not matter.
  logic [           3:0][CHARGED_W-1:0] charged_pair_r;
  logic [ CHARGED_W-1:0]                charged_r;
  logic                                 check;
  logic                                 check_idle;
  logic                                 check_lost;
  logic [CELL_CNT_W-1:0]                snap_free_r;
  logic [CELL_CNT_W-1:0]                snap_owned_r;
  logic [ CHARGED_W-1:0]                snap_charged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charged_pair_r <= '0;
      charged_r      <= '0;
    end else begin
      for (int pair = 0; pair < 4; pair++) begin
        charged_pair_r[pair] <= CHARGED_W'(i_class_cells[2*pair])
                              + CHARGED_W'(i_class_cells[2*pair+1]);
      end
      charged_r <= (charged_pair_r[0] + charged_pair_r[1])
                 + (charged_pair_r[2] + charged_pair_r[3]);
    end
  end

  assign check = wr_audit_ctrl && wdata[AUD_CHECK];
  assign check_idle = wdata[AUD_IDLE];
  assign check_lost = (32'(audit_r.list_cells) + 32'(audit_r.owned_cells) != CELLS)
                   || (check_idle && (CHARGED_W'(audit_r.owned_cells) != charged_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r         <= 1'b0;
      lost_r         <= 1'b0;
      check_done_r   <= 1'b0;
      snap_free_r    <= '0;
      snap_owned_r   <= '0;
      snap_charged_r <= '0;
    end else begin
      if (wr_audit_ctrl) begin
        idle_r <= wdata[AUD_IDLE];
      end
      if (wr_audit_status) begin
        lost_r       <= lost_r && !wdata[AUD_LOST];
        check_done_r <= check_done_r && !wdata[AUD_CHECK_DONE];
      end
      if (check) begin
        snap_free_r    <= audit_r.list_cells;
        snap_owned_r   <= audit_r.owned_cells;
        snap_charged_r <= charged_r;
        check_done_r   <= 1'b1;
        if (check_lost) begin
          lost_r <= 1'b1;
        end
      end
    end
  end

  // Interrupt events
  assign o_audit_fault = audit_r.double_free || audit_r.double_alloc || (check && check_lost);
  assign o_audit_done  = check;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    o_rdata = '0;
    if (i_req.region == RGN_GLOBAL) begin
      unique case (word)
        G_ECC_FATAL: begin
          o_rdata = fatal_count_r;
        end
        G_ECC_INJECT: begin
          o_rdata[INJ_MEM_LSB+:MEM_W]       = inj_mem_r;
          o_rdata[INJ_DOUBLE]               = inj_double_r;
          o_rdata[INJ_BIT_LSB+:ECC_SYND_W]  = inj_bit_r;
          o_rdata[INJ_BIT2_LSB+:ECC_SYND_W] = inj_bit2_r;
          o_rdata[INJ_ARM]                  = armed_r;
        end
        G_ECC_CORR_CAPT: begin
          o_rdata[CAPT_ADDR_LSB+:ECC_ADDR_W] = corr_capt_r.addr;
          o_rdata[CAPT_SYND_LSB+:ECC_SYND_W] = corr_capt_r.syndrome;
          o_rdata[CAPT_MEM_LSB+:MEM_W]       = corr_capt_r.mem;
          o_rdata[CAPT_VALID]                = corr_capt_r.valid;
        end
        G_ECC_FATAL_CAPT: begin
          o_rdata[CAPT_ADDR_LSB+:ECC_ADDR_W] = fatal_capt_r.addr;
          o_rdata[CAPT_SYND_LSB+:ECC_SYND_W] = fatal_capt_r.syndrome;
          o_rdata[CAPT_MEM_LSB+:MEM_W]       = fatal_capt_r.mem;
          o_rdata[CAPT_VALID]                = fatal_capt_r.valid;
        end
        G_AUDIT_CTRL: begin
          o_rdata[AUD_IDLE] = idle_r;
        end
        G_AUDIT_STATUS: begin
          o_rdata[AUD_DOUBLE_FREE]  = double_free_r;
          o_rdata[AUD_DOUBLE_ALLOC] = double_alloc_r;
          o_rdata[AUD_LOST]         = lost_r;
          o_rdata[AUD_CHECK_DONE]   = check_done_r;
        end
        G_AUDIT_CELL: begin
          o_rdata[CELL_W-1:0]    = fault_cell_r;
          o_rdata[AUD_CELL_ALLOC] = fault_alloc_r;
          o_rdata[AUD_CELL_VALID] = fault_valid_r;
        end
        G_AUDIT_COUNT: begin
          o_rdata = {alloc_faults_r, free_faults_r};
        end
        G_AUDIT_FREE: begin
          o_rdata[CELL_CNT_W-1:0] = snap_free_r;
        end
        G_AUDIT_OWNED: begin
          o_rdata[CELL_CNT_W-1:0] = snap_owned_r;
        end
        G_AUDIT_CHARGED: begin
          o_rdata[CHARGED_W-1:0] = snap_charged_r;
        end
        default: begin
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // An injection lands in one memory only, and only while armed. A reset
  // cycle counts as disarmed, because its armed flag is the power-up value
  // when the reset lasts a single cycle.
  ap_done_when_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_injected |-> $past(
      i_rst_n && o_ecc_inject.armed
  ) && $onehot(
      i_injected
  ));
  ap_armed_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) armed_r |-> flip_r != '0);
  ap_armed_mem :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) armed_r |-> 32'(inj_mem_r) < NUM_MEM);
`endif

endmodule
