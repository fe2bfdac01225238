// =============================================================================
// agt_csr.sv : APB4 registers, tables and counters
// =============================================================================

module agt_csr
  import agt_pkg::*;
  import agt_csr_pkg::*;
#(
    parameter int unsigned FLOWS = 16384,
    parameter int unsigned CELLS = 8192,
    parameter int unsigned TIERS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic [             2:0] i_apb_pprot,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,
    output logic                    o_irq,

    // Time base and status
    output logic [  TIME_W-1:0] o_now,
    input  logic [NUM_INIT-1:0] i_init_done,
    output logic                o_init_done,
    output logic                o_fatal,

    // Tables
    output class_cfg_t [ NUM_CLASS-1:0] o_class_cfg,
    input  logic       [ NUM_CLASS-1:0] i_class_busy,
    output logic       [     LEN_W-1:0] o_mtu,
    output logic       [      FLOW_W:0] o_flow_count,
    output logic       [CELL_CNT_W-1:0] o_shared_cells,
    output port_cfg_t                   o_port_cfg,

    // Inverse weight table, held by the rank unit
    output logic                o_weight_wr_valid,
    output logic [  LIST_W-1:0] o_weight_wr_list,
    output logic [WEIGHT_W-1:0] o_weight_wr_value,
    output logic [  LIST_W-1:0] o_weight_rd_list,
    input  logic [WEIGHT_W-1:0] i_weight_rd_value,

    // Flow table copies
    output logic                    o_cfg_valid,
    output cfg_req_t                o_cfg,
    input  logic      [NUM_CFG-1:0] i_cfg_ack,
    input  flow_cfg_t [NUM_CFG-1:0] i_cfg_rdata,

    // Flush
    output logic       o_flush_valid,
    output flush_req_t o_flush,
    input  logic       i_flush_ready,
    input  logic       i_flush_done,

    // Statistics and status inputs
    input logic                                      i_in_stat_valid,
    input in_stat_t                                  i_in_stat,
    input logic                                      i_out_stat_valid,
    input out_stat_t                                 i_out_stat,
    input logic      [   NUM_SRC-1:0][NUM_CLASS-1:0] i_xoff_ev,
    input adm_occ_t                                  i_occ,
    input logic      [CELL_CNT_W-1:0]                i_free_count,
    input logic      [   NUM_ECC-1:0]                i_ecc_corr,
    input logic      [   NUM_ECC-1:0]                i_ecc_fatal,

    // Error injection, capture and audit
    input  ecc_capt_t   [NUM_MEM-1:0] i_ecc_capt,
    input  logic        [NUM_ECC-1:0] i_injected,
    output ecc_inject_t               o_ecc_inject,
    input  audit_rpt_t                i_audit
);

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  csr_req_t                                   req;
  logic                                       reg_valid;
  logic       [APB_DATA_W-1:0]                reg_rdata;
  logic                                       reg_err;
  logic       [APB_DATA_W-1:0]                table_rdata;
  logic                                       table_err;
  logic       [APB_DATA_W-1:0]                error_rdata;
  logic                                       error_err;
  logic                                       audit_fault;
  logic                                       audit_done;
  logic       [     CNT_W-1:0]                cnt_value;
  logic       [   NUM_ERR-1:1][ERR_CNT_W-1:0] err_count;

  logic                                       apb_cfg_valid;
  cfg_op_e                                    apb_cfg_op;
  logic       [    FLOW_W-1:0]                apb_cfg_flow;
  flow_cfg_t                                  apb_cfg_data;
  logic                                       apb_cfg_done;
  flow_cfg_t                                  apb_cfg_rdata;

  logic                                       flush_start;
  flush_req_t                                 flush_start_req;
  logic                                       flush_busy;
  logic                                       flush_done;
  logic                                       flush_cfg_valid;
  cfg_op_e                                    flush_cfg_op;
  logic       [    FLOW_W-1:0]                flush_cfg_flow;
  logic                                       flush_cfg_done;

  logic                                       fb_rd_valid;
  logic       [    FLOW_W-1:0]                fb_rd_flow;
  logic                                       fb_rd_ready;
  logic                                       fb_rd_resp_valid;
  logic       [     CNT_W-1:0]                fb_rd_value;
  logic                                       fb_init_done;
  logic                                       sent_valid;

  logic       [    TIME_W-1:0]                now_r;
  logic                                       init_done_r;
  logic                                       fatal_r;

  // ---------------------------------------------------------------------------
  // Time base, initialization and fatal state
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r       <= '0;
      init_done_r <= 1'b0;
      fatal_r     <= 1'b0;
    end else begin
      now_r       <= now_r + TIME_W'(1);
      init_done_r <= (&i_init_done) && fb_init_done;
      if (|i_ecc_fatal) begin
        fatal_r <= 1'b1;
      end
    end
  end

  assign o_now       = now_r;
  assign o_init_done = init_done_r;
  assign o_fatal     = fatal_r;

  // ---------------------------------------------------------------------------
  // Corrected errors outside the fatal state
  // ---------------------------------------------------------------------------
  // Units whose state is lost after an uncorrectable error keep reporting
  // corrected errors on words never written, so these are dropped here.
  logic      [NUM_ECC-1:0] ecc_corr;
  ecc_capt_t [NUM_MEM-1:0] ecc_capt;

  assign ecc_corr = fatal_r ? '0 : i_ecc_corr;

  always_comb begin
    ecc_capt = i_ecc_capt;
    for (int mem = 0; mem < NUM_MEM; mem++) begin
      ecc_capt[mem].corr = i_ecc_capt[mem].corr && !fatal_r;
    end
  end

  // ---------------------------------------------------------------------------
  // APB front end
  // ---------------------------------------------------------------------------
  agt_csr_apb #(
      .FLOWS(FLOWS),
      .TIERS(TIERS)
  ) u_apb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_apb_psel        (i_apb_psel),
      .i_apb_penable     (i_apb_penable),
      .i_apb_pwrite      (i_apb_pwrite),
      .i_apb_paddr       (i_apb_paddr),
      .i_apb_pwdata      (i_apb_pwdata),
      .i_apb_pstrb       (i_apb_pstrb),
      .o_apb_pready      (o_apb_pready),
      .o_apb_prdata      (o_apb_prdata),
      .o_apb_pslverr     (o_apb_pslverr),
      .i_init_done       (init_done_r),
      .o_reg_valid       (reg_valid),
      .o_req             (req),
      .i_reg_rdata       (reg_rdata),
      .i_reg_err         (reg_err),
      .i_cnt_value       (cnt_value),
      .o_weight_rd_list  (o_weight_rd_list),
      .o_cfg_req_valid   (apb_cfg_valid),
      .o_cfg_req_op      (apb_cfg_op),
      .o_cfg_req_flow    (apb_cfg_flow),
      .o_cfg_req_data    (apb_cfg_data),
      .i_cfg_done        (apb_cfg_done),
      .i_cfg_rdata       (apb_cfg_rdata),
      .o_fb_rd_valid     (fb_rd_valid),
      .o_fb_rd_flow      (fb_rd_flow),
      .i_fb_rd_ready     (fb_rd_ready),
      .i_fb_rd_resp_valid(fb_rd_resp_valid),
      .i_fb_rd_value     (fb_rd_value)
  );

  // ---------------------------------------------------------------------------
  // Registers and tables
  // ---------------------------------------------------------------------------
  agt_csr_regs #(
      .FLOWS(FLOWS),
      .CELLS(CELLS),
      .TIERS(TIERS)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      (reg_valid),
      .i_req            (req),
      .o_rdata          (table_rdata),
      .o_err            (table_err),
      .i_now            (now_r),
      .i_init_done      (init_done_r),
      .i_fatal          (fatal_r),
      .i_ecc_corr       (ecc_corr),
      .i_ecc_fatal      (i_ecc_fatal),
      .i_flush_busy     (flush_busy),
      .i_flush_done     (flush_done),
      .i_occ            (i_occ),
      .i_free_count     (i_free_count),
      .i_err_count      (err_count),
      .i_audit_fault    (audit_fault),
      .i_audit_done     (audit_done),
      .o_flush_start    (flush_start),
      .o_flush_start_req(flush_start_req),
      .o_class_cfg      (o_class_cfg),
      .i_class_busy     (i_class_busy),
      .o_mtu            (o_mtu),
      .o_flow_count     (o_flow_count),
      .o_shared_cells   (o_shared_cells),
      .o_port_cfg       (o_port_cfg),
      .o_irq            (o_irq),
      .o_weight_wr_valid(o_weight_wr_valid),
      .o_weight_wr_list (o_weight_wr_list),
      .o_weight_wr_value(o_weight_wr_value),
      .i_weight_rd_value(i_weight_rd_value)
  );

  // ---------------------------------------------------------------------------
  // Memory errors and audit
  // ---------------------------------------------------------------------------
  agt_csr_errors #(
      .FLOWS(FLOWS),
      .CELLS(CELLS)
  ) u_errors (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (reg_valid),
      .i_req        (req),
      .o_rdata      (error_rdata),
      .o_err        (error_err),
      .i_init_done  (init_done_r),
      .i_ecc_fatal  (i_ecc_fatal),
      .i_ecc_capt   (ecc_capt),
      .i_injected   (i_injected),
      .o_ecc_inject (o_ecc_inject),
      .i_audit      (i_audit),
      .i_class_cells(i_occ.class_cells),
      .o_audit_fault(audit_fault),
      .o_audit_done (audit_done)
  );

  // Each register block reads zero outside its own words
  assign reg_rdata = table_rdata | error_rdata;
  assign reg_err = table_err || error_err;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  assign sent_valid = i_out_stat_valid && !i_out_stat.aborted;

  agt_csr_stats u_stats (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_in_stat_valid(i_in_stat_valid),
      .i_in_stat      (i_in_stat),
      .i_sent_valid   (sent_valid),
      .i_sent_cls     (i_out_stat.cls),
      .i_sent_len     (i_out_stat.len),
      .i_xoff_ev      (i_xoff_ev),
      .i_rd_region    (req.region),
      .i_rd_index     (req.index[CLASS_W-1:0]),
      .i_rd_counter   (req.word[CNT_SEL_W:1]),
      .o_cnt_value    (cnt_value),
      .o_err_count    (err_count)
  );

  agt_csr_flow_bytes #(
      .FLOWS(FLOWS)
  ) u_flow_bytes (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (fb_init_done),
      .i_sent_valid   (sent_valid),
      .i_sent_flow    (i_out_stat.flow),
      .i_sent_len     (i_out_stat.len),
      .i_rd_valid     (fb_rd_valid),
      .i_rd_flow      (fb_rd_flow),
      .o_rd_ready     (fb_rd_ready),
      .o_rd_resp_valid(fb_rd_resp_valid),
      .o_rd_value     (fb_rd_value)
  );

  // ---------------------------------------------------------------------------
  // Flow table bus and flush
  // ---------------------------------------------------------------------------
  agt_csr_cfg u_cfg (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_done  (init_done_r),
      .i_flush_valid(flush_cfg_valid),
      .i_flush_op   (flush_cfg_op),
      .i_flush_flow (flush_cfg_flow),
      .o_flush_done (flush_cfg_done),
      .i_apb_valid  (apb_cfg_valid),
      .i_apb_op     (apb_cfg_op),
      .i_apb_flow   (apb_cfg_flow),
      .i_apb_data   (apb_cfg_data),
      .o_apb_done   (apb_cfg_done),
      .o_apb_rdata  (apb_cfg_rdata),
      .o_cfg_valid  (o_cfg_valid),
      .o_cfg        (o_cfg),
      .i_cfg_ack    (i_cfg_ack),
      .i_cfg_rdata  (i_cfg_rdata)
  );

  agt_csr_flush u_flush (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (flush_start),
      .i_start_req  (flush_start_req),
      .o_busy       (flush_busy),
      .o_done       (flush_done),
      .o_cfg_valid  (flush_cfg_valid),
      .o_cfg_op     (flush_cfg_op),
      .o_cfg_flow   (flush_cfg_flow),
      .i_cfg_done   (flush_cfg_done),
      .o_flush_valid(o_flush_valid),
      .o_flush      (o_flush),
      .i_flush_ready(i_flush_ready),
      .i_flush_done (i_flush_done)
  );

  // APB protection is accepted and ignored.
  logic unused_pprot;
  assign unused_pprot = ^i_apb_pprot;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  ap_fatal_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fatal |=> o_fatal);
  ap_init_needs_units :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_done |-> $past(&i_init_done));
  ap_cfg_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_valid |-> o_init_done);
`endif

endmodule
