// =============================================================================
// agt_tiers_node.sv : tier-node memory with SECDED, sweep and scrubber
// =============================================================================

module agt_tiers_node
  import agt_pkg::*;
  import agt_tiers_pkg::*;
#(
    parameter int unsigned FLOWS = 16384
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Append write, always taken after the sweep
    input logic                    i_wr_valid,
    input logic       [FLOW_W-1:0] i_wr_flow,
    input tier_node_t              i_wr_node,

    // Refill read, always taken; data in the next cycle
    input  logic                    i_rd_valid,
    input  logic       [FLOW_W-1:0] i_rd_flow,
    output logic                    o_rd_valid,
    output tier_node_t              o_rd_node,

    // Scrubber needs the write port in the next cycle
    output logic o_wr_hold,

    input logic [  VALUE_W-1:0] i_threshold,
    input logic [NUM_CLASS-1:0] i_class_time,

    output logic o_ecc_corr,
    output logic o_ecc_fatal,

    // Error injection and capture
    input  ecc_inject_t i_ecc_inject,
    output logic        o_injected,
    output ecc_capt_t   o_ecc_capt
);

  localparam int unsigned ADDR_W = $clog2(FLOWS);
  localparam int unsigned CODE_W = agt_secded_pkg::code_bits(NODE_W);
  localparam int unsigned PAR_W = agt_secded_pkg::par_bits(NODE_W);
  localparam int unsigned WAIT_W = 4;
  localparam int unsigned HOLD_AFTER = 8;

  typedef enum logic [1:0] {
    SCRUB_READ  = 2'd0,
    SCRUB_CHECK = 2'd1,
    SCRUB_WRITE = 2'd2
  } scrub_state_e;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                      init_done_r;
  logic         [ADDR_W-1:0] sweep_addr_r;
  scrub_state_e              scrub_state_r;
  logic         [ADDR_W-1:0] scrub_addr_r;
  tier_node_t                scrub_node_r;
  logic                      scrub_cancel_r;
  logic         [WAIT_W-1:0] scrub_wait_r;
  logic                      hold_r;
  logic                      rd_refill_r;
  logic                      report_corr_r;
  logic                      report_fatal_r;
  logic         [ADDR_W-1:0] report_addr_r;
  logic         [ PAR_W-1:0] report_syndrome_r;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  logic                      ram_re;
  logic         [ADDR_W-1:0] ram_raddr;
  logic         [CODE_W-1:0] ram_rdata;
  logic                      ram_we;
  logic         [ADDR_W-1:0] ram_waddr;
  tier_node_t                ram_wnode;
  logic         [CODE_W-1:0] ram_wdata;
  logic         [CODE_W-1:0] ram_wdata_inj;
  logic         [ADDR_W-1:0] rd_addr_r;
  logic         [ PAR_W-1:0] rd_syndrome;
  logic                      scrub_rd;
  logic                      scrub_wr;
  logic                      app_hits_scrub;
  logic                      scrub_drop;
  logic                      rd_report;

  // Reads: refill first, the scrubber takes idle cycles
  assign scrub_rd = init_done_r && (scrub_state_r == SCRUB_READ) && !i_rd_valid;
  assign ram_re = i_rd_valid || scrub_rd;
  assign ram_raddr = i_rd_valid ? ADDR_W'(i_rd_flow) : scrub_addr_r;

  // Writes: sweep, then appends, then scrubber write-back
  assign scrub_wr = init_done_r && (scrub_state_r == SCRUB_WRITE) && !i_wr_valid && !scrub_cancel_r;

  always_comb begin
    ram_we    = 1'b1;
    ram_waddr = sweep_addr_r;
    ram_wnode = '0;
    if (init_done_r) begin
      ram_we    = i_wr_valid || scrub_wr;
      ram_waddr = i_wr_valid ? ADDR_W'(i_wr_flow) : scrub_addr_r;
      ram_wnode = i_wr_valid ? i_wr_node : scrub_node_r;
    end
  end

  agt_secded_enc #(
      .DATA_W(NODE_W)
  ) u_enc (
      .i_data(ram_wnode),
      .o_code(ram_wdata)
  );

  agt_secded_inject #(
      .CODE_W(CODE_W),
      .MEM   (MEM_TIER_NODE)
  ) u_inject (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_inject (i_ecc_inject),
      .i_we     (ram_we),
      .i_code   (ram_wdata),
      .o_code   (ram_wdata_inj),
      .o_applied(o_injected)
  );

  agt_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata_inj)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  tier_node_t rd_node;
  logic       rd_corrected;
  logic       rd_uncorrectable;
  logic       rd_stale;
  tier_node_t rd_clamped;

  agt_secded_dec #(
      .DATA_W(NODE_W)
  ) u_dec (
      .i_code         (ram_rdata),
      .o_data         (rd_node),
      .o_corrected    (rd_corrected),
      .o_uncorrectable(rd_uncorrectable),
      .o_syndrome     (rd_syndrome)
  );

  assign rd_stale = i_class_time[rd_node.cls] && !serial_lt(i_threshold, rd_node.value);

  always_comb begin
    rd_clamped = rd_node;
    if (rd_stale) begin
      rd_clamped.value = i_threshold;
    end
  end

  assign o_rd_valid = rd_refill_r;
  assign o_rd_node = rd_clamped;

  // ---------------------------------------------------------------------------
  // Scrubber
  // ---------------------------------------------------------------------------
  // An append to the scrubbed node between its read and its write-back wins,
  // so the write-back is dropped. An append in the read cycle or the check
  // cycle also drops the report, because it replaces the word being checked.
  assign app_hits_scrub = i_wr_valid && (ADDR_W'(i_wr_flow) == scrub_addr_r);
  assign scrub_drop = scrub_cancel_r || app_hits_scrub;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r    <= 1'b0;
      sweep_addr_r   <= '0;
      scrub_state_r  <= SCRUB_READ;
      scrub_addr_r   <= '0;
      scrub_cancel_r <= 1'b0;
      scrub_wait_r   <= '0;
      hold_r         <= 1'b0;
      rd_refill_r    <= 1'b0;
    end else begin
      rd_refill_r <= i_rd_valid;
      if (!init_done_r) begin
        sweep_addr_r <= sweep_addr_r + ADDR_W'(1);
        if (32'(sweep_addr_r) == FLOWS - 1) begin
          init_done_r <= 1'b1;
        end
      end

      case (scrub_state_r)
        SCRUB_READ: begin
          if (scrub_rd) begin
            scrub_state_r  <= SCRUB_CHECK;
            scrub_cancel_r <= app_hits_scrub;
          end
        end
        SCRUB_CHECK: begin
          if ((rd_stale || rd_corrected) && !rd_uncorrectable && !scrub_drop) begin
            scrub_state_r <= SCRUB_WRITE;
            scrub_wait_r  <= '0;
          end else begin
            scrub_state_r <= SCRUB_READ;
            scrub_addr_r  <= scrub_addr_r + ADDR_W'(1);
          end
          scrub_cancel_r <= 1'b0;
        end
        SCRUB_WRITE: begin
          if (scrub_wr || app_hits_scrub) begin
            scrub_state_r <= SCRUB_READ;
            scrub_addr_r  <= scrub_addr_r + ADDR_W'(1);
            hold_r        <= 1'b0;
          end else begin
            scrub_wait_r <= scrub_wait_r + WAIT_W'(1);
            hold_r       <= (32'(scrub_wait_r) >= HOLD_AFTER - 1);
          end
        end
        default: begin
          scrub_state_r <= SCRUB_READ;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (scrub_state_r == SCRUB_CHECK) begin
      scrub_node_r <= rd_clamped;
    end
  end

  // ---------------------------------------------------------------------------
  // Error report
  // ---------------------------------------------------------------------------
  // Reports leave from flops in the cycle after the check. The append compare
  // of the check cycle then ends in a flop, off the path to the error ports.
  assign rd_report = rd_refill_r || ((scrub_state_r == SCRUB_CHECK) && !scrub_drop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_corr_r  <= 1'b0;
      report_fatal_r <= 1'b0;
    end else begin
      report_corr_r  <= rd_report && rd_corrected;
      report_fatal_r <= rd_report && rd_uncorrectable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_re) begin
      rd_addr_r <= ram_raddr;
    end
    report_addr_r     <= rd_addr_r;
    report_syndrome_r <= rd_syndrome;
  end

  assign o_init_done = init_done_r;
  assign o_wr_hold   = hold_r;
  assign o_ecc_corr  = report_corr_r;
  assign o_ecc_fatal = report_fatal_r;

  always_comb begin
    o_ecc_capt.corr     = report_corr_r;
    o_ecc_capt.fatal    = report_fatal_r;
    o_ecc_capt.addr     = ECC_ADDR_W'(report_addr_r);
    o_ecc_capt.syndrome = ECC_SYND_W'(report_syndrome_r);
  end

`ifndef SYNTHESIS
  ap_no_write_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !init_done_r |-> !i_wr_valid && !i_rd_valid);
  ap_hold_frees_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> !i_wr_valid);
  ap_scrub_drop_read_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scrub_rd && app_hits_scrub |=> ##1 !o_ecc_corr && !o_ecc_fatal);
  ap_scrub_drop_check_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (scrub_state_r == SCRUB_CHECK) && app_hits_scrub |=> !o_ecc_corr && !o_ecc_fatal);
  ap_flow_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr_valid |-> 32'(i_wr_flow) < FLOWS) and (i_rd_valid |-> 32'(i_rd_flow) < FLOWS));
`endif

endmodule
