// =============================================================================
// agt_admit.sv : admission, buffer accounting and XOFF
// =============================================================================

module agt_admit
  import agt_pkg::*;
#(
    parameter int unsigned FLOWS = 16384,
    parameter int unsigned CELLS = 8192
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_init_done,
    input  logic i_fatal,
    output logic o_init_done,

    // Requests from ingress
    input  logic                                  i_adm_req_valid,
    input  adm_req_t                              i_adm_req,
    output logic                                  o_adm_rsp_valid,
    output adm_rsp_t                              o_adm_rsp,
    output logic     [NUM_SRC-1:0][NUM_CLASS-1:0] o_adm_hold,

    // Staged beats of each source, at the head and behind it
    input logic [NUM_SRC-1:0]              i_stage_valid,
    input logic [NUM_SRC-1:0][CLASS_W-1:0] i_stage_cls,
    input logic [NUM_SRC-1:0][  LEN_W-1:0] i_stage_len,
    input logic [NUM_SRC-1:0]              i_stage_next_valid,
    input logic [NUM_SRC-1:0][CLASS_W-1:0] i_stage_next_cls,
    input logic [NUM_SRC-1:0][  LEN_W-1:0] i_stage_next_len,
    input logic [NUM_SRC-1:0]              i_stage_pop,

    // Flow control
    output logic [NUM_SRC-1:0][NUM_CLASS-1:0] o_src_xoff,

    // Charge release
    input  logic        [NUM_REL-1:0] i_rel_valid,
    input  adm_charge_t [NUM_REL-1:0] i_rel,
    output logic        [NUM_REL-1:0] o_rel_ready,

    // Configuration
    input  class_cfg_t [ NUM_CLASS-1:0] i_class_cfg,
    input  logic       [     LEN_W-1:0] i_mtu,
    input  logic       [      FLOW_W:0] i_flow_count,
    input  logic       [CELL_CNT_W-1:0] i_shared_cells,
    input  logic                        i_cfg_valid,
    input  cfg_req_t                    i_cfg,
    output logic                        o_cfg_ack,
    output flow_cfg_t                   o_cfg_rdata,

    // Status
    output adm_occ_t                              o_occ,
    output logic     [NUM_SRC-1:0][NUM_CLASS-1:0] o_xoff_ev
);

  // ---------------------------------------------------------------------------
  // Flow admission entry
  // ---------------------------------------------------------------------------
  localparam int unsigned ADDR_W = (FLOWS > 1) ? $clog2(FLOWS) : 1;

  typedef struct packed {
    logic               valid;
    logic               flushing;
    logic [CLASS_W-1:0] cls;
  } adm_entry_t;

  localparam int unsigned ENTRY_W = $bits(adm_entry_t);

  typedef enum logic [2:0] {
    CFG_ST_INIT,
    CFG_ST_IDLE,
    CFG_ST_SLOT,
    CFG_ST_MODIFY,
    CFG_ST_DONE
  } cfg_state_e;

  // ---------------------------------------------------------------------------
  // Table RAM
  // ---------------------------------------------------------------------------
  logic                    ram_re;
  logic       [ADDR_W-1:0] ram_raddr;
  adm_entry_t              ram_rdata;
  logic                    ram_we;
  logic       [ADDR_W-1:0] ram_waddr;
  adm_entry_t              ram_wdata;

  agt_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(ENTRY_W)
  ) u_table (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  // ---------------------------------------------------------------------------
  // Configuration and initialization
  // ---------------------------------------------------------------------------
  cfg_state_e              cfg_state_r;
  cfg_state_e              cfg_state_nxt;
  logic       [ADDR_W-1:0] sweep_r;
  cfg_req_t                cfg_r;
  logic                    cfg_ack_r;
  flow_cfg_t               cfg_rdata_r;
  logic                    init_done_r;
  logic                    cfg_slot;
  adm_entry_t              cfg_new;

  // The table read port serves requests first. A configuration access takes
  // a cycle without a request, and holds every source meanwhile so that such a
  // cycle comes within three cycles.
  assign cfg_slot = (cfg_state_r == CFG_ST_SLOT) && !i_adm_req_valid;

  always_comb begin
    cfg_new = ram_rdata;
    case (cfg_r.op)
      CFG_WRITE: begin
        cfg_new.valid = cfg_r.data.valid;
        cfg_new.cls   = cfg_r.data.cls;
      end
      CFG_FLUSH_SET: cfg_new.flushing = 1'b1;
      CFG_FLUSH_CLR: cfg_new.flushing = 1'b0;
      default: ;
    endcase
  end

  always_comb begin
    cfg_state_nxt = cfg_state_r;
    case (cfg_state_r)
      CFG_ST_INIT: begin
        if (32'(sweep_r) == FLOWS - 1) begin
          cfg_state_nxt = CFG_ST_IDLE;
        end
      end
      CFG_ST_IDLE: begin
        if (i_cfg_valid) begin
          cfg_state_nxt = CFG_ST_SLOT;
        end
      end
      CFG_ST_SLOT: begin
        if (cfg_slot) begin
          cfg_state_nxt = CFG_ST_MODIFY;
        end
      end
      CFG_ST_MODIFY: cfg_state_nxt = CFG_ST_DONE;
      CFG_ST_DONE: begin
        if (!i_cfg_valid) begin
          cfg_state_nxt = CFG_ST_IDLE;
        end
      end
      default: cfg_state_nxt = CFG_ST_INIT;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_state_r <= CFG_ST_INIT;
      sweep_r     <= '0;
      cfg_ack_r   <= 1'b0;
      init_done_r <= 1'b0;
    end else begin
      cfg_state_r <= cfg_state_nxt;
      cfg_ack_r   <= (cfg_state_r == CFG_ST_MODIFY);
      if (cfg_state_r == CFG_ST_INIT) begin
        sweep_r <= sweep_r + ADDR_W'(1);
      end
      if ((cfg_state_r == CFG_ST_INIT) && (cfg_state_nxt == CFG_ST_IDLE)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cfg_state_r == CFG_ST_IDLE) begin
      cfg_r <= i_cfg;
    end
    if ((cfg_state_r == CFG_ST_MODIFY) && (cfg_r.op == CFG_READ)) begin
      cfg_rdata_r          <= '0;
      cfg_rdata_r.valid    <= ram_rdata.valid;
      cfg_rdata_r.flushing <= ram_rdata.flushing;
      cfg_rdata_r.cls      <= ram_rdata.cls;
    end
  end

  assign ram_we    = (cfg_state_r == CFG_ST_INIT) ||
      ((cfg_state_r == CFG_ST_MODIFY) && (cfg_r.op != CFG_READ));
  assign ram_waddr = (cfg_state_r == CFG_ST_INIT) ? sweep_r : ADDR_W'(cfg_r.flow);
  assign ram_wdata = (cfg_state_r == CFG_ST_INIT) ? '0 : cfg_new;

  assign o_init_done = init_done_r;
  assign o_cfg_ack = cfg_ack_r;
  assign o_cfg_rdata = cfg_rdata_r;

  // ---------------------------------------------------------------------------
  // Stage 0: table read
  // ---------------------------------------------------------------------------
  logic     req_valid_r;
  adm_req_t req_r;

  assign ram_re    = i_adm_req_valid || cfg_slot;
  assign ram_raddr = i_adm_req_valid ? ADDR_W'(i_adm_req.desc.flow) : ADDR_W'(cfg_r.flow);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= i_adm_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adm_req_valid) begin
      req_r <= i_adm_req;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: checks and decision
  // ---------------------------------------------------------------------------
  src_desc_t                                  desc;
  err_e                                       err;
  logic      [PKT_CELLS_W-1:0]                cells;
  logic                                       dec_accept;
  pool_e                                      dec_pool;
  logic                                       dec_ce;
  logic      [    NUM_SRC-1:0][NUM_CLASS-1:0] xoff;

  assign desc  = req_r.desc;
  assign cells = len_cells(desc.len);

  always_comb begin
    if ((({1'b0, desc.flow}) >= i_flow_count) || (32'(desc.flow) >= FLOWS)) begin
      err = ERR_FLOW_RANGE;
    end else if (!ram_rdata.valid) begin
      err = ERR_FLOW_INVALID;
    end else if (!i_class_cfg[desc.cls].enable) begin
      err = ERR_CLASS_DISABLED;
    end else if (desc.cls != ram_rdata.cls) begin
      err = ERR_CLASS_MISMATCH;
    end else if (ram_rdata.flushing) begin
      err = ERR_FLUSHING;
    end else if ((desc.len == '0) || (desc.len > i_mtu)) begin
      err = ERR_LENGTH;
    end else begin
      err = ERR_NONE;
    end
  end

  agt_admit_acct u_acct (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req_valid       (i_adm_req_valid),
      .i_req_cls         (i_adm_req.desc.cls),
      .i_req_len         (i_adm_req.desc.len),
      .i_stage_valid     (i_stage_valid),
      .i_stage_cls       (i_stage_cls),
      .i_stage_len       (i_stage_len),
      .i_stage_next_valid(i_stage_next_valid),
      .i_stage_next_cls  (i_stage_next_cls),
      .i_stage_next_len  (i_stage_next_len),
      .i_stage_pop       (i_stage_pop),
      .i_dec_valid       (req_valid_r && (err == ERR_NONE)),
      .i_dec_src         (req_r.src),
      .i_dec_cls         (desc.cls),
      .i_dec_cells       (cells),
      .i_dec_ecn         (desc.ecn),
      .o_dec_accept      (dec_accept),
      .o_dec_pool        (dec_pool),
      .o_dec_ce          (dec_ce),
      .i_rel_valid       (i_rel_valid),
      .i_rel             (i_rel),
      .o_rel_ready       (o_rel_ready),
      .i_class_cfg       (i_class_cfg),
      .i_mtu             (i_mtu),
      .i_shared_cells    (i_shared_cells),
      .i_hold_all        (cfg_state_nxt == CFG_ST_SLOT),
      .o_xoff            (xoff),
      .o_xoff_ev         (o_xoff_ev),
      .o_hold            (o_adm_hold),
      .o_occ             (o_occ)
  );

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  logic     rsp_valid_r;
  adm_rsp_t rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= req_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_valid_r) begin
      rsp_r.err         <= err;
      rsp_r.charge.src  <= req_r.src;
      rsp_r.charge.cls  <= desc.cls;
      rsp_r.charge.pool <= dec_pool;
      if (err != ERR_NONE) begin
        rsp_r.verdict      <= ADM_DROP_ERROR;
        rsp_r.ce           <= 1'b0;
        rsp_r.charge.cells <= '0;
      end else if (!dec_accept) begin
        rsp_r.verdict      <= ADM_DROP_CONGESTION;
        rsp_r.ce           <= 1'b0;
        rsp_r.charge.cells <= '0;
      end else begin
        rsp_r.verdict      <= ADM_ACCEPT;
        rsp_r.ce           <= dec_ce;
        rsp_r.charge.cells <= cells;
      end
    end
  end

  assign o_adm_rsp_valid = rsp_valid_r;
  assign o_adm_rsp       = rsp_r;
  assign o_src_xoff      = xoff | {(NUM_SRC * NUM_CLASS) {!i_init_done || i_fatal}};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_no_req_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adm_req_valid |-> init_done_r);
  ap_slot_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cfg_state_r == CFG_ST_SLOT) |-> ##[0:4] (cfg_state_r == CFG_ST_MODIFY));
  ap_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_ack_r |=> !cfg_ack_r);
  ap_rsp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_adm_req_valid |-> ##ADM_LAT o_adm_rsp_valid);
  ap_cells_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_shared_cells) <= CELLS);
`endif

endmodule
