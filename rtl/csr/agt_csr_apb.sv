// =============================================================================
// agt_csr_apb.sv : APB4 slave, address decode and access sequencing
// =============================================================================

module agt_csr_apb
  import agt_pkg::*;
  import agt_csr_pkg::*;
#(
    parameter int unsigned FLOWS = 16384,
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
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,

    input logic i_init_done,

    // Flop registers and counters
    output logic                      o_reg_valid,
    output csr_req_t                  o_req,
    input  logic     [APB_DATA_W-1:0] i_reg_rdata,
    input  logic                      i_reg_err,
    input  logic     [     CNT_W-1:0] i_cnt_value,
    output logic     [    LIST_W-1:0] o_weight_rd_list,

    // Flow table operations
    output logic                   o_cfg_req_valid,
    output cfg_op_e                o_cfg_req_op,
    output logic      [FLOW_W-1:0] o_cfg_req_flow,
    output flow_cfg_t              o_cfg_req_data,
    input  logic                   i_cfg_done,
    input  flow_cfg_t              i_cfg_rdata,

    // Flow byte counter reads
    output logic              o_fb_rd_valid,
    output logic [FLOW_W-1:0] o_fb_rd_flow,
    input  logic              i_fb_rd_ready,
    input  logic              i_fb_rd_resp_valid,
    input  logic [ CNT_W-1:0] i_fb_rd_value
);

  localparam logic [APB_DATA_W/8-1:0] STRB_ALL = '1;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_DECODE = 3'd1,
    ST_EXEC   = 3'd2,
    ST_CFG    = 3'd3,
    ST_CNT    = 3'd4,
    ST_RESP   = 3'd5
  } apb_state_e;

  apb_state_e                    state_r;
  apb_state_e                    state_nxt;

  // Captured access
  logic       [  APB_ADDR_W-1:0] addr_r;
  logic                          write_r;
  logic       [  APB_DATA_W-1:0] wdata_r;
  logic       [APB_DATA_W/8-1:0] strb_r;

  // Decoded access
  csr_req_t                      req_r;
  logic                          dec_err_r;
  csr_req_t                      dec_req;
  logic                          dec_err;

  // Response
  logic       [  APB_DATA_W-1:0] prdata_r;
  logic                          pslverr_r;
  logic       [    CNT_HI_W-1:0] latch_r;

  logic                          capture;
  logic                          flow_wait;
  logic                          exec_simple;
  logic                          exec_cfg;
  logic                          exec_cnt;
  logic                          exec_hold;
  logic                          exec_latch;
  logic       [  APB_DATA_W-1:0] exec_rdata;
  logic                          exec_err;
  logic       [      PACE_W-1:0] pace_hold_r;
  logic                          fb_rd_pending_r;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [TIER_W-1:0] wtier;

    dec_req       = '0;
    dec_req.write = write_r;
    dec_req.wdata = wdata_r;
    dec_err       = 1'b0;
    wtier         = wdata_r[8:4];

    if (addr_r[1:0] != 2'b00) begin
      dec_req.region = RGN_NONE;
    end else if (addr_r[19:8] == 12'h000) begin
      dec_req.region = RGN_GLOBAL;
      dec_req.word   = addr_r[7:2];
    end else if (addr_r[19:9] == 11'h008) begin
      dec_req.region = RGN_CLASS;
      dec_req.index  = FLOW_W'(addr_r[8:6]);
      dec_req.word   = WORD_W'(addr_r[5:2]);
    end else if (addr_r[19:9] == 11'h010) begin
      dec_req.region = RGN_CLASS_CNT;
      dec_req.index  = FLOW_W'(addr_r[8:6]);
      dec_req.word   = WORD_W'(addr_r[5:2]);
    end else if (addr_r[19:8] == 12'h030) begin
      dec_req.region = RGN_SRC_CNT;
      dec_req.index  = FLOW_W'(addr_r[7:6]);
      dec_req.word   = WORD_W'(addr_r[5:2]);
    end else if (addr_r[19:10] == 10'h010) begin
      dec_req.region = RGN_TIER;
      dec_req.index  = FLOW_W'(addr_r[9:2]);
    end else if (addr_r[19:17] == 3'b010) begin
      dec_req.region = RGN_FLOW;
      dec_req.index  = addr_r[16:3];
      dec_req.word   = WORD_W'(addr_r[2]);
    end else if (addr_r[19:17] == 3'b100) begin
      dec_req.region = RGN_FLOW_CNT;
      dec_req.index  = addr_r[16:3];
      dec_req.word   = WORD_W'(addr_r[2]);
    end else begin
      dec_req.region = RGN_NONE;
    end

    // Map holes, read-only words and table ranges
    unique case (dec_req.region)
      RGN_NONE: begin
        dec_err = 1'b1;
      end
      RGN_GLOBAL: begin
        unique case (dec_req.word)
          G_ID, G_STATUS, G_ECC_CORR, G_FREE_CELLS, G_SHARED_USED, G_TIME: begin
            dec_err = write_r;
          end
          G_IRQ_STATUS, G_IRQ_ENABLE, G_FLOW_COUNT, G_MTU, G_SHARED_CELLS, G_PORT_RATE,
          G_PORT_BURST: begin
            dec_err = 1'b0;
          end
          G_FLUSH_CTRL: begin
            dec_err = write_r && (32'(wdata_r[FLOW_W-1:0]) >= FLOWS);
          end
          default: begin
            if (global_read_only(dec_req.word)) begin
              dec_err = write_r;
            end else begin
              dec_err = !global_writable(dec_req.word);
            end
          end
        endcase
      end
      RGN_CLASS: begin
        if (dec_req.word > C_HDRM_USED) begin
          dec_err = 1'b1;
        end else if (dec_req.word >= C_OCC_CELLS) begin
          dec_err = write_r;
        end
      end
      RGN_CLASS_CNT: begin
        dec_err = write_r || (dec_req.word >= WORD_W'(2 * NUM_CLASS_CNT));
      end
      RGN_SRC_CNT: begin
        dec_err = write_r || (dec_req.word >= WORD_W'(2 * NUM_SRC_CNT));
      end
      RGN_TIER: begin
        dec_err = (32'(dec_req.index[TIER_W-1:0]) >= TIERS);
      end
      RGN_FLOW: begin
        dec_err = (32'(dec_req.index) >= FLOWS) ||
                  (write_r && !dec_req.word[0] && (32'(wtier) >= TIERS));
      end
      RGN_FLOW_CNT: begin
        dec_err = write_r || (32'(dec_req.index) >= FLOWS);
      end
      default: begin
        dec_err = 1'b1;
      end
    endcase

    if (write_r && strb_r != STRB_ALL) begin
      dec_err = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Access sequencing
  // ---------------------------------------------------------------------------
  assign capture   = (state_r == ST_IDLE) && i_apb_psel && i_apb_penable;
  assign flow_wait = !i_init_done;

  // Execute step, from the decoded access
  always_comb begin
    exec_simple = 1'b0;
    exec_cfg    = 1'b0;
    exec_cnt    = 1'b0;
    exec_hold   = 1'b0;
    exec_latch  = 1'b0;
    exec_rdata  = '0;
    exec_err    = 1'b0;

    if (dec_err_r) begin
      exec_simple = 1'b1;
      exec_err    = 1'b1;
    end else begin
      unique case (req_r.region)
        RGN_GLOBAL, RGN_CLASS, RGN_TIER: begin
          exec_simple = 1'b1;
          exec_rdata  = i_reg_rdata;
          exec_err    = i_reg_err;
        end
        RGN_CLASS_CNT, RGN_SRC_CNT: begin
          exec_simple = 1'b1;
          exec_latch  = !req_r.word[0];
          exec_rdata  = req_r.word[0] ? APB_DATA_W'(latch_r) : i_cnt_value[APB_DATA_W-1:0];
        end
        RGN_FLOW: begin
          if (!flow_wait) begin
            if (req_r.word[0] && req_r.write) begin
              exec_simple = 1'b1;
              exec_hold   = 1'b1;
            end else begin
              exec_cfg = 1'b1;
            end
          end
        end
        RGN_FLOW_CNT: begin
          if (!flow_wait) begin
            if (req_r.word[0]) begin
              exec_simple = 1'b1;
              exec_rdata  = APB_DATA_W'(latch_r);
            end else begin
              exec_cnt = 1'b1;
            end
          end
        end
        default: begin
          exec_simple = 1'b1;
          exec_err    = 1'b1;
        end
      endcase
    end
  end

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (capture) begin
          state_nxt = ST_DECODE;
        end
      end
      ST_DECODE: begin
        state_nxt = ST_EXEC;
      end
      ST_EXEC: begin
        if (exec_simple) begin
          state_nxt = ST_RESP;
        end else if (exec_cfg) begin
          state_nxt = ST_CFG;
        end else if (exec_cnt) begin
          state_nxt = ST_CNT;
        end
      end
      ST_CFG: begin
        if (i_cfg_done) begin
          state_nxt = ST_RESP;
        end
      end
      ST_CNT: begin
        if (i_fb_rd_resp_valid) begin
          state_nxt = ST_RESP;
        end
      end
      ST_RESP: begin
        state_nxt = ST_IDLE;
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      pslverr_r       <= 1'b0;
      latch_r         <= '0;
      pace_hold_r     <= '0;
      fb_rd_pending_r <= 1'b0;
    end else begin
      state_r <= state_nxt;

      if (state_r == ST_EXEC && exec_simple) begin
        pslverr_r <= exec_err;
      end else if (state_r == ST_CFG || state_r == ST_CNT) begin
        pslverr_r <= 1'b0;
      end

      if (state_r == ST_EXEC && exec_latch) begin
        latch_r <= i_cnt_value[CNT_W-1:APB_DATA_W];
      end else if (state_r == ST_CNT && i_fb_rd_resp_valid) begin
        latch_r <= i_fb_rd_value[CNT_W-1:APB_DATA_W];
      end

      if (state_r == ST_EXEC && exec_hold) begin
        pace_hold_r <= req_r.wdata[PACE_W-1:0];
      end

      if (o_fb_rd_valid && i_fb_rd_ready) begin
        fb_rd_pending_r <= 1'b1;
      end else if (i_fb_rd_resp_valid) begin
        fb_rd_pending_r <= 1'b0;
      end
    end
  end

  // Access data path
  always_ff @(posedge i_clk) begin
    if (capture) begin
      addr_r  <= i_apb_paddr;
      write_r <= i_apb_pwrite;
      wdata_r <= i_apb_pwdata;
      strb_r  <= i_apb_pstrb;
    end

    if (state_r == ST_DECODE) begin
      req_r     <= dec_req;
      dec_err_r <= dec_err;
    end

    if (state_r == ST_EXEC && exec_simple) begin
      prdata_r <= (req_r.write || exec_err) ? '0 : exec_rdata;
    end else if (state_r == ST_CFG && i_cfg_done) begin
      prdata_r <= '0;
      if (!req_r.write) begin
        if (req_r.word[0]) begin
          prdata_r[PACE_W-1:0] <= i_cfg_rdata.pace_interval;
        end else begin
          prdata_r[0]              <= i_cfg_rdata.valid;
          prdata_r[3:1]            <= i_cfg_rdata.cls;
          prdata_r[8:4]            <= i_cfg_rdata.tier;
          prdata_r[FLOW_CFG_FLUSH] <= i_cfg_rdata.flushing;
        end
      end
    end else if (state_r == ST_CNT && i_fb_rd_resp_valid) begin
      prdata_r <= i_fb_rd_value[APB_DATA_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // PREADY is gated by the reset input so that it is low in every reset cycle.
  assign o_apb_pready = i_rst_n && (state_r == ST_RESP);
  assign o_apb_prdata = prdata_r;
  assign o_apb_pslverr = (state_r == ST_RESP) && pslverr_r;

  assign o_req = req_r;

  // The weight table sits in the rank unit and registers its read, so it is
  // given the list from the captured address, a cycle before the execute step.
  assign o_weight_rd_list = addr_r[LIST_W+1:2];
  assign o_reg_valid   = (state_r == ST_EXEC) && !dec_err_r &&
                         (req_r.region inside {RGN_GLOBAL, RGN_CLASS, RGN_TIER});

  // Flow table operation
  always_comb begin
    o_cfg_req_valid              = (state_r == ST_CFG);
    o_cfg_req_op                 = req_r.write ? CFG_WRITE : CFG_READ;
    o_cfg_req_flow               = req_r.index;
    o_cfg_req_data               = '0;
    o_cfg_req_data.valid         = req_r.wdata[0];
    o_cfg_req_data.cls           = req_r.wdata[3:1];
    o_cfg_req_data.tier          = req_r.wdata[8:4];
    o_cfg_req_data.pace_interval = pace_hold_r;
  end

  assign o_fb_rd_valid = (state_r == ST_CNT) && !fb_rd_pending_r;
  assign o_fb_rd_flow  = req_r.index;

  // ---------------------------------------------------------------------------
  // Error counters, memory error and audit words
  // ---------------------------------------------------------------------------
  function automatic logic global_read_only(input logic [WORD_W-1:0] word);
    return (word > G_ERR_BASE && word < G_ERR_BASE + WORD_W'(NUM_ERR))
        || (word == G_ECC_FATAL) || (word == G_AUDIT_COUNT) || (word == G_AUDIT_FREE)
        || (word == G_AUDIT_OWNED) || (word == G_AUDIT_CHARGED);
  endfunction

  function automatic logic global_writable(input logic [WORD_W-1:0] word);
    return (word == G_ECC_INJECT) || (word == G_ECC_CORR_CAPT) || (word == G_ECC_FATAL_CAPT)
        || (word == G_AUDIT_CTRL) || (word == G_AUDIT_STATUS) || (word == G_AUDIT_CELL);
  endfunction

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  ap_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && i_apb_penable && !o_apb_pready |=> i_apb_psel && i_apb_penable);
  ap_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && i_apb_penable && !o_apb_pready |=>
      $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && (!i_apb_pwrite || ($stable(
      i_apb_pwdata
  ) && $stable(
      i_apb_pstrb
  ))));
  ap_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture |-> !o_apb_pready);
  ap_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_apb_pready |-> i_apb_psel && i_apb_penable);
  ap_cfg_done_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg_done |-> state_r == ST_CFG);
  ap_fb_resp_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fb_rd_resp_valid |-> fb_rd_pending_r);
`endif

endmodule
