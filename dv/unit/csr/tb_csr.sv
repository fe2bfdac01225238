// =============================================================================
// tb_csr.sv : agt_csr register map, tables, flush and counters
// =============================================================================

module tb_csr;

  import agt_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and limits
  // ---------------------------------------------------------------------------
  localparam int unsigned FLOWS = 3000;
  localparam int unsigned CELLS = 2048;
  localparam int unsigned TIERS = 20;
  localparam int unsigned WATCHDOG = 1_000_000;
  localparam int unsigned BIG_EVENTS = 270_000;
  localparam int unsigned MAX_LEN = 16383;

  localparam logic [31:0] ID_VALUE = 32'h4147_5401;

  // Register addresses, from the register map
  localparam logic [19:0] A_ID = 20'h00000;
  localparam logic [19:0] A_STATUS = 20'h00004;
  localparam logic [19:0] A_IRQ_STATUS = 20'h00008;
  localparam logic [19:0] A_IRQ_ENABLE = 20'h0000C;
  localparam logic [19:0] A_FLOW_COUNT = 20'h00010;
  localparam logic [19:0] A_MTU = 20'h00014;
  localparam logic [19:0] A_SHARED_CELLS = 20'h00018;
  localparam logic [19:0] A_PORT_RATE = 20'h0001C;
  localparam logic [19:0] A_PORT_BURST = 20'h00020;
  localparam logic [19:0] A_FLUSH_CTRL = 20'h00024;
  localparam logic [19:0] A_ECC_CORR = 20'h00028;
  localparam logic [19:0] A_FREE_CELLS = 20'h0002C;
  localparam logic [19:0] A_SHARED_USED = 20'h00030;
  localparam logic [19:0] A_TIME = 20'h00034;
  localparam logic [19:0] A_ERR_BASE = 20'h00040;
  localparam logic [19:0] A_ECC_FATAL = 20'h00080;
  localparam logic [19:0] A_ECC_INJECT = 20'h00084;
  localparam logic [19:0] A_CORR_CAPT = 20'h00088;
  localparam logic [19:0] A_FATAL_CAPT = 20'h0008C;
  localparam logic [19:0] A_AUDIT_CTRL = 20'h000A0;
  localparam logic [19:0] A_AUDIT_STATUS = 20'h000A4;
  localparam logic [19:0] A_AUDIT_CELL = 20'h000A8;
  localparam logic [19:0] A_AUDIT_COUNT = 20'h000AC;
  localparam logic [19:0] A_AUDIT_FREE = 20'h000B0;
  localparam logic [19:0] A_AUDIT_OWNED = 20'h000B4;
  localparam logic [19:0] A_AUDIT_CHARGED = 20'h000B8;
  localparam logic [19:0] A_CLASS = 20'h01000;
  localparam logic [19:0] A_CLASS_CNT = 20'h02000;
  localparam logic [19:0] A_SRC_CNT = 20'h03000;
  localparam logic [19:0] A_TIER = 20'h04000;
  localparam logic [19:0] A_FLOW = 20'h40000;
  localparam logic [19:0] A_FLOW_CNT = 20'h80000;

  // Class counters in register order
  localparam int CC_PKTS_IN = 0;
  localparam int CC_BYTES_IN = 1;
  localparam int CC_PKTS_OUT = 2;
  localparam int CC_BYTES_OUT = 3;
  localparam int CC_DROPS = 4;
  localparam int CC_CE = 5;
  localparam int CC_XOFF = 6;
  localparam int SC_PKTS_IN = 0;
  localparam int SC_BYTES_IN = 1;
  localparam int SC_DROPS = 2;
  localparam int SC_ERR_DROPS = 3;

  // Class block word masks (words 1 to 9) and reset values
  localparam logic [31:0] CLASS_MASK[10] = '{
      32'h0000_0FFF,
      32'h0000_3FFF,
      32'h0000_3FFF,
      32'h0000_3FFF,
      32'h0000_3FFF,
      32'hFFFF_FFFF,
      32'h000F_FFFF,
      32'h000F_FFFF,
      32'h000F_FFFF,
      32'h000F_FFFF
  };

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                                       rst_n = 1'b0;
  logic                                       psel;
  logic                                       penable;
  logic                                       pwrite;
  logic       [APB_ADDR_W-1:0]                paddr;
  logic       [APB_DATA_W-1:0]                pwdata;
  logic       [           3:0]                pstrb;
  logic       [           2:0]                pprot;
  logic                                       pready;
  logic       [APB_DATA_W-1:0]                prdata;
  logic                                       pslverr;
  logic                                       irq;
  logic       [    TIME_W-1:0]                now;
  logic       [  NUM_INIT-1:0]                unit_init;
  logic                                       init_done;
  logic                                       fatal;
  class_cfg_t [ NUM_CLASS-1:0]                class_cfg;
  logic       [ MAX_LISTS-1:0][ WEIGHT_W-1:0] inv_weight;
  logic                                       weight_wr_valid;
  logic       [    LIST_W-1:0]                weight_wr_list;
  logic       [  WEIGHT_W-1:0]                weight_wr_value;
  logic       [    LIST_W-1:0]                weight_rd_list;
  logic       [  WEIGHT_W-1:0]                weight_rd_value;
  logic       [     LEN_W-1:0]                mtu;
  logic       [      FLOW_W:0]                flow_count;
  logic       [CELL_CNT_W-1:0]                shared_cells;
  port_cfg_t                                  port_cfg;
  logic                                       cfg_valid;
  cfg_req_t                                   cfg;
  logic       [   NUM_CFG-1:0]                cfg_ack;
  flow_cfg_t  [   NUM_CFG-1:0]                cfg_rdata;
  logic                                       flush_valid;
  flush_req_t                                 flush;
  logic                                       flush_ready;
  logic                                       flush_done;
  logic                                       in_valid;
  in_stat_t                                   in_stat;
  logic                                       out_valid;
  logic       [ NUM_CLASS-1:0]                class_busy;
  out_stat_t                                  out_stat;
  logic       [   NUM_SRC-1:0][NUM_CLASS-1:0] xoff_ev;
  adm_occ_t                                   occ;
  logic       [CELL_CNT_W-1:0]                free_count;
  logic       [   NUM_ECC-1:0]                ecc_corr;
  logic       [   NUM_ECC-1:0]                ecc_fatal;
  ecc_capt_t  [   NUM_MEM-1:0]                ecc_capt;
  logic       [   NUM_ECC-1:0]                inject_done;
  ecc_inject_t                                ecc_inject;
  audit_rpt_t                                 audit;

  agt_csr #(
      .FLOWS(FLOWS),
      .CELLS(CELLS),
      .TIERS(TIERS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_apb_psel      (psel),
      .i_apb_penable   (penable),
      .i_apb_pwrite    (pwrite),
      .i_apb_paddr     (paddr),
      .i_apb_pwdata    (pwdata),
      .i_apb_pstrb     (pstrb),
      .i_apb_pprot     (pprot),
      .o_apb_pready    (pready),
      .o_apb_prdata    (prdata),
      .o_apb_pslverr   (pslverr),
      .o_irq           (irq),
      .o_now           (now),
      .i_init_done     (unit_init),
      .o_init_done     (init_done),
      .o_fatal         (fatal),
      .o_class_cfg     (class_cfg),
      .i_class_busy    (class_busy),
      .o_weight_wr_valid(weight_wr_valid),
      .o_weight_wr_list(weight_wr_list),
      .o_weight_wr_value(weight_wr_value),
      .o_weight_rd_list(weight_rd_list),
      .i_weight_rd_value(weight_rd_value),
      .o_mtu           (mtu),
      .o_flow_count    (flow_count),
      .o_shared_cells  (shared_cells),
      .o_port_cfg      (port_cfg),
      .o_cfg_valid     (cfg_valid),
      .o_cfg           (cfg),
      .i_cfg_ack       (cfg_ack),
      .i_cfg_rdata     (cfg_rdata),
      .o_flush_valid   (flush_valid),
      .o_flush         (flush),
      .i_flush_ready   (flush_ready),
      .i_flush_done    (flush_done),
      .i_in_stat_valid (in_valid),
      .i_in_stat       (in_stat),
      .i_out_stat_valid(out_valid),
      .i_out_stat      (out_stat),
      .i_xoff_ev       (xoff_ev),
      .i_occ           (occ),
      .i_free_count    (free_count),
      .i_ecc_corr      (ecc_corr),
      .i_ecc_fatal     (ecc_fatal),
      .i_ecc_capt      (ecc_capt),
      .i_injected(inject_done),
      .o_ecc_inject    (ecc_inject),
      .i_audit         (audit)
  );

  // The inverse weight table sits in the rank unit, so its own module holds
  // the table here and its whole output is checked against the model.
  agt_rank_weights #(
      .TIERS(TIERS)
  ) u_weights (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_wr_valid  (weight_wr_valid),
      .i_wr_list   (weight_wr_list),
      .i_wr_value  (weight_wr_value),
      .i_rd_list   (weight_rd_list),
      .o_rd_value  (weight_rd_value),
      .i_pop_list  (weight_wr_list),
      .o_pop_value (),
      .o_inv_weight(inv_weight)
  );

  // ---------------------------------------------------------------------------
  // Random source and failure
  // ---------------------------------------------------------------------------
  int unsigned seed;
  int unsigned checks;

  function automatic int unsigned rnd(input int unsigned n);
    return (n == 0) ? 0 : ($urandom % n);
  endfunction

  function automatic void fail(input string msg);
    $display("FAIL: %s (time %0t)", msg, $time);
    $fatal(1, "tb_csr mismatch");
  endfunction

  function automatic void check32(input string what, input logic [31:0] got,
                                  input logic [31:0] exp);
    checks++;
    if (got !== exp) begin
      fail($sformatf("%s: got %08h expected %08h", what, got, exp));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  logic            [ 4:0] m_irq_en;
  logic            [ 4:0] m_irq_status;
  logic            [14:0] m_flow_count;
  logic            [13:0] m_mtu;
  logic            [13:0] m_shared;
  logic            [19:0] m_port_rate;
  logic            [19:0] m_port_burst;
  logic            [31:0] m_class       [NUM_CLASS] [       10];
  logic            [15:0] m_weight      [NUM_CLASS] [MAX_TIERS];
  logic            [23:0] m_pace_hold;
  bit                     m_flow_valid  [    FLOWS];
  logic            [ 2:0] m_flow_cls    [    FLOWS];
  logic            [ 4:0] m_flow_tier   [    FLOWS];
  logic            [23:0] m_flow_pace   [    FLOWS];
  longint unsigned        m_cc          [NUM_CLASS] [        7];
  longint unsigned        m_sc          [  NUM_SRC] [        4];
  longint unsigned        m_fb          [    FLOWS];
  int unsigned            m_err         [  NUM_ERR];
  longint unsigned        m_ecc;
  bit                     m_fatal;
  bit                     m_init;
  bit                     m_flush_busy;
  bit                     m_flush_done;
  logic            [15:0] m_latch;
  int unsigned            cfg_ops;

  // Error injection, capture and audit registers
  longint unsigned        m_fatal_cnt;
  bit                     m_armed;
  logic            [ 2:0] m_inj_mem;
  bit                     m_inj_double;
  logic            [ 6:0] m_inj_bit;
  logic            [ 6:0] m_inj_bit2;
  logic            [31:0] m_corr_capt;
  logic            [31:0] m_fatal_capt;
  bit                     m_idle;
  logic            [31:0] m_aud_status;
  logic            [31:0] m_aud_cell;
  int unsigned            m_aud_frees;
  int unsigned            m_aud_allocs;
  logic            [31:0] m_snap_free;
  logic            [31:0] m_snap_owned;
  logic            [31:0] m_snap_charged;

  // Flow table copies: each keeps its own fields
  bit                     resp_valid    [    FLOWS];
  logic            [ 2:0] resp_admit_cls[    FLOWS];
  bit                     resp_flushing [    FLOWS];
  logic            [ 2:0] resp_rank_cls [    FLOWS];
  logic            [ 4:0] resp_rank_tier[    FLOWS];
  logic            [23:0] resp_pace     [    FLOWS];

  task automatic model_reset();
    m_irq_en     = '0;
    m_irq_status = '0;
    m_flow_count = 15'(FLOWS);
    m_mtu        = 14'd9216;
    m_shared     = 14'(CELLS);
    m_port_rate  = '0;
    m_port_burst = '0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      for (int w = 0; w < 10; w++) begin
        m_class[c][w] = (w == 3) ? 32'h3FFF : 32'h0;
      end
      for (int t = 0; t < MAX_TIERS; t++) begin
        m_weight[c][t] = 16'd1;
      end
      for (int k = 0; k < 7; k++) begin
        m_cc[c][k] = 0;
      end
    end
    for (int s = 0; s < NUM_SRC; s++) begin
      for (int k = 0; k < 4; k++) begin
        m_sc[s][k] = 0;
      end
    end
    for (int f = 0; f < FLOWS; f++) begin
      m_flow_valid[f] = 1'b0;
      m_flow_cls[f]   = '0;
      m_flow_tier[f]  = '0;
      m_flow_pace[f]  = '0;
      m_fb[f]         = 0;
    end
    for (int e = 0; e < NUM_ERR; e++) begin
      m_err[e] = 0;
    end
    m_pace_hold  = '0;
    m_ecc        = 0;
    m_fatal      = 1'b0;
    m_init       = 1'b0;
    m_flush_busy = 1'b0;
    m_flush_done = 1'b0;
    m_latch      = '0;
    m_fatal_cnt  = 0;
    m_armed      = 1'b0;
    m_inj_mem    = '0;
    m_inj_double = 1'b0;
    m_inj_bit    = '0;
    m_inj_bit2   = '0;
    m_corr_capt  = '0;
    m_fatal_capt = '0;
    m_idle       = 1'b0;
    m_aud_status = '0;
    m_aud_cell   = '0;
    m_aud_frees  = 0;
    m_aud_allocs = 0;
    m_snap_free  = '0;
    m_snap_owned = '0;
    m_snap_charged = '0;
  endtask

  // Code width of each memory at this size, from the data widths of the unit
  // datasheets
  function automatic int unsigned code_bits(input int unsigned data_w);
    int unsigned par;
    par = 1;
    while ((1 << par) < data_w + par + 1) par++;
    return data_w + par + 1;
  endfunction

  function automatic int unsigned code_width(input int unsigned mem);
    int unsigned cell_aw;
    int unsigned flow_aw;
    cell_aw = $clog2(CELLS);
    flow_aw = $clog2(FLOWS);
    case (mem)
      0, 1: return code_bits(13);
      2: return code_bits(2 * cell_aw + 2);
      3: return code_bits(cell_aw);
      4: return code_bits(63);
      5: return code_bits(flow_aw);
      6: return code_bits(2 * flow_aw + 1);
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned charged_sum();
    int unsigned sum;
    sum = 0;
    for (int c = 0; c < NUM_CLASS; c++) sum += occ.class_cells[c];
    return sum;
  endfunction

  // A class configuration is accepted when its program is at most 4, it keeps
  // the priority and program of a busy class, and no class in use (enabled,
  // busy or charged with cells) shares its priority with the written class in
  // use with another program or with a tag program.
  function automatic bit class_cfg_ok(input int cls, input logic [31:0] wd);
    logic [31:0] cfgs   [NUM_CLASS];
    bit          in_use [NUM_CLASS];
    for (int c = 0; c < NUM_CLASS; c++) begin
      cfgs[c] = m_class[c][0];
    end
    cfgs[cls] = wd & CLASS_MASK[0];
    for (int c = 0; c < NUM_CLASS; c++) begin
      in_use[c] = cfgs[c][0] || class_busy[c] || occ.class_cells[c] != 0;
    end
    if (wd[7:5] > 3'd4) begin
      return 1'b0;
    end
    if (class_busy[cls] && (wd[7:1] & 7'h77) != (m_class[cls][0][7:1] & 7'h77)) begin
      return 1'b0;
    end
    for (int b = 0; b < NUM_CLASS; b++) begin
      if (b != cls && in_use[cls] && in_use[b] && cfgs[cls][3:1] == cfgs[b][3:1]) begin
        if (cfgs[cls][7:5] != cfgs[b][7:5]) begin
          return 1'b0;
        end
        if (cfgs[cls][7:5] <= 3'd1) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // After a write of word w (class word for a class block, or global MTU or
  // SHARED_CELLS), every enabled lossless class must still hold a packet of
  // MTU size in its reserve, its headroom or the shared pool.
  function automatic bit lossless_fit_ok(input bit global, input int cls, input int w,
                                         input logic [31:0] wd);
    logic [31:0] cfgs  [NUM_CLASS][3];
    int unsigned mtu_bytes;
    int unsigned shared;
    int unsigned need;
    for (int c = 0; c < NUM_CLASS; c++) begin
      for (int k = 0; k < 3; k++) begin
        cfgs[c][k] = m_class[c][k];
      end
    end
    mtu_bytes = m_mtu;
    shared    = m_shared;
    if (global && w == 5) begin
      mtu_bytes = wd[13:0];
    end else if (global && w == 6) begin
      shared = (wd[13:0] > CELLS) ? CELLS : wd[13:0];
    end else if (!global && w < 3) begin
      cfgs[cls][w] = wd & CLASS_MASK[w];
    end
    need = (mtu_bytes + 255) / 256;
    for (int c = 0; c < NUM_CLASS; c++) begin
      if (cfgs[c][0][0] && cfgs[c][0][4] && cfgs[c][1] < need && cfgs[c][2] < need
          && shared < need) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Expected outcome of one access and its effect on the model. chk is clear
  // for values the caller checks another way (TIME).
  function automatic void model_access(input bit wr, input logic [19:0] a, input logic [31:0] wd,
                                       input logic [3:0] strb, output bit err, output bit chk,
                                       output logic [31:0] rd);
    int unsigned word;
    int unsigned idx;
    err = 1'b0;
    chk = 1'b1;
    rd  = '0;
    if (a[1:0] != 0 || (wr && strb != 4'hF)) begin
      err = 1'b1;
      return;
    end
    if (a < 20'h00100) begin
      word = a[7:2];
      case (word)
        0: begin
          err = wr;
          rd  = ID_VALUE;
        end
        1: begin
          err   = wr;
          rd[0] = m_init;
          rd[1] = m_fatal;
          rd[2] = m_flush_busy;
          rd[3] = m_flush_done;
        end
        2: begin
          rd = 32'(m_irq_status);
          if (wr) begin
            m_irq_status = m_irq_status & ~wd[4:0];
          end
        end
        3: begin
          rd = 32'(m_irq_en);
          if (wr) begin
            m_irq_en = wd[4:0];
          end
        end
        4: begin
          rd = 32'(m_flow_count);
          if (wr) begin
            m_flow_count = (32'(wd[14:0]) > FLOWS) ? 15'(FLOWS) : wd[14:0];
          end
        end
        5: begin
          rd = 32'(m_mtu);
          if (wr && !lossless_fit_ok(1'b1, 0, 5, wd)) begin
            err = 1'b1;
          end else if (wr) begin
            m_mtu = wd[13:0];
          end
        end
        6: begin
          rd = 32'(m_shared);
          if (wr && !lossless_fit_ok(1'b1, 0, 6, wd)) begin
            err = 1'b1;
          end else if (wr) begin
            m_shared = (32'(wd[13:0]) > CELLS) ? 14'(CELLS) : wd[13:0];
          end
        end
        7: begin
          rd = 32'(m_port_rate);
          if (wr) begin
            m_port_rate = wd[19:0];
          end
        end
        8: begin
          rd = 32'(m_port_burst);
          if (wr) begin
            m_port_burst = wd[19:0];
          end
        end
        9: begin
          rd = '0;
          if (wr) begin
            if (32'(wd[13:0]) >= FLOWS || m_flush_busy) begin
              err = 1'b1;
            end else begin
              m_flush_busy = 1'b1;
              m_flush_done = 1'b0;
            end
          end
        end
        10: begin
          err = wr;
          rd  = (m_ecc > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(m_ecc);
        end
        11: begin
          err = wr;
          rd  = 32'(free_count);
        end
        12: begin
          err = wr;
          rd  = 32'(occ.shared_cells);
        end
        13: begin
          err = wr;
          chk = 1'b0;
        end
        32: begin
          err = wr;
          rd  = (m_fatal_cnt > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(m_fatal_cnt);
        end
        33: begin
          rd = {m_armed, 8'h0, m_inj_bit2, 1'b0, m_inj_bit, m_inj_double, 4'h0, m_inj_mem};
          if (wr) begin
            int unsigned width;
            width = code_width(wd[2:0]);
            if (wd[31] && (m_armed || wd[14:8] >= width ||
                           (wd[7] && (wd[22:16] >= width || wd[22:16] == wd[14:8])))) begin
              err = 1'b1;
            end else begin
              m_armed      = wd[31];
              m_inj_mem    = wd[2:0];
              m_inj_double = wd[7];
              m_inj_bit    = wd[14:8];
              m_inj_bit2   = wd[22:16];
            end
          end
        end
        34: begin
          rd = m_corr_capt;
          if (wr && wd[31]) m_corr_capt[31] = 1'b0;
        end
        35: begin
          rd = m_fatal_capt;
          if (wr && wd[31]) m_fatal_capt[31] = 1'b0;
        end
        40: begin
          rd = 32'(m_idle) << 1;
          if (wr) begin
            m_idle = wd[1];
            if (wd[0]) begin
              m_snap_free    = 32'(audit.list_cells);
              m_snap_owned   = 32'(audit.owned_cells);
              m_snap_charged = charged_sum();
              m_aud_status[8] = 1'b1;
              m_irq_status[4] = 1'b1;
              if (m_snap_free + m_snap_owned != CELLS || (m_idle && m_snap_owned != m_snap_charged))
              begin
                m_aud_status[2] = 1'b1;
                m_irq_status[3] = 1'b1;
              end
            end
          end
        end
        41: begin
          rd = m_aud_status;
          if (wr) m_aud_status = m_aud_status & ~(wd & 32'h0000_0107);
        end
        42: begin
          rd = m_aud_cell;
          if (wr && wd[31]) m_aud_cell[31] = 1'b0;
        end
        43: begin
          err = wr;
          rd  = {16'(m_aud_allocs), 16'(m_aud_frees)};
        end
        44: begin
          err = wr;
          rd  = m_snap_free;
        end
        45: begin
          err = wr;
          rd  = m_snap_owned;
        end
        46: begin
          err = wr;
          rd  = m_snap_charged;
        end
        default: begin
          if (word >= 17 && word <= 25) begin
            err = wr;
            rd  = m_err[word-16];
          end else begin
            err = 1'b1;
          end
        end
      endcase
    end else if (a >= A_CLASS && a < A_CLASS + 20'h200) begin
      idx  = a[8:6];
      word = a[5:2];
      if (word >= 12) begin
        err = 1'b1;
      end else if (word >= 10) begin
        err = wr;
        rd  = (word == 10) ? 32'(occ.class_cells[idx]) : 32'(occ.hdrm_cells[idx]);
      end else begin
        rd = m_class[idx][word];
        if (word == 0) begin
          rd[16] = class_busy[idx];
        end
        if (wr) begin
          if (word == 0 && !class_cfg_ok(idx, wd)) begin
            err = 1'b1;
          end else if (word == 5 && wd[31]) begin
            err = 1'b1;
          end else if (!lossless_fit_ok(1'b0, idx, word, wd)) begin
            err = 1'b1;
          end else begin
            m_class[idx][word] = wd & CLASS_MASK[word];
          end
        end
      end
    end else if (a >= A_CLASS_CNT && a < A_CLASS_CNT + 20'h200) begin
      idx  = a[8:6];
      word = a[5:2];
      if (wr || word >= 14) begin
        err = 1'b1;
      end else if (word[0]) begin
        rd = 32'(m_latch);
      end else begin
        rd      = m_cc[idx][word/2][31:0];
        m_latch = m_cc[idx][word/2][47:32];
      end
    end else if (a >= A_SRC_CNT && a < A_SRC_CNT + 20'h100) begin
      idx  = a[7:6];
      word = a[5:2];
      if (wr || word >= 8) begin
        err = 1'b1;
      end else if (word[0]) begin
        rd = 32'(m_latch);
      end else begin
        rd      = m_sc[idx][word/2][31:0];
        m_latch = m_sc[idx][word/2][47:32];
      end
    end else if (a >= A_TIER && a < A_TIER + 20'h400) begin
      idx  = a[9:7];
      word = a[6:2];
      if (word >= TIERS) begin
        err = 1'b1;
      end else begin
        rd = 32'(m_weight[idx][word]);
        if (wr && wd[15:13] != '0) begin
          err = 1'b1;
        end else if (wr) begin
          m_weight[idx][word] = wd[15:0];
        end
      end
    end else if (a >= A_FLOW && a < A_FLOW + 20'h20000) begin
      idx = a[16:3];
      if (idx >= FLOWS) begin
        err = 1'b1;
      end else if (a[2]) begin
        rd = 32'(m_flow_pace[idx]);
        if (wr) begin
          m_pace_hold = wd[23:0];
        end
      end else begin
        rd[0]   = m_flow_valid[idx];
        rd[3:1] = m_flow_cls[idx];
        rd[8:4] = m_flow_tier[idx];
        rd[9]   = resp_flushing[idx];
        if (wr) begin
          if (32'(wd[8:4]) >= TIERS) begin
            err = 1'b1;
          end else begin
            m_flow_valid[idx] = wd[0];
            m_flow_cls[idx]   = wd[3:1];
            m_flow_tier[idx]  = wd[8:4];
            m_flow_pace[idx]  = m_pace_hold;
          end
        end
      end
    end else if (a >= A_FLOW_CNT && a < A_FLOW_CNT + 20'h20000) begin
      idx = a[16:3];
      if (wr || idx >= FLOWS) begin
        err = 1'b1;
      end else if (a[2]) begin
        rd = 32'(m_latch);
      end else begin
        rd      = m_fb[idx][31:0];
        m_latch = m_fb[idx][47:32];
      end
    end else begin
      err = 1'b1;
    end
    if (err || wr) begin
      rd = '0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  int unsigned cycle;
  int unsigned reset_cycle;
  bit          apb_aborted;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Runs from a falling edge. Returns with the bus idle after the transfer,
  // or at once with apb_aborted set if reset is asserted during it.
  task automatic apb(input bit wr, input logic [19:0] a, input logic [31:0] wd,
                     input logic [3:0] strb, output logic [31:0] rd, output bit err,
                     output int unsigned waits);
    apb_aborted = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = wr;
    paddr   = a;
    pwdata  = wr ? wd : 32'($urandom);
    pstrb   = wr ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #1;
    while (!pready) begin
      if (!rst_n) begin
        apb_aborted = 1'b1;
        break;
      end
      waits++;
      @(negedge clk);
      #1;
    end
    rd  = prdata;
    err = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    if (!apb_aborted && waits == 0) begin
      fail($sformatf("access to %05h without a wait state", a));
    end
  endtask

  // Access checked against the model
  task automatic access (input bit wr, input logic [19:0] a, input logic [31:0] wd,
                         input logic [3:0] strb = 4'hF);
    bit                 exp_err;
    bit                 chk;
    logic        [31:0] exp_rd;
    logic        [31:0] rd;
    bit                 err;
    int unsigned        waits;
    model_access(wr, a, wd, strb, exp_err, chk, exp_rd);
    apb(wr, a, wd, strb, rd, err, waits);
    checks++;
    if (err !== exp_err) begin
      fail($sformatf(
           "%s %05h data %08h strb %h: PSLVERR %0d expected %0d",
           wr ? "write" : "read",
           a,
           wd,
           strb,
           err,
           exp_err
           ));
    end
    if (!wr && chk) begin
      check32($sformatf("read %05h", a), rd, exp_rd);
    end
  endtask

  task automatic write(input logic [19:0] a, input logic [31:0] wd);
    access (1'b1, a, wd);
  endtask

  task automatic read(input logic [19:0] a);
    access (1'b0, a, '0);
  endtask

  task automatic idle(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Flow table copies
  // ---------------------------------------------------------------------------
  // Each copy acks after its own random delay.
  bit                 op_pending;
  cfg_req_t           op_req;
  int                 ack_wait     [NUM_CFG];
  bit                 acked        [NUM_CFG];

  // Flush sequence seen on the bus: 0 idle, 1 flag set, 2 handed to the flow
  // queue, 3 done given
  int                 fl_phase;
  logic        [13:0] fl_flow;
  int                 fl_done_wait;
  bit                 fl_release;
  int unsigned        flushes_done;

  function automatic flow_cfg_t copy_rdata(input int u, input int f);
    flow_cfg_t d;
    d = '0;
    case (u)
      CFG_ADMIT: begin
        d.valid    = resp_valid[f];
        d.cls      = resp_admit_cls[f];
        d.flushing = resp_flushing[f];
      end
      CFG_RANK: begin
        d.cls  = resp_rank_cls[f];
        d.tier = resp_rank_tier[f];
      end
      default: begin
        d.pace_interval = resp_pace[f];
      end
    endcase
    return d;
  endfunction

  task automatic copy_apply(input int u, input cfg_req_t r);
    int f;
    f = int'(r.flow);
    case (r.op)
      CFG_WRITE: begin
        if (r.data.flushing) begin
          fail("CFG_WRITE with flushing set");
        end
        case (u)
          CFG_ADMIT: begin
            resp_valid[f]     = r.data.valid;
            resp_admit_cls[f] = r.data.cls;
          end
          CFG_RANK: begin
            resp_rank_cls[f]  = r.data.cls;
            resp_rank_tier[f] = r.data.tier;
          end
          default: begin
            resp_pace[f] = r.data.pace_interval;
          end
        endcase
      end
      CFG_FLUSH_SET: begin
        if (u == CFG_ADMIT) begin
          resp_flushing[f] = 1'b1;
        end
      end
      CFG_FLUSH_CLR: begin
        if (u == CFG_ADMIT) begin
          resp_flushing[f] = 1'b0;
        end
      end
      default: begin
      end
    endcase
  endtask

  always @(negedge clk) begin
    cfg_ack = '0;
    for (int u = 0; u < NUM_CFG; u++) begin
      cfg_rdata[u] = flow_cfg_t'($bits(flow_cfg_t)'({$urandom, $urandom}));
    end
    flush_ready = 1'b0;
    flush_done  = 1'b0;
    if (!rst_n) begin
      op_pending = 1'b0;
      fl_phase   = 0;
      for (int f = 0; f < FLOWS; f++) begin
        resp_valid[f]     = 1'b0;
        resp_admit_cls[f] = '0;
        resp_flushing[f]  = 1'b0;
        resp_rank_cls[f]  = '0;
        resp_rank_tier[f] = '0;
        resp_pace[f]      = '0;
      end
    end else begin
      // Configuration bus
      if (cfg_valid) begin
        if (op_pending) begin
          fail("configuration operation started before the last one was acked");
        end
        if (!init_done) begin
          fail("configuration operation before init done");
        end
        if (32'(cfg.flow) >= FLOWS) begin
          fail("configuration operation on a flow out of range");
        end
        op_pending = 1'b1;
        op_req     = cfg;
        cfg_ops++;
        for (int u = 0; u < NUM_CFG; u++) begin
          ack_wait[u] = rnd(6);
          acked[u]    = 1'b0;
        end
        if (cfg.op == CFG_FLUSH_SET) begin
          if (fl_phase != 0 || !m_flush_busy) begin
            fail("CFG_FLUSH_SET outside a flush");
          end
          fl_flow = cfg.flow;
        end
        if (cfg.op == CFG_FLUSH_CLR && (fl_phase != 3 || cfg.flow != fl_flow)) begin
          fail("CFG_FLUSH_CLR before the flow queue finished");
        end
      end else if (op_pending && cfg != op_req) begin
        fail("configuration request changed while pending");
      end
      if (op_pending) begin
        for (int u = 0; u < NUM_CFG; u++) begin
          if (!acked[u]) begin
            if (ack_wait[u] == 0) begin
              copy_apply(u, op_req);
              cfg_ack[u]   = 1'b1;
              cfg_rdata[u] = (op_req.op == CFG_READ) ? copy_rdata(u, int'(op_req.flow)) : '0;
              acked[u]     = 1'b1;
            end else begin
              ack_wait[u]--;
            end
          end
        end
        if (acked[0] && acked[1] && acked[2]) begin
          op_pending = 1'b0;
          if (op_req.op == CFG_FLUSH_SET) begin
            fl_phase = 1;
          end else if (op_req.op == CFG_FLUSH_CLR) begin
            fl_phase = 0;
            flushes_done++;
          end
        end
      end

      // Flow queue flush port
      if (flush_valid) begin
        if (fl_phase != 1) begin
          fail("flush request before the flushing flag was set");
        end
        if (flush.flow != fl_flow) begin
          fail("flush request for another flow");
        end
        if (rnd(3) == 0) begin
          flush_ready  = 1'b1;
          fl_phase     = 2;
          fl_done_wait = 1 + rnd(20);
        end
      end else if (fl_phase == 2 && fl_release) begin
        if (fl_done_wait == 0) begin
          flush_done = 1'b1;
          fl_phase   = 3;
        end else begin
          fl_done_wait--;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics and error sources
  // ---------------------------------------------------------------------------
  int unsigned stat_mode;
  int unsigned big_flow;
  bit          fatal_req;
  bit          fatal_with_corr;
  int unsigned corr_pulses;
  bit          corr_capt_clear;
  bit          fatal_before;

  // Corrected reports of one cycle, with a capture from one memory. The
  // model takes them only while the fatal state is not yet entered.
  function automatic void corr_event(input bit in_fatal);
    int unsigned mem;
    ecc_corr                = 4'(1 + rnd(15));
    mem                     = rnd(NUM_MEM);
    ecc_capt[mem].corr      = 1'b1;
    ecc_capt[mem].addr      = 14'($urandom);
    ecc_capt[mem].syndrome  = 7'($urandom);
    corr_capt_clear         = 1'b1;
    if (!in_fatal) begin
      m_ecc += $countones(ecc_corr);
      m_irq_status[0] = 1'b1;
      if (!m_corr_capt[31]) begin
        m_corr_capt = {1'b1, 4'h0, 3'(mem), 1'b0, ecc_capt[mem].syndrome, 2'b00, ecc_capt[mem].addr};
      end
    end
  endfunction

  always @(negedge clk) begin
    in_valid  = 1'b0;
    in_stat   = in_stat_t'($bits(in_stat_t)'($urandom));
    out_valid = 1'b0;
    out_stat  = out_stat_t'($urandom);
    xoff_ev   = '0;
    ecc_corr  = '0;
    ecc_fatal = '0;
    if (corr_capt_clear) begin
      ecc_capt        = '0;
      corr_capt_clear = 1'b0;
    end
    // Fatal state as the DUT sees it in the cycle that starts here
    fatal_before = m_fatal;
    if (rst_n && fatal_req) begin
      ecc_fatal = 4'(1 << rnd(NUM_ECC));
      m_fatal = 1'b1;
      m_fatal_cnt++;
      m_irq_status[1] = 1'b1;
      fatal_req = 1'b0;
      if (fatal_with_corr) begin
        corr_event(fatal_before);
      end
    end else if (rst_n && corr_pulses > 0) begin
      corr_event(fatal_before);
      corr_pulses--;
    end
    if (rst_n && stat_mode == 1) begin
      // Random events
      if (rnd(4) != 0) begin
        int c;
        int s;
        int unsigned len;
        in_valid        = 1'b1;
        in_stat.outcome = in_outcome_e'(rnd(3));
        in_stat.cls     = 3'(rnd(NUM_CLASS));
        in_stat.src     = 2'(rnd(NUM_SRC));
        in_stat.len     = 14'(1 + rnd(MAX_LEN));
        in_stat.ce      = 1'(rnd(2));
        in_stat.err     = (in_stat.outcome == IN_DROP_ERROR) ? err_e'(1 + rnd(9)) : ERR_NONE;
        c               = int'(in_stat.cls);
        s               = int'(in_stat.src);
        len             = in_stat.len;
        case (in_stat.outcome)
          IN_ENQUEUED: begin
            m_cc[c][CC_PKTS_IN]++;
            m_cc[c][CC_BYTES_IN] += len;
            m_sc[s][SC_PKTS_IN]++;
            m_sc[s][SC_BYTES_IN] += len;
            if (in_stat.ce) begin
              m_cc[c][CC_CE]++;
            end
          end
          IN_DROP_CONG: begin
            m_cc[c][CC_DROPS]++;
            m_sc[s][SC_DROPS]++;
          end
          default: begin
            m_sc[s][SC_ERR_DROPS]++;
            m_err[int'(in_stat.err)]++;
          end
        endcase
      end
      if (rnd(10) != 0) begin
        int unsigned pick;
        out_valid = 1'b1;
        pick = rnd(4);
        out_stat.flow    = (pick == 0) ? 14'(7) : (pick == 1) ? 14'(8) :
                           (pick == 2) ? 14'(FLOWS - 1) : 14'(rnd(FLOWS));
        out_stat.cls = 3'(rnd(NUM_CLASS));
        out_stat.len = 14'(1 + rnd(MAX_LEN));
        out_stat.aborted = (rnd(8) == 0);
        if (!out_stat.aborted) begin
          m_cc[out_stat.cls][CC_PKTS_OUT]++;
          m_cc[out_stat.cls][CC_BYTES_OUT] += out_stat.len;
          m_fb[out_stat.flow] += out_stat.len;
        end
      end
      if (rnd(3) == 0) begin
        xoff_ev = $urandom;
        for (int s = 0; s < NUM_SRC; s++) begin
          for (int c = 0; c < NUM_CLASS; c++) begin
            m_cc[c][CC_XOFF] += xoff_ev[s][c];
          end
        end
      end
      if (rnd(5) == 0) begin
        ecc_corr = 4'($urandom);
        if (!fatal_before) begin
          m_ecc += $countones(ecc_corr);
          if (ecc_corr != 0) begin
            m_irq_status[0] = 1'b1;
          end
        end
      end
    end else if (rst_n && stat_mode == 2) begin
      // Largest packets, one per cycle, to one class and one flow
      in_valid        = 1'b1;
      in_stat.outcome = IN_ENQUEUED;
      in_stat.err     = ERR_NONE;
      in_stat.cls     = 3'd0;
      in_stat.src     = 2'd1;
      in_stat.len     = 14'(MAX_LEN);
      in_stat.ce      = 1'b0;
      m_cc[0][CC_PKTS_IN]++;
      m_cc[0][CC_BYTES_IN] += MAX_LEN;
      m_sc[1][SC_PKTS_IN]++;
      m_sc[1][SC_BYTES_IN] += MAX_LEN;
      out_valid        = 1'b1;
      out_stat.flow    = 14'(big_flow);
      out_stat.cls     = 3'd2;
      out_stat.len     = 14'(MAX_LEN);
      out_stat.aborted = 1'b0;
      m_cc[2][CC_PKTS_OUT]++;
      m_cc[2][CC_BYTES_OUT] += MAX_LEN;
      m_fb[big_flow] += MAX_LEN;
    end
  end

  task automatic quiesce();
    stat_mode = 0;
    idle(8);
  endtask

  // ---------------------------------------------------------------------------
  // Continuous checks
  // ---------------------------------------------------------------------------
  int unsigned                since_reset;
  int unsigned                init_all_since;
  int unsigned                now_exp;
  logic        [NUM_INIT-1:0] unit_init_q;
  logic                       rst_seen = 1'b0;

  always @(posedge clk) begin
    rst_seen <= rst_n;
  end

  // Weight table writes, counted at the edge that loads them
  int unsigned weight_strobes;

  always @(posedge clk) begin
    if (rst_n && weight_wr_valid) begin
      weight_strobes++;
    end
  end

  // Sampled after the inputs of the falling edge have settled
  always @(negedge clk) begin
    #2;
    if (!rst_n) begin
      if (pready) begin
        fail("PREADY high in reset");
      end
      if (irq) begin
        fail("interrupt high in reset");
      end
    end
    if (!rst_seen) begin
      since_reset    = 0;
      init_all_since = 0;
      now_exp        = 0;
    end else begin
      // Time base counts cycles from the end of reset
      now_exp++;
    end
    if (rst_n && now !== now_exp) begin
      fail($sformatf("time base %0d expected %0d", now, now_exp));
    end
    if (rst_seen) begin
      // Init done: never before every unit and the counter clear, and soon after
      if (init_done && (unit_init_q != '1 || since_reset < FLOWS)) begin
        fail("init done early");
      end
      if (!init_done && init_all_since > 4 && since_reset > FLOWS + 4) begin
        fail("init done late");
      end
      init_all_since = (unit_init == '1) ? init_all_since + 1 : 0;
      since_reset++;
    end
    unit_init_q = unit_init;

    // Configuration outputs follow the model outside accesses
    if (rst_n && !psel) begin
      check_outputs();
    end
  end

  function automatic void check_outputs();
    for (int c = 0; c < NUM_CLASS; c++) begin
      class_cfg_t e;
      e.enable      = m_class[c][0][0];
      e.prio        = m_class[c][0][3:1];
      e.lossless    = m_class[c][0][4];
      e.prog        = rank_prog_e'(m_class[c][0][7:5]);
      e.alpha_shift = m_class[c][0][11:8];
      e.min_cells   = m_class[c][1][13:0];
      e.hdrm_cells  = m_class[c][2][13:0];
      e.ecn_cells   = m_class[c][3][13:0];
      e.xon_offset  = m_class[c][4][13:0];
      e.const_value = m_class[c][5];
      e.min_rate    = m_class[c][6][19:0];
      e.min_burst   = m_class[c][7][19:0];
      e.max_rate    = m_class[c][8][19:0];
      e.max_burst   = m_class[c][9][19:0];
      if (class_cfg[c] !== e) begin
        fail($sformatf("class %0d configuration output", c));
      end
      for (int t = 0; t < MAX_TIERS; t++) begin
        logic [15:0] w;
        w = (t < TIERS) ? m_weight[c][t] : 16'd1;
        if (inv_weight[c*MAX_TIERS+t] !== w) begin
          fail($sformatf("inverse weight %0d/%0d output", c, t));
        end
      end
    end
    if (mtu !== m_mtu || flow_count !== m_flow_count || shared_cells !== m_shared ||
        port_cfg.max_rate !== m_port_rate || port_cfg.max_burst !== m_port_burst) begin
      fail("global configuration outputs");
    end
    // The injection reaches the units only after init
    if (ecc_inject.armed !== (m_armed && init_done)) begin
      fail($sformatf("injection armed %0b, model %0b", ecc_inject.armed, m_armed && init_done));
    end
    if (ecc_inject.armed) begin
      logic [ECC_CODE_MAX_W-1:0] flip;
      flip = ECC_CODE_MAX_W'(1) << m_inj_bit;
      if (m_inj_double) flip |= ECC_CODE_MAX_W'(1) << m_inj_bit2;
      if (ecc_inject.mem !== ecc_mem_e'(m_inj_mem) || ecc_inject.flip !== flip) begin
        fail("injection memory or flips");
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One-cycle resets
  // ---------------------------------------------------------------------------
  // Small copies start from random power-up state and see a single reset
  // edge, with the assertions on. They get no traffic, and one shared APB
  // master reads them in step once their flow counter sweep is done.
  localparam int unsigned RESET_UNITS = 8;
  localparam int unsigned RESET_FLOWS = 64;

  logic                                      quick_rst_n = 1'b0;
  logic                                      quick_psel = 1'b0;
  logic                                      quick_penable = 1'b0;
  logic [ APB_ADDR_W-1:0]                    quick_paddr = '0;
  logic [RESET_UNITS-1:0]                    quick_pready;
  logic [RESET_UNITS-1:0][APB_DATA_W-1:0]    quick_prdata;
  logic [RESET_UNITS-1:0]                    quick_pslverr;
  logic [RESET_UNITS-1:0]                    quick_irq;
  logic [RESET_UNITS-1:0]                    quick_init_done;
  logic [RESET_UNITS-1:0]                    quick_busy;
  logic [RESET_UNITS-1:0][    TIME_W-1:0]    quick_now;
  logic                                      quick_done = 1'b0;
  int unsigned                               quick_reads = 0;

  for (genvar unit = 0; unit < RESET_UNITS; unit++) begin : g_quick
    logic        fatal_out;
    logic        cfg_valid_out;
    logic        flush_valid_out;
    logic        weight_wr_out;
    ecc_inject_t inject_out;

    /* verilator lint_off PINCONNECTEMPTY */
    agt_csr #(
        .FLOWS(RESET_FLOWS),
        .CELLS(CELLS),
        .TIERS(TIERS)
    ) u_quick (
        .i_clk            (clk),
        .i_rst_n          (quick_rst_n),
        .i_apb_psel       (quick_psel),
        .i_apb_penable    (quick_penable),
        .i_apb_pwrite     (1'b0),
        .i_apb_paddr      (quick_paddr),
        .i_apb_pwdata     ('0),
        .i_apb_pstrb      ('0),
        .i_apb_pprot      ('0),
        .o_apb_pready     (quick_pready[unit]),
        .o_apb_prdata     (quick_prdata[unit]),
        .o_apb_pslverr    (quick_pslverr[unit]),
        .o_irq            (quick_irq[unit]),
        .o_now            (quick_now[unit]),
        .i_init_done      ('1),
        .o_init_done      (quick_init_done[unit]),
        .o_fatal          (fatal_out),
        .o_class_cfg      (),
        .i_class_busy     ('0),
        .o_weight_wr_valid(weight_wr_out),
        .o_weight_wr_list (),
        .o_weight_wr_value(),
        .o_weight_rd_list (),
        .i_weight_rd_value('0),
        .o_mtu            (),
        .o_flow_count     (),
        .o_shared_cells   (),
        .o_port_cfg       (),
        .o_cfg_valid      (cfg_valid_out),
        .o_cfg            (),
        .i_cfg_ack        ('0),
        .i_cfg_rdata      ('0),
        .o_flush_valid    (flush_valid_out),
        .o_flush          (),
        .i_flush_ready    (1'b0),
        .i_flush_done     (1'b0),
        .i_in_stat_valid  (1'b0),
        .i_in_stat        ('0),
        .i_out_stat_valid (1'b0),
        .i_out_stat       ('0),
        .i_xoff_ev        ('0),
        .i_occ            ('0),
        .i_free_count     ('0),
        .i_ecc_corr       ('0),
        .i_ecc_fatal      ('0),
        .i_ecc_capt       ('0),
        .i_injected       ('0),
        .o_ecc_inject     (inject_out),
        .i_audit          ('0)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign quick_busy[unit] = fatal_out || cfg_valid_out || flush_valid_out || weight_wr_out
                              || inject_out.armed;
  end

  // Read one word of every copy, all of which must answer in the same cycle
  task automatic quick_read(input logic [19:0] a, input logic [31:0] exp);
    int unsigned waits;
    quick_psel  = 1'b1;
    quick_paddr = a;
    @(negedge clk);
    quick_penable = 1'b1;
    waits         = 0;
    #1;
    while (quick_pready == '0 && waits < 20) begin
      waits++;
      @(negedge clk);
      #1;
    end
    for (int unit = 0; unit < RESET_UNITS; unit++) begin
      checks++;
      if (!quick_pready[unit] || quick_pslverr[unit] || quick_prdata[unit] !== exp) begin
        fail($sformatf(
             "one-cycle reset copy %0d: read %05h ready %0b error %0b data %08h expected %08h",
             unit, a, quick_pready[unit], quick_pslverr[unit], quick_prdata[unit], exp));
      end
    end
    @(negedge clk);
    quick_psel    = 1'b0;
    quick_penable = 1'b0;
    quick_reads++;
  endtask

  initial begin
    int unsigned cycles;
    // Power-up cycle, before the reset edge
    #1;
    if (quick_pready != '0 || quick_irq != '0) begin
      fail($sformatf("one-cycle reset: PREADY %b or interrupt %b in the reset cycle", quick_pready,
                     quick_irq));
    end
    @(negedge clk);
    quick_rst_n = 1'b1;

    // Quiet until the flow counter sweep is done, with the time base counting
    cycles = 0;
    while (quick_init_done != '1) begin
      #2;
      if (quick_busy != '0 || quick_irq != '0 || quick_pready != '0) begin
        fail($sformatf("one-cycle reset: activity %b, interrupt %b, PREADY %b", quick_busy,
                       quick_irq, quick_pready));
      end
      for (int unit = 0; unit < RESET_UNITS; unit++) begin
        if (quick_now[unit] !== TIME_W'(cycles)) begin
          fail($sformatf("one-cycle reset copy %0d: time base %0d expected %0d", unit,
                         quick_now[unit], cycles));
        end
      end
      if (quick_init_done != '0 && cycles < RESET_FLOWS) begin
        fail("one-cycle reset: init done before the flow counter sweep");
      end
      if (cycles > RESET_FLOWS + 4) begin
        fail($sformatf("one-cycle reset: init done %b late", quick_init_done));
      end
      @(negedge clk);
      cycles++;
    end

    // Reset values, and flow counters cleared over their random contents
    quick_read(A_ID, ID_VALUE);
    quick_read(A_STATUS, 32'h1);
    quick_read(A_IRQ_STATUS, '0);
    quick_read(A_IRQ_ENABLE, '0);
    quick_read(A_FLOW_COUNT, 32'(RESET_FLOWS));
    quick_read(A_MTU, 32'd9216);
    quick_read(A_SHARED_CELLS, 32'(CELLS));
    quick_read(A_ECC_CORR, '0);
    quick_read(A_ECC_FATAL, '0);
    quick_read(A_ECC_INJECT, '0);
    quick_read(A_CORR_CAPT, '0);
    quick_read(A_FATAL_CAPT, '0);
    quick_read(A_AUDIT_STATUS, '0);
    quick_read(A_AUDIT_CELL, '0);
    for (int c = 0; c < NUM_CLASS; c++) begin
      quick_read(class_addr(c, 0), '0);
      quick_read(class_addr(c, 3), 32'h3FFF);
      quick_read(A_CLASS_CNT + 20'(c * 'h40), '0);
    end
    for (int f = 0; f < RESET_FLOWS; f += 9) begin
      quick_read(A_FLOW_CNT + 20'(f * 8), '0);
      quick_read(A_FLOW_CNT + 20'(f * 8 + 4), '0);
    end
    quick_read(A_FLOW_CNT + 20'((RESET_FLOWS - 1) * 8), '0);
    $display("tb_csr: %0d copies after a one-cycle reset, %0d reads each", RESET_UNITS,
             quick_reads);
    quick_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Reset, held for a few cycles, ending on a falling edge
  task automatic do_reset();
    rst_n      = 1'b0;
    unit_init  = '0;
    stat_mode  = 0;
    fatal_req  = 1'b0;
    fatal_with_corr = 1'b0;
    corr_pulses = 0;
    fl_release = 1'b1;
    psel       = 1'b0;
    penable    = 1'b0;
    model_reset();
    idle(2 + rnd(6));
    rst_n       = 1'b1;
    reset_cycle = cycle;
  endtask

  // Units finish their own sweeps at random times
  task automatic release_init();
    fork
      begin
        int unsigned order[NUM_INIT];
        for (int u = 0; u < NUM_INIT; u++) begin
          order[u] = rnd(2500);
        end
        for (int t = 0; t <= 2500; t++) begin
          for (int u = 0; u < NUM_INIT; u++) begin
            if (order[u] == t) begin
              unit_init[u] = 1'b1;
            end
          end
          @(negedge clk);
        end
      end
    join_none
  endtask

  function automatic logic [19:0] class_addr(input int c, input int w);
    return A_CLASS + 20'(c * 'h40 + w * 4);
  endfunction

  task automatic read_all_regs();
    for (int w = 0; w < 48; w++) begin
      read(20'(w * 4));
    end
    for (int c = 0; c < NUM_CLASS; c++) begin
      for (int w = 0; w < 16; w++) begin
        read(class_addr(c, w));
      end
      for (int t = 0; t < MAX_TIERS; t++) begin
        read(A_TIER + 20'((c * MAX_TIERS + t) * 4));
      end
    end
  endtask

  task automatic read_all_counters();
    for (int c = 0; c < NUM_CLASS; c++) begin
      for (int w = 0; w < 16; w++) begin
        read(A_CLASS_CNT + 20'(c * 'h40 + w * 4));
      end
    end
    for (int s = 0; s < NUM_SRC; s++) begin
      for (int w = 0; w < 16; w++) begin
        read(A_SRC_CNT + 20'(s * 'h40 + w * 4));
      end
    end
    for (int e = 1; e < NUM_ERR; e++) begin
      read(A_ERR_BASE + 20'(e * 4));
    end
    read(A_ECC_CORR);
  endtask

  task automatic read_flow_counter(input int f);
    read(A_FLOW_CNT + 20'(f * 8));
    read(A_FLOW_CNT + 20'(f * 8 + 4));
  endtask

  // Every writable register takes random data and reads back
  task automatic test_read_write();
    logic [19:0] addrs[$];
    addrs.push_back(A_IRQ_ENABLE);
    addrs.push_back(A_FLOW_COUNT);
    addrs.push_back(A_MTU);
    addrs.push_back(A_SHARED_CELLS);
    addrs.push_back(A_PORT_RATE);
    addrs.push_back(A_PORT_BURST);
    for (int c = 0; c < NUM_CLASS; c++) begin
      for (int w = 1; w < 10; w++) begin
        addrs.push_back(class_addr(c, w));
      end
      for (int t = 0; t < TIERS; t++) begin
        addrs.push_back(A_TIER + 20'((c * MAX_TIERS + t) * 4));
      end
    end
    addrs.shuffle();
    foreach (addrs[i]) begin
      logic [31:0] wd;
      wd = $urandom;
      // Half of the tier writes keep INV_WEIGHT below 8,192
      if (addrs[i] >= A_TIER && addrs[i] < A_TIER + 20'h400 && rnd(2) == 0) begin
        wd[15:13] = '0;
      end
      write(addrs[i], wd);
      read(addrs[i]);
    end
    // FLOW_COUNT limit
    write(A_FLOW_COUNT, 32'(FLOWS + 1 + rnd(1000)));
    read(A_FLOW_COUNT);
    write(A_FLOW_COUNT, 32'(rnd(FLOWS + 1)));
    read(A_FLOW_COUNT);
    // SHARED_CELLS limit
    write(A_SHARED_CELLS, 32'(CELLS));
    read(A_SHARED_CELLS);
    write(A_SHARED_CELLS, 32'(CELLS + 1));
    read(A_SHARED_CELLS);
    write(A_SHARED_CELLS, 32'h3FFF);
    read(A_SHARED_CELLS);
    write(A_SHARED_CELLS, 32'(CELLS + 1 + rnd(16383 - CELLS)));
    read(A_SHARED_CELLS);
    write(A_SHARED_CELLS, 32'(rnd(CELLS + 1)));
    read(A_SHARED_CELLS);
    write(A_IRQ_ENABLE, 32'h0);
    read_all_regs();
  endtask

  // Errors: unmapped, read-only, strobes and table ranges
  task automatic test_errors();
    logic [19:0] ro[$];
    ro = {
      A_ID,
      A_STATUS,
      A_ECC_CORR,
      A_ECC_FATAL,
      A_AUDIT_COUNT,
      A_AUDIT_FREE,
      A_AUDIT_OWNED,
      A_AUDIT_CHARGED,
      A_FREE_CELLS,
      A_SHARED_USED,
      A_TIME,
      A_ERR_BASE + 20'h4,
      A_ERR_BASE + 20'h24,
      class_addr(3, 10),
      class_addr(5, 11),
      A_CLASS_CNT + 20'h14,
      A_SRC_CNT + 20'hC4,
      A_FLOW_CNT + 20'h8,
      A_FLOW_CNT + 20'h1C
    };
    foreach (ro[i]) begin
      write(ro[i], $urandom);
    end
    // Holes in the map
    read(20'h00038);
    read(20'h0003C);
    read(20'h00040);
    read(20'h00068);
    read(20'h0007C);
    read(20'h00090);
    read(20'h0009C);
    read(20'h000BC);
    read(20'h000FC);
    read(class_addr(2, 12));
    read(class_addr(7, 15));
    read(A_CLASS_CNT + 20'h38);
    read(A_CLASS_CNT + 20'h1FC);
    read(A_SRC_CNT + 20'h20);
    read(A_SRC_CNT + 20'hFC);
    read(20'h00202);
    read(20'h01001);
    read(20'h60000);
    read(20'hC0000);
    read(20'hFFFFC);
    // Tables out of range
    for (int k = 0; k < 4; k++) begin
      int c;
      int t;
      c = rnd(NUM_CLASS);
      t = TIERS + rnd(MAX_TIERS - TIERS);
      read(A_TIER + 20'((c * MAX_TIERS + t) * 4));
      write(A_TIER + 20'((c * MAX_TIERS + t) * 4), $urandom);
    end
    read(A_FLOW + 20'(FLOWS * 8));
    write(A_FLOW + 20'((FLOWS + rnd(1000)) * 8), 32'h3);
    write(A_FLOW + 20'((FLOWS + rnd(1000)) * 8 + 4), 32'h5);
    read(A_FLOW_CNT + 20'(FLOWS * 8));
    read(A_FLOW_CNT + 20'((FLOWS + rnd(1000)) * 8 + 4));
    begin
      int unsigned ops;
      ops = cfg_ops;
      write(A_FLOW + 20'(rnd(FLOWS) * 8), 32'((TIERS + rnd(MAX_TIERS - TIERS)) << 4) | 32'h1);
      if (cfg_ops != ops) begin
        fail("refused FLOW_CFG write reached the flow table");
      end
    end
    write(A_FLUSH_CTRL, 32'(FLOWS + rnd(1000)));
    // Strobes
    for (int k = 0; k < 6; k++) begin
      logic [3:0] strb;
      strb = 4'(rnd(15));
      access (1'b1, A_MTU, $urandom, strb);
      access (1'b1, class_addr(rnd(NUM_CLASS), 5), $urandom, strb);
      access (1'b1, A_TIER + 20'(rnd(TIERS) * 4), $urandom, strb);
      access (1'b1, A_FLOW + 20'(rnd(FLOWS) * 8), 32'h1, strb);
      access (1'b1, A_FLOW + 20'(rnd(FLOWS) * 8 + 4), 32'h1, strb);
      access (1'b1, A_IRQ_STATUS, 32'h7, strb);
      access (1'b1, A_FLUSH_CTRL, 32'h1, strb);
    end
    // Random addresses
    for (int k = 0; k < 300; k++) begin
      logic [19:0] a;
      case (rnd(
          5
      ))
        0: a = 20'(rnd(32'h140));
        1: a = A_CLASS + 20'(rnd(32'h3000));
        2: a = A_TIER + 20'(rnd(32'h800));
        3: a = 20'($urandom);
        default: a = A_FLOW_CNT + 20'(rnd(FLOWS * 8 + 64));
      endcase
      if (rnd(2) == 0) begin
        a[1:0] = 2'b00;
      end
      // Writes stay away from FLOW_CTRL and the flow table, tested elsewhere
      if (rnd(3) == 0 && !(a >= A_FLOW && a < A_FLOW_CNT) && a != A_FLUSH_CTRL) begin
        access (1'b1, a, $urandom, (rnd(4) == 0) ? 4'(rnd(16)) : 4'hF);
      end else begin
        read(a);
      end
    end
    read_all_regs();
  endtask

  function automatic logic [31:0] class_word(input bit en, input int prio, input int prog);
    return 32'(en) | 32'(prio << 1) | 32'(rnd(2) << 4) | 32'(prog << 5) | 32'(rnd(16) << 8);
  endfunction

  // CLASS_CFG refusal rule. The directed cases state their own outcome, which
  // must also be the model's.
  task automatic class_case(input int c, input logic [31:0] wd, input bit ok);
    if (class_cfg_ok(c, wd) != ok) begin
      fail($sformatf("class rule model disagrees on class %0d data %08h", c, wd));
    end
    access (1'b1, class_addr(c, 0), wd);
  endtask

  task automatic test_class_rule();
    // Start from every class disabled
    for (int c = 0; c < NUM_CLASS; c++) begin
      class_case(c, class_word(0, 0, 0), 1'b1);
    end
    // Two tag classes on one priority
    class_case(1, class_word(1, 2, RANK_START_TAG), 1'b1);
    class_case(3, class_word(1, 2, RANK_START_TAG), 1'b0);
    class_case(3, class_word(1, 2, RANK_FINISH_TAG), 1'b0);
    // Different programs on one priority
    class_case(3, class_word(1, 2, RANK_ARRIVAL), 1'b0);
    class_case(3, class_word(1, 3, RANK_ARRIVAL), 1'b1);
    // Two or more ARRIVAL classes on one priority are accepted
    class_case(4, class_word(1, 5, RANK_ARRIVAL), 1'b1);
    class_case(5, class_word(1, 5, RANK_ARRIVAL), 1'b1);
    class_case(6, class_word(1, 5, RANK_ARRIVAL), 1'b1);
    class_case(7, class_word(1, 5, RANK_PACING), 1'b0);
    class_case(7, class_word(1, 5, RANK_START_TAG), 1'b0);
    // A disabled class may hold any program up to 4
    class_case(7, class_word(0, 5, RANK_START_TAG), 1'b1);
    // Programs above 4, enabled or not
    class_case(2, class_word(1, 6, 5), 1'b0);
    class_case(2, class_word(0, 6, 7), 1'b0);
    // A class does not conflict with its own old setting
    class_case(1, class_word(1, 2, RANK_FINISH_TAG), 1'b1);
    class_case(4, class_word(1, 5, RANK_CONSTANT), 1'b0);
    for (int c = 0; c < NUM_CLASS; c++) begin
      read(class_addr(c, 0));
    end
    // Random configurations on few priorities
    for (int k = 0; k < 300; k++) begin
      logic [31:0] wd;
      wd = class_word(rnd(3) != 0, rnd(3), rnd(6));
      if (rnd(20) == 0) begin
        wd[7:5] = 3'(5 + rnd(3));
      end
      access (1'b1, class_addr(rnd(NUM_CLASS), 0), wd);
      if (rnd(4) == 0) begin
        read(class_addr(rnd(NUM_CLASS), 0));
      end
    end
    for (int c = 0; c < NUM_CLASS; c++) begin
      read(class_addr(c, 0));
    end
  endtask

  // CONST_VALUE refuses a value with bit 31 set and keeps the old value. The
  // directed cases state their own outcome, which must also be the model's.
  task automatic const_case(input int c, input logic [31:0] wd, input bit ok);
    logic [31:0] old_value;
    bit          exp_err;
    bit          chk;
    logic [31:0] exp_rd;
    logic [31:0] rd;
    bit          err;
    int unsigned waits;
    old_value = m_class[c][5];
    model_access(1'b1, class_addr(c, 5), wd, 4'hF, exp_err, chk, exp_rd);
    if (exp_err == ok) begin
      fail($sformatf("CONST_VALUE model disagrees on class %0d data %08h", c, wd));
    end
    apb(1'b1, class_addr(c, 5), wd, 4'hF, rd, err, waits);
    checks++;
    if (err !== !ok) begin
      fail($sformatf("CONST_VALUE write %08h to class %0d: PSLVERR %0d expected %0d", wd, c, err,
                     !ok));
    end
    apb(1'b0, class_addr(c, 5), '0, 4'h0, rd, err, waits);
    checks++;
    if (err !== 1'b0) begin
      fail($sformatf("CONST_VALUE read of class %0d refused", c));
    end
    check32($sformatf("CONST_VALUE of class %0d after writing %08h", c, wd), rd,
            ok ? wd : old_value);
  endtask

  task automatic test_const_value();
    for (int c = 0; c < NUM_CLASS; c++) begin
      class_case(c, class_word(0, 0, 0), 1'b1);
    end
    for (int c = 0; c < NUM_CLASS; c++) begin
      const_case(c, 32'h7FFF_FFFF, 1'b1);
      const_case(c, 32'h8000_0000, 1'b0);
      const_case(c, 32'hC000_0000, 1'b0);
      const_case(c, 32'hFFFF_FFFF, 1'b0);
      const_case(c, 32'h0000_0000, 1'b1);
      const_case(c, 32'h8000_0000, 1'b0);
      const_case(c, 32'hFFFF_FFFF, 1'b0);
      const_case(c, 32'(c) << 28, 1'b1);
    end
    // An enabled busy CONSTANT class refuses the same values
    class_case(4, class_word(1, 6, RANK_CONSTANT), 1'b1);
    class_busy = 8'b0001_0000;
    const_case(4, 32'hC000_0000, 1'b0);
    const_case(4, 32'h6000_0000, 1'b1);
    const_case(4, 32'h8000_0001, 1'b0);
    class_busy = '0;
    // Random values with bit 31 set in half of them
    for (int k = 0; k < 40; k++) begin
      logic [31:0] wd;
      wd = $urandom;
      const_case(rnd(NUM_CLASS), wd, !wd[31]);
    end
    for (int c = 0; c < NUM_CLASS; c++) begin
      class_case(c, class_word(0, 0, 0), 1'b1);
    end
  endtask

  // INV_WEIGHT refuses a value with any of bits 15:13 set and keeps the old
  // value. Bits 31:16 are ignored. The directed cases state their own outcome,
  // which must also be the model's, and a refused write must not reach the
  // weight table port.
  task automatic weight_case(input int c, input int t, input logic [31:0] wd, input bit ok);
    logic        [19:0] a;
    logic        [15:0] old_value;
    bit                 exp_err;
    bit                 chk;
    logic        [31:0] exp_rd;
    logic        [31:0] rd;
    bit                 err;
    int unsigned        waits;
    int unsigned        strobes;
    a         = A_TIER + 20'((c * MAX_TIERS + t) * 4);
    old_value = m_weight[c][t];
    model_access(1'b1, a, wd, 4'hF, exp_err, chk, exp_rd);
    if (exp_err == ok) begin
      fail($sformatf("INV_WEIGHT model disagrees on list %0d/%0d data %08h", c, t, wd));
    end
    strobes = weight_strobes;
    apb(1'b1, a, wd, 4'hF, rd, err, waits);
    checks++;
    if (err !== !ok) begin
      fail($sformatf("INV_WEIGHT write %08h to list %0d/%0d: PSLVERR %0d expected %0d", wd, c, t,
                     err, !ok));
    end
    checks++;
    if (weight_strobes - strobes != 32'(ok)) begin
      fail($sformatf("INV_WEIGHT write %08h to list %0d/%0d: %0d table writes expected %0d", wd, c,
                     t, weight_strobes - strobes, ok));
    end
    apb(1'b0, a, '0, 4'h0, rd, err, waits);
    checks++;
    if (err !== 1'b0) begin
      fail($sformatf("INV_WEIGHT read of list %0d/%0d refused", c, t));
    end
    check32($sformatf("INV_WEIGHT of list %0d/%0d after writing %08h", c, t, wd), rd,
            ok ? 32'(wd[15:0]) : 32'(old_value));
  endtask

  task automatic test_inv_weight();
    for (int c = 0; c < NUM_CLASS; c++) begin
      int t;
      t = (c == 0) ? 0 : (c == 1) ? TIERS - 1 : rnd(TIERS);
      weight_case(c, t, 32'h0000_1FFF, 1'b1);
      weight_case(c, t, 32'h0000_2000, 1'b0);
      weight_case(c, t, 32'h0000_2001, 1'b0);
      weight_case(c, t, 32'h0000_FFFF, 1'b0);
      weight_case(c, t, 32'h0000_4000, 1'b0);
      weight_case(c, t, 32'h0000_8000, 1'b0);
      weight_case(c, t, 32'(c + 2), 1'b1);
      weight_case(c, t, 32'h0000_2000, 1'b0);
      weight_case(c, t, 32'h0000_A000, 1'b0);
      weight_case(c, t, 32'hFFFF_1FFF, 1'b1);
      weight_case(c, t, 32'h0000_0000, 1'b1);
      weight_case(c, t, 32'hFFFF_E000, 1'b0);
      weight_case(c, t, 32'h0001_0000, 1'b1);
    end
    // Random values with bits 15:13 clear in half of them
    for (int k = 0; k < 60; k++) begin
      logic [31:0] wd;
      wd = $urandom;
      if (rnd(2) == 0) begin
        wd[15:13] = '0;
      end
      weight_case(rnd(NUM_CLASS), rnd(TIERS), wd, wd[15:13] == '0);
    end
    read_all_regs();
  endtask

  // Busy classes keep their priority and program and count in the sharing
  // rule. Busy changes only between accesses, at a falling edge.
  task automatic test_class_busy();
    for (int c = 0; c < NUM_CLASS; c++) begin
      class_case(c, class_word(0, 0, 0), 1'b1);
    end
    class_case(2, class_word(1, 3, RANK_ARRIVAL), 1'b1);
    class_busy = 8'b0000_0100;
    read(class_addr(2, 0));
    class_case(2, class_word(1, 4, RANK_ARRIVAL), 1'b0);
    class_case(2, class_word(1, 3, RANK_CONSTANT), 1'b0);
    class_case(2, class_word(0, 2, RANK_ARRIVAL), 1'b0);
    // Enable, lossless and alpha may change, and the class may be disabled
    class_case(2, (class_word(1, 3, RANK_ARRIVAL) & ~32'h0000_0F10) | 32'h0000_0A10, 1'b1);
    class_case(2, class_word(0, 3, RANK_ARRIVAL), 1'b1);
    // A disabled busy class still holds its priority against others
    class_case(5, class_word(1, 3, RANK_START_TAG), 1'b0);
    class_case(5, class_word(1, 3, RANK_PACING), 1'b0);
    class_case(5, class_word(1, 3, RANK_ARRIVAL), 1'b1);
    class_case(5, class_word(0, 3, RANK_START_TAG), 1'b1);
    // Two tag classes: one disabled and busy, one enabled
    class_case(6, class_word(1, 6, RANK_START_TAG), 1'b1);
    class_case(6, class_word(0, 6, RANK_START_TAG), 1'b1);
    class_busy = 8'b0100_0100;
    class_case(7, class_word(1, 6, RANK_FINISH_TAG), 1'b0);
    class_case(7, class_word(1, 6, RANK_START_TAG), 1'b0);
    // Once idle, the class may move
    class_busy = '0;
    read(class_addr(2, 0));
    class_case(2, class_word(1, 4, RANK_CONSTANT), 1'b1);
    class_case(7, class_word(1, 6, RANK_FINISH_TAG), 1'b1);
    class_case(2, class_word(0, 4, RANK_CONSTANT), 1'b1);
    class_case(7, class_word(0, 6, RANK_FINISH_TAG), 1'b1);
    // Random configurations with random busy classes
    for (int k = 0; k < 400; k++) begin
      logic [31:0] wd;
      if (rnd(8) == 0) begin
        class_busy = 8'($urandom) & 8'($urandom);
      end
      wd = class_word(rnd(3) != 0, rnd(3), rnd(5));
      access (1'b1, class_addr(rnd(NUM_CLASS), 0), wd);
      if (rnd(4) == 0) begin
        read(class_addr(rnd(NUM_CLASS), 0));
      end
    end
    class_busy = '0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      read(class_addr(c, 0));
    end
  endtask

  // A CLASS_CFG write with the occupancy of class a changed at the start of
  // its execute cycle. A check on an occupancy one cycle old sees the prior
  // count.
  task automatic class_edge_write(input int c, input logic [31:0] wd, input int a,
                                  input logic [13:0] prior_cells,
                                  input logic [13:0] execute_cells);
    bit                 exp_err;
    bit                 chk;
    logic        [31:0] exp_rd;
    logic        [31:0] rd;
    bit                 err;
    int unsigned        waits;
    occ.class_cells[a] = execute_cells;
    model_access(1'b1, class_addr(c, 0), wd, 4'hF, exp_err, chk, exp_rd);
    occ.class_cells[a] = prior_cells;
    // The access is captured in its first access-phase cycle and executed
    // two cycles later, so the change lands in the third cycle from here.
    fork
      begin
        repeat (3) @(negedge clk);
        if (u_dut.reg_valid !== 1'b1) begin
          fail("occupancy change missed the execute cycle");
        end
        occ.class_cells[a] = execute_cells;
      end
    join_none
    apb(1'b1, class_addr(c, 0), wd, 4'hF, rd, err, waits);
    checks++;
    if (err !== exp_err) begin
      fail($sformatf(
           "write %08h to class %0d, class %0d cells %0d then %0d: PSLVERR %0d expected %0d",
           wd, c, a, prior_cells, execute_cells, err, exp_err));
    end
  endtask

  // The same with its outcome stated, which must also be the model's
  task automatic class_edge_case(input int c, input logic [31:0] wd, input int a,
                                 input logic [13:0] prior_cells,
                                 input logic [13:0] execute_cells, input bit ok);
    occ.class_cells[a] = execute_cells;
    if (class_cfg_ok(c, wd) != ok) begin
      fail($sformatf("class rule model disagrees on class %0d data %08h", c, wd));
    end
    class_edge_write(c, wd, a, prior_cells, execute_cells);
  endtask

  // A class charged with cells is in use although disabled and not busy, as
  // its flows may hold packets in the pacing wheel. The occupancy changes
  // only between accesses, at a falling edge, except in the edge cases.
  task automatic test_class_cells();
    localparam int A = 2;
    localparam int B = 5;
    occ.class_cells = '0;
    class_busy = '0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      class_case(c, class_word(0, c, RANK_ARRIVAL), 1'b1);
    end
    // A tag class disabled with cells left, then B on its priority
    class_case(A, class_word(1, 4, RANK_START_TAG), 1'b1);
    class_case(A, class_word(0, 4, RANK_START_TAG), 1'b1);
    occ.class_cells[A] = 14'd1;
    read(class_addr(A, 0));
    read(class_addr(A, 10));
    class_case(B, class_word(1, 4, RANK_FINISH_TAG), 1'b0);
    class_case(B, class_word(1, 4, RANK_START_TAG), 1'b0);
    class_case(B, class_word(1, 4, RANK_ARRIVAL), 1'b0);
    // B disabled on the same priority is not in use
    class_case(B, class_word(0, 4, RANK_FINISH_TAG), 1'b1);
    // nor is A, once its cells are released
    occ.class_cells[A] = 14'd0;
    read(class_addr(A, 10));
    class_case(B, class_word(1, 4, RANK_FINISH_TAG), 1'b1);
    class_case(B, class_word(0, 4, RANK_FINISH_TAG), 1'b1);
    // Different programs: A on PACING with cells
    class_case(A, class_word(0, 4, RANK_PACING), 1'b1);
    occ.class_cells[A] = 14'd300;
    class_case(B, class_word(1, 4, RANK_ARRIVAL), 1'b0);
    class_case(B, class_word(1, 4, RANK_CONSTANT), 1'b0);
    class_case(B, class_word(1, 4, RANK_PACING), 1'b1);
    class_case(B, class_word(0, 4, RANK_ARRIVAL), 1'b1);
    occ.class_cells[A] = 14'd0;
    class_case(B, class_word(1, 4, RANK_ARRIVAL), 1'b1);
    class_case(B, class_word(0, 4, RANK_ARRIVAL), 1'b1);
    // The written class in use by its own cells, enabled class elsewhere
    class_case(A, class_word(1, 4, RANK_START_TAG), 1'b1);
    occ.class_cells[B] = 14'd7;
    class_case(B, class_word(0, 4, RANK_FINISH_TAG), 1'b0);
    class_case(B, class_word(0, 4, RANK_ARRIVAL), 1'b0);
    class_case(B, class_word(0, 5, RANK_ARRIVAL), 1'b1);
    occ.class_cells[B] = 14'd0;
    class_case(B, class_word(0, 4, RANK_FINISH_TAG), 1'b1);
    // Cells alone do not lock PRIO and RANK, which only BUSY does
    class_case(A, class_word(0, 4, RANK_START_TAG), 1'b1);
    occ.class_cells[A] = 14'h3FFF;
    class_case(A, class_word(0, 6, RANK_FINISH_TAG), 1'b1);
    class_case(A, class_word(1, 6, RANK_CONSTANT), 1'b1);
    class_case(A, class_word(0, 6, RANK_START_TAG), 1'b1);
    // Every bit of the count, for another class and for the written one
    for (int b = 0; b < 14; b++) begin
      occ.class_cells[A] = 14'(1 << b);
      class_case(B, class_word(1, 6, RANK_START_TAG), 1'b0);
      occ.class_cells[A] = '0;
      occ.class_cells[B] = 14'(1 << b);
      class_case(A, class_word(1, 6, RANK_START_TAG), 1'b1);
      class_case(B, class_word(0, 6, RANK_START_TAG), 1'b0);
      class_case(A, class_word(0, 6, RANK_START_TAG), 1'b1);
      occ.class_cells[B] = '0;
    end
    // Occupancy that changes in the execute cycle
    class_case(A, class_word(0, 6, RANK_START_TAG), 1'b1);
    class_case(B, class_word(0, 6, RANK_FINISH_TAG), 1'b1);
    class_edge_case(B, class_word(1, 6, RANK_FINISH_TAG), A, 14'd1, 14'd0, 1'b1);
    class_edge_case(B, class_word(0, 6, RANK_FINISH_TAG), A, 14'd0, 14'd0, 1'b1);
    class_edge_case(B, class_word(1, 6, RANK_FINISH_TAG), A, 14'd0, 14'd2, 1'b0);
    class_case(A, class_word(1, 6, RANK_START_TAG), 1'b1);
    class_edge_case(B, class_word(0, 6, RANK_ARRIVAL), B, 14'd0, 14'd1, 1'b0);
    class_edge_case(B, class_word(0, 6, RANK_ARRIVAL), B, 14'd4, 14'd0, 1'b1);
    occ.class_cells = '0;
    class_case(A, class_word(0, 6, RANK_START_TAG), 1'b1);
    // Random configurations with random busy classes and occupancy
    for (int k = 0; k < 400; k++) begin
      logic [31:0] wd;
      if (rnd(8) == 0) begin
        class_busy = 8'($urandom) & 8'($urandom) & 8'($urandom);
      end
      if (rnd(4) == 0) begin
        for (int c = 0; c < NUM_CLASS; c++) begin
          unique case (rnd(4))
            0: occ.class_cells[c] = 14'(1 << rnd(14));
            1: occ.class_cells[c] = 14'($urandom);
            default: occ.class_cells[c] = '0;
          endcase
        end
      end
      wd = class_word(rnd(3) == 0, rnd(3), rnd(5));
      if (rnd(6) == 0) begin
        class_edge_write(rnd(NUM_CLASS), wd, rnd(NUM_CLASS), 14'(rnd(2) * (1 + rnd(100))),
                         14'(rnd(2) * (1 + rnd(100))));
      end else begin
        access (1'b1, class_addr(rnd(NUM_CLASS), 0), wd);
      end
      if (rnd(4) == 0) begin
        read(class_addr(rnd(NUM_CLASS), 0));
      end
    end
    class_busy = '0;
    occ.class_cells = '0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      read(class_addr(c, 0));
      class_case(c, class_word(0, 0, 0), 1'b1);
    end
  endtask

  // Lossless classes must hold a packet of MTU size in the reserve, the
  // headroom or the shared pool
  task automatic fit_case(input bit global, input int cls, input int w, input logic [31:0] wd,
                          input bit ok);
    if (lossless_fit_ok(global, cls, w, wd) != ok) begin
      fail($sformatf("lossless fit model disagrees on word %0d data %08h", w, wd));
    end
    access (1'b1, global ? 20'(w * 4) : class_addr(cls, w), wd);
  endtask

  task automatic test_lossless_fit();
    for (int c = 0; c < NUM_CLASS; c++) begin
      class_case(c, class_word(0, 0, 0), 1'b1);
      fit_case(1'b0, c, 1, 0, 1'b1);
      fit_case(1'b0, c, 2, 0, 1'b1);
    end
    // 9216 bytes take 36 cells
    fit_case(1'b1, 0, 5, 9216, 1'b1);
    fit_case(1'b1, 0, 6, 35, 1'b1);
    fit_case(1'b0, 3, 0, 32'h11, 1'b0);
    fit_case(1'b0, 3, 0, 32'h10, 1'b1);
    fit_case(1'b0, 3, 0, 32'h01, 1'b1);
    fit_case(1'b0, 3, 2, 36, 1'b1);
    fit_case(1'b0, 3, 0, 32'h11, 1'b1);
    fit_case(1'b0, 3, 2, 35, 1'b0);
    fit_case(1'b0, 3, 1, 36, 1'b1);
    fit_case(1'b0, 3, 2, 0, 1'b1);
    fit_case(1'b0, 3, 1, 35, 1'b0);
    // A larger MTU, then the shared pool alone once the reserve is gone
    fit_case(1'b1, 0, 5, 9217, 1'b0);
    fit_case(1'b1, 0, 5, 9215, 1'b1);
    fit_case(1'b1, 0, 6, 34, 1'b1);
    fit_case(1'b1, 0, 6, 36, 1'b1);
    fit_case(1'b0, 3, 1, 0, 1'b1);
    fit_case(1'b1, 0, 6, 35, 1'b0);
    fit_case(1'b1, 0, 6, 32'h3FFF, 1'b1);
    fit_case(1'b1, 0, 5, 16383, 1'b1);
    fit_case(1'b1, 0, 6, 63, 1'b0);
    fit_case(1'b1, 0, 6, 64, 1'b1);
    // Disabled or lossy classes are not checked
    fit_case(1'b0, 3, 0, 32'h01, 1'b1);
    fit_case(1'b1, 0, 6, 0, 1'b1);
    fit_case(1'b0, 4, 0, 32'h10, 1'b1);
    fit_case(1'b0, 3, 0, 32'h11, 1'b0);
    fit_case(1'b1, 0, 5, 0, 1'b1);
    fit_case(1'b0, 3, 0, 32'h11, 1'b1);
    fit_case(1'b1, 0, 5, 1, 1'b0);
    fit_case(1'b0, 3, 0, 32'h00, 1'b1);
    // Random limits with some lossless classes enabled
    for (int k = 0; k < 400; k++) begin
      int w;
      w = rnd(3);
      if (rnd(6) == 0) begin
        access (1'b1, (rnd(2) == 0) ? A_MTU : A_SHARED_CELLS, rnd(80 * 256));
      end else if (w == 0) begin
        access (1'b1, class_addr(rnd(NUM_CLASS), 0), class_word(rnd(2), 1, RANK_ARRIVAL) | 32'h10);
      end else begin
        access (1'b1, class_addr(rnd(NUM_CLASS), w), rnd(80));
      end
    end
    for (int c = 0; c < NUM_CLASS; c++) begin
      access (1'b1, class_addr(c, 0), class_word(0, 0, 0));
      read(class_addr(c, 1));
      read(class_addr(c, 2));
    end
    write(A_MTU, 9216);
    write(A_SHARED_CELLS, CELLS);
  endtask

  // Flow table through the three copies
  task automatic check_copies(input int f);
    checks++;
    if (resp_valid[f] !== m_flow_valid[f] || resp_admit_cls[f] !== m_flow_cls[f] ||
        resp_rank_cls[f] !== m_flow_cls[f] || resp_rank_tier[f] !== m_flow_tier[f] ||
        resp_pace[f] !== m_flow_pace[f]) begin
      fail($sformatf("flow %0d copies differ from the written entry", f));
    end
  endtask

  task automatic test_flow_table(input int n);
    int f;
    for (int k = 0; k < n; k++) begin
      f = (rnd(4) == 0) ? FLOWS - 1 - rnd(3) : rnd(FLOWS);
      if (rnd(3) != 0) begin
        write(A_FLOW + 20'(f * 8 + 4), $urandom);
      end
      write(A_FLOW + 20'(f * 8), (32'($urandom) & 32'hFFFF_FC0F) | 32'(rnd(TIERS) << 4));
      check_copies(f);
      read(A_FLOW + 20'(f * 8));
      read(A_FLOW + 20'(f * 8 + 4));
      if (rnd(4) == 0) begin
        read(A_FLOW + 20'(rnd(FLOWS) * 8 + 4 * rnd(2)));
      end
    end
  endtask

  // One flush with status, interrupt and a table access while it runs
  task automatic test_flush(input bit hold);
    int f;
    int unsigned guard;
    f = rnd(FLOWS);
    fl_release = !hold;
    write(A_IRQ_ENABLE, 32'h4);
    write(A_FLUSH_CTRL, 32'(f) | 32'(rnd(2) << 16) | 32'($urandom & 32'hFFFE_C000));
    if (hold) begin
      read(A_STATUS);
      write(A_FLUSH_CTRL, 32'(rnd(FLOWS)));
      read(A_FLOW + 20'(f * 8));
      test_flow_table(2);
      if (irq) begin
        fail("interrupt before the flush finished");
      end
      fl_release = 1'b1;
    end
    // Poll for done
    guard = 0;
    forever begin
      logic        [31:0] rd;
      bit                 err;
      int unsigned        waits;
      apb(1'b0, A_STATUS, '0, 4'h0, rd, err, waits);
      if (rd[3]) begin
        break;
      end
      if (!rd[2]) begin
        fail("flush neither busy nor done");
      end
      guard++;
      if (guard > 200) begin
        fail("flush did not finish");
      end
    end
    m_flush_busy    = 1'b0;
    m_flush_done    = 1'b1;
    m_irq_status[2] = 1'b1;
    if (fl_phase != 0) begin
      fail("flush done before the flushing flag was cleared");
    end
    read(A_STATUS);
    read(A_IRQ_STATUS);
    read(A_FLOW + 20'(f * 8));
    idle(1);
    if (irq !== 1'b1) begin
      fail("flush done interrupt missing");
    end
    write(A_IRQ_STATUS, 32'h4);
    read(A_IRQ_STATUS);
    idle(1);
    if (irq !== 1'b0) begin
      fail("interrupt stuck after W1C");
    end
    write(A_IRQ_ENABLE, 32'h0);
  endtask

  // Counters under random events, then exact after quiescence
  task automatic test_counters(input int unsigned rounds);
    longint unsigned last_fb[FLOWS];
    for (int f = 0; f < FLOWS; f++) begin
      last_fb[f] = 0;
    end
    for (int r = 0; r < rounds; r++) begin
      stat_mode = 1;
      // Flow counter reads during traffic lie between the last value read
      // and the model at the end of the access.
      for (int k = 0; k < 20; k++) begin
        int                     f;
        logic            [31:0] rd;
        logic            [31:0] rd_hi;
        bit                     err;
        int unsigned            waits;
        longint unsigned        got;
        f = (rnd(2) == 0) ? 7 + rnd(2) : rnd(FLOWS);
        apb(1'b0, A_FLOW_CNT + 20'(f * 8), '0, 4'h0, rd, err, waits);
        apb(1'b0, A_FLOW_CNT + 20'(f * 8 + 4), '0, 4'h0, rd_hi, err, waits);
        got = {rd_hi[15:0], rd};
        checks++;
        if (err || got < last_fb[f] || got > m_fb[f]) begin
          fail($sformatf("flow %0d counter %0d outside [%0d, %0d]", f, got, last_fb[f], m_fb[f]));
        end
        last_fb[f] = got;
        idle(rnd(20));
      end
      quiesce();
      read_all_counters();
      read_flow_counter(7);
      read_flow_counter(8);
      read_flow_counter(FLOWS - 1);
      for (int k = 0; k < 20; k++) begin
        read_flow_counter(rnd(FLOWS));
      end
      read(A_IRQ_STATUS);
      write(A_IRQ_STATUS, 32'h1);
      read(A_IRQ_STATUS);
    end
  endtask

  // Byte counts past 32 bits and the shared high-word latch
  task automatic test_latch();
    big_flow  = 1 + rnd(FLOWS - 2);
    stat_mode = 2;
    idle(BIG_EVENTS);
    quiesce();
    if (m_cc[0][CC_BYTES_IN] < 64'h1_0000_0000 || m_fb[big_flow] < 64'h1_0000_0000) begin
      fail("latch test counts stay below 2^32");
    end
    // Low word of one counter, high word of another
    read(A_CLASS_CNT + 20'h08);
    read(A_CLASS_CNT + 20'h40 * 3 + 20'h04);
    read(A_SRC_CNT + 20'h40 + 20'h0C);
    read(A_FLOW_CNT + 20'(big_flow * 8));
    read(A_CLASS_CNT + 20'h0C);
    read(A_FLOW_CNT + 20'((big_flow + 1) * 8 + 4));
    read(A_CLASS_CNT + 20'h40 * 2 + 20'h18);
    read(A_FLOW_CNT + 20'(big_flow * 8 + 4));
    read(A_CLASS_CNT + 20'h40 * 2 + 20'h1C);
    read_all_counters();
  endtask

  task automatic test_fatal();
    read(A_STATUS);
    write(A_IRQ_ENABLE, 32'h2);

    // Corrected errors before the fatal state, and in its first report cycle
    write(A_CORR_CAPT, 32'h8000_0000);
    write(A_IRQ_STATUS, 32'h1);
    corr_pulses = 3;
    idle(5);
    read(A_ECC_CORR);
    read(A_CORR_CAPT);
    write(A_CORR_CAPT, 32'h8000_0000);
    write(A_IRQ_STATUS, 32'h1);
    read(A_IRQ_STATUS);
    fatal_with_corr = 1'b1;
    fatal_req       = 1'b1;
    idle(3);
    fatal_with_corr = 1'b0;
    if (fatal !== 1'b1) begin
      fail("fatal not raised");
    end
    read(A_STATUS);
    read(A_IRQ_STATUS);
    read(A_ECC_CORR);
    read(A_CORR_CAPT);
    if (irq !== 1'b1) begin
      fail("fatal interrupt missing");
    end
    write(A_IRQ_STATUS, 32'h2);
    read(A_IRQ_STATUS);
    idle(20);
    if (fatal !== 1'b1) begin
      fail("fatal not held");
    end
    read(A_STATUS);

    // Corrected errors in the fatal state change neither count, capture nor
    // interrupt status, also after the capture and the status are cleared
    write(A_IRQ_ENABLE, 32'h1);
    corr_pulses = 10;
    idle(14);
    read(A_ECC_CORR);
    read(A_CORR_CAPT);
    read(A_IRQ_STATUS);
    write(A_CORR_CAPT, 32'h8000_0000);
    write(A_IRQ_STATUS, 32'h1);
    corr_pulses = 10;
    idle(14);
    read(A_ECC_CORR);
    read(A_CORR_CAPT);
    read(A_IRQ_STATUS);
    if (irq !== 1'b0) begin
      fail("corrected-error interrupt raised in the fatal state");
    end

    // Uncorrectable captures go on; corrected ones do not
    for (int round = 0; round < 60; round++) begin
      random_capt((round % 3 == 0) ? 40 : 10);
      idle(rnd(3));
      if (rnd(4) == 0) begin
        read(A_CORR_CAPT);
        read(A_FATAL_CAPT);
      end
      if (rnd(6) == 0) write(A_FATAL_CAPT, $urandom);
    end
    idle(3);
    read(A_CORR_CAPT);
    read(A_FATAL_CAPT);
    read(A_ECC_CORR);
    write(A_IRQ_ENABLE, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Error injection and capture
  // ---------------------------------------------------------------------------
  // Capture inputs of one cycle, with the model's first-error rule
  task automatic capt_pulse(input bit corr[NUM_MEM], input bit fatal_kind[NUM_MEM],
                            input logic [13:0] addr[NUM_MEM], input logic [6:0] synd[NUM_MEM]);
    bit corr_done;
    bit fatal_done;
    // No corrected error is captured in the fatal state
    corr_done  = m_corr_capt[31] || m_fatal;
    fatal_done = m_fatal_capt[31];
    for (int m = 0; m < NUM_MEM; m++) begin
      ecc_capt[m].corr     = corr[m];
      ecc_capt[m].fatal    = fatal_kind[m];
      ecc_capt[m].addr     = addr[m];
      ecc_capt[m].syndrome = synd[m];
      if (corr[m] && !corr_done) begin
        m_corr_capt = {1'b1, 4'h0, 3'(m), 1'b0, synd[m], 2'b00, addr[m]};
        corr_done   = 1'b1;
      end
      if (fatal_kind[m] && !fatal_done) begin
        m_fatal_capt = {1'b1, 4'h0, 3'(m), 1'b0, synd[m], 2'b00, addr[m]};
        fatal_done   = 1'b1;
      end
    end
    @(negedge clk);
    ecc_capt = '0;
  endtask

  task automatic random_capt(input int pct);
    bit          corr     [NUM_MEM];
    bit          fatal_kind[NUM_MEM];
    logic [13:0] addr     [NUM_MEM];
    logic [ 6:0] synd     [NUM_MEM];
    for (int m = 0; m < NUM_MEM; m++) begin
      corr[m]       = rnd(100) < pct;
      fatal_kind[m] = rnd(100) < pct;
      addr[m]       = 14'($urandom);
      synd[m]       = 7'($urandom);
    end
    capt_pulse(corr, fatal_kind, addr, synd);
  endtask

  task automatic inject_done_pulse(input int unit);
    inject_done[unit] = 1'b1;
    @(negedge clk);
    inject_done = '0;
    m_armed = 1'b0;
  endtask

  function automatic logic [31:0] inject_word(input bit arm, input int mem, input bit dbl,
                                              input int first, input int second);
    return {arm, 8'h0, 7'(second), 1'b0, 7'(first), dbl, 4'h0, 3'(mem)};
  endfunction

  task automatic test_ecc_regs();
    int unsigned width;

    // Armed from before init: applied by one unit, then read back disarmed
    read(A_ECC_INJECT);
    if (m_armed) inject_done_pulse(rnd(NUM_ECC));
    read(A_ECC_INJECT);

    // Range checks of every memory number
    for (int mem = 0; mem < 8; mem++) begin
      width = code_width(mem);
      write(A_ECC_INJECT, inject_word(1, mem, 0, width, 0));
      write(A_ECC_INJECT, inject_word(1, mem, 0, 127, 0));
      if (width == 0) continue;
      write(A_ECC_INJECT, inject_word(1, mem, 1, width - 1, width));
      write(A_ECC_INJECT, inject_word(1, mem, 1, 2, 2));
      // Accepted: single, then a second arming refused while armed
      write(A_ECC_INJECT, inject_word(1, mem, 0, width - 1, rnd(128)));
      idle(2);
      read(A_ECC_INJECT);
      write(A_ECC_INJECT, inject_word(1, mem, 0, 1, 0));
      inject_done_pulse(rnd(NUM_ECC));
      read(A_ECC_INJECT);
      // Double flips, disarmed by a write with ARM clear
      write(A_ECC_INJECT, inject_word(1, mem, 1, rnd(width), width - 1 - rnd(1)));
      idle(2);
      read(A_ECC_INJECT);
      write(A_ECC_INJECT, inject_word(0, mem, 1, 3, 5));
      idle(2);
      read(A_ECC_INJECT);
    end

    // Captures: first error of each kind, lowest memory first, held until
    // cleared
    read(A_CORR_CAPT);
    read(A_FATAL_CAPT);
    for (int round = 0; round < 200; round++) begin
      random_capt((round % 3 == 0) ? 40 : 10);
      idle(rnd(3));
      if (rnd(4) == 0) begin
        read(A_CORR_CAPT);
        read(A_FATAL_CAPT);
      end
      if (rnd(6) == 0) write(A_CORR_CAPT, $urandom);
      if (rnd(6) == 0) write(A_FATAL_CAPT, $urandom);
    end
    idle(3);
    read(A_CORR_CAPT);
    read(A_FATAL_CAPT);

    // An error in the cycle of the clear is captured
    if (!m_corr_capt[31]) random_capt(100);
    idle(3);
    fork
      write(A_CORR_CAPT, 32'h8000_0000);
      begin
        bit          corr     [NUM_MEM];
        bit          fatal_kind[NUM_MEM];
        logic [13:0] addr     [NUM_MEM];
        logic [ 6:0] synd     [NUM_MEM];
        for (int m = 0; m < NUM_MEM; m++) begin
          corr[m]       = (m == 5);
          fatal_kind[m] = 1'b0;
          addr[m]       = 14'h1234;
          synd[m]       = 7'h55;
        end
        @(negedge clk);
        @(negedge clk);
        capt_pulse(corr, fatal_kind, addr, synd);
      end
    join
    read(A_CORR_CAPT);
    if (!m_corr_capt[31]) fail("clear-cycle capture missing in the model");
  endtask

  // ---------------------------------------------------------------------------
  // Audit registers
  // ---------------------------------------------------------------------------
  task automatic audit_pulse(input bit dfree, input int fcell, input bit dalloc, input int acell);
    audit.double_free  = dfree;
    audit.free_cell    = 13'(fcell);
    audit.double_alloc = dalloc;
    audit.alloc_cell   = 13'(acell);
    if (dfree) begin
      m_aud_status[0] = 1'b1;
      if (m_aud_frees < 16'hFFFF) m_aud_frees++;
    end
    if (dalloc) begin
      m_aud_status[1] = 1'b1;
      if (m_aud_allocs < 16'hFFFF) m_aud_allocs++;
    end
    if ((dfree || dalloc) && !m_aud_cell[31]) begin
      m_aud_cell = {1'b1, 14'h0, !dfree, 3'h0, dfree ? 13'(fcell) : 13'(acell)};
    end
    if (dfree || dalloc) m_irq_status[3] = 1'b1;
    @(negedge clk);
    audit.double_free  = 1'b0;
    audit.double_alloc = 1'b0;
  endtask

  task automatic set_counts(input int listed, input int owned);
    audit.list_cells  = 14'(listed);
    audit.owned_cells = 14'(owned);
    idle(4);
  endtask

  task automatic test_audit();
    int unsigned charged;

    write(A_IRQ_ENABLE, 32'h18);
    read(A_AUDIT_CTRL);
    read(A_AUDIT_STATUS);

    // Conservation: exact sum, then one cell missing and one too many
    set_counts(CELLS - 300, 300);
    write(A_AUDIT_CTRL, 32'h1);
    read(A_AUDIT_STATUS);
    read(A_AUDIT_FREE);
    read(A_AUDIT_OWNED);
    read(A_AUDIT_CHARGED);
    read(A_IRQ_STATUS);
    if (m_aud_status[2]) fail("model lost cell on an exact sum");
    set_counts(CELLS - 301, 300);
    write(A_AUDIT_CTRL, 32'h1);
    read(A_AUDIT_STATUS);
    read(A_IRQ_STATUS);
    if (irq !== 1'b1) fail("audit interrupt missing");
    write(A_AUDIT_STATUS, 32'h107);
    write(A_IRQ_STATUS, 32'h18);
    set_counts(CELLS - 299, 300);
    write(A_AUDIT_CTRL, 32'h1);
    read(A_AUDIT_STATUS);
    write(A_AUDIT_STATUS, 32'h107);

    // Idle comparison with the charged cells
    charged = 0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      occ.class_cells[c] = 14'(rnd(200));
      charged += occ.class_cells[c];
    end
    set_counts(CELLS - charged, charged);
    write(A_AUDIT_CTRL, 32'h3);
    read(A_AUDIT_CTRL);
    read(A_AUDIT_STATUS);
    read(A_AUDIT_CHARGED);
    if (m_aud_status[2]) fail("model lost cell with owned equal to charged");
    set_counts(CELLS - charged - 2, charged + 2);
    write(A_AUDIT_CTRL, 32'h3);
    read(A_AUDIT_STATUS);
    write(A_AUDIT_STATUS, 32'h4);
    write(A_AUDIT_CTRL, 32'h1);
    read(A_AUDIT_STATUS);
    read(A_AUDIT_OWNED);
    write(A_AUDIT_STATUS, 32'h107);

    // Faults: first cell held, a double free wins in a shared cycle
    audit_pulse(0, 0, 1, 77);
    audit_pulse(1, 99, 0, 0);
    idle(3);
    read(A_AUDIT_STATUS);
    read(A_AUDIT_CELL);
    read(A_AUDIT_COUNT);
    read(A_IRQ_STATUS);
    write(A_AUDIT_CELL, 32'h8000_0000);
    read(A_AUDIT_CELL);
    audit_pulse(1, 1234, 1, 567);
    idle(3);
    read(A_AUDIT_CELL);
    write(A_AUDIT_CELL, 32'h8000_0000);
    write(A_AUDIT_STATUS, 32'h3);
    audit_pulse(0, 0, 1, 2047);
    idle(3);
    read(A_AUDIT_CELL);
    read(A_AUDIT_STATUS);
    for (int k = 0; k < 100; k++) begin
      audit_pulse(rnd(2), rnd(CELLS), rnd(2), rnd(CELLS));
      idle(rnd(2));
      if (rnd(10) == 0) begin
        read(A_AUDIT_CELL);
        read(A_AUDIT_COUNT);
      end
      if (rnd(15) == 0) write(A_AUDIT_CELL, $urandom);
    end
    idle(3);
    read(A_AUDIT_COUNT);

    // Counts saturate
    audit.double_free  = 1'b1;
    audit.double_alloc = 1'b1;
    repeat (66000) @(negedge clk);
    audit.double_free  = 1'b0;
    audit.double_alloc = 1'b0;
    m_aud_frees  = 16'hFFFF;
    m_aud_allocs = 16'hFFFF;
    idle(3);
    read(A_AUDIT_COUNT);
    read(A_AUDIT_CELL);
    write(A_AUDIT_STATUS, 32'h107);
    write(A_IRQ_STATUS, 32'h1F);
    write(A_IRQ_ENABLE, 32'h0);
    read(A_IRQ_STATUS);
    set_counts(CELLS, 0);
  endtask

  // Reset in mid-operation: during a flush with a flow access waiting on the
  // bus and counters running
  task automatic test_mid_reset();
    int unsigned        when;
    logic        [31:0] rd;
    bit                 err;
    int unsigned        waits;
    stat_mode  = 1;
    fl_release = 1'b0;
    write(A_FLUSH_CTRL, 32'(rnd(FLOWS)));
    when = 2 + rnd(6);
    fork
      begin
        idle(when);
        rst_n = 1'b0;
      end
    join_none
    apb(1'b1, A_FLOW + 20'(rnd(FLOWS) * 8), 32'h1, 4'hF, rd, err, waits);
    if (!apb_aborted) begin
      idle(10);
    end
    do_reset();
    // Access in the first cycle after reset
    read(A_ID);
    read_all_regs();
    // Flow counter access waits for init
    fork
      begin
        idle(50);
        release_init();
      end
    join_none
    begin
      int unsigned start;
      start = since_reset;
      apb(1'b0, A_FLOW_CNT + 20'(7 * 8), '0, 4'h0, rd, err, waits);
      checks++;
      if (err || rd !== 0 || !init_done || since_reset < FLOWS) begin
        fail("flow counter read before init done, or not cleared by reset");
      end
    end
    m_init = 1'b1;
    read(A_STATUS);
    read_flow_counter(8);
    read_flow_counter(FLOWS - 1);
    read_all_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_csr: seed %0d", seed);
    checks  = 0;
    cfg_ops = 0;
    cycle   = 0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      occ.class_cells[c] = 14'($urandom);
      occ.hdrm_cells[c]  = 14'($urandom);
    end
    occ.shared_cells = 14'($urandom);
    free_count = 14'($urandom);
    class_busy = '0;
    ecc_capt = '0;
    inject_done = '0;
    audit = '0;
    audit.list_cells = 14'(CELLS);
    flushes_done = 0;
    @(negedge clk);
    do_reset();

    // Access in the first cycle after reset, then reset values before init
    read(A_ID);
    read_all_regs();
    read_all_counters();

    // An injection armed during init reaches the units only after it
    write(A_ECC_INJECT, inject_word(1, 2, 0, 3, 0));

    // A flow table read waits until init is done
    fork
      begin
        idle(20);
        release_init();
      end
    join_none
    begin
      logic        [31:0] rd;
      bit                 err;
      int unsigned        waits;
      apb(1'b0, A_FLOW + 20'(rnd(FLOWS) * 8), '0, 4'h0, rd, err, waits);
      checks++;
      if (err || rd !== 0 || !init_done) begin
        fail("flow table read before init done");
      end
    end
    m_init = 1'b1;
    read(A_STATUS);

    test_read_write();
    test_errors();
    // The class cases up to the fit case state their outcomes for classes
    // with no cells charged
    occ.class_cells = '0;
    test_class_rule();
    test_const_value();
    test_inv_weight();
    test_class_busy();
    test_class_cells();
    test_lossless_fit();
    for (int c = 0; c < NUM_CLASS; c++) begin
      occ.class_cells[c] = 14'($urandom);
    end
    test_flow_table(150);

    // Pace holding register survives a FLOW_CFG write and applies to the next
    write(A_FLOW + 20'(11 * 8 + 4), 32'h00AB_CDEF);
    write(A_FLOW + 20'(11 * 8), 32'h0000_0033);
    write(A_FLOW + 20'(12 * 8), 32'h0000_0045);
    check_copies(11);
    check_copies(12);
    read(A_FLOW + 20'(11 * 8 + 4));
    read(A_FLOW + 20'(12 * 8 + 4));

    test_flush(1'b1);
    test_flush(1'b0);
    test_flush(1'b1);
    test_counters(3);
    test_latch();
    test_ecc_regs();
    test_fatal();
    test_audit();
    read_all_regs();
    test_mid_reset();
    test_flow_table(20);
    test_flush(1'b0);
    test_counters(1);

    wait (quick_done);
    $display("tb_csr: %0d checks, %0d flushes, %0d bus operations", checks, flushes_done, cfg_ops);
    $display("PASS");
    $finish;
  end

  initial begin
    #(64'd10 * WATCHDOG);
    fail("watchdog expired");
  end

endmodule
