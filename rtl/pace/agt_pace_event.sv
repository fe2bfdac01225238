// =============================================================================
// agt_pace_event.sv : flow event pipeline and pace tables
// =============================================================================

module agt_pace_event
  import agt_pkg::*;
  import agt_pace_pkg::*;
#(
    parameter  int unsigned FLOWS   = 16384,
    parameter  int unsigned SCRUB_W = 17,
    localparam int unsigned FIDX_W  = $clog2(FLOWS)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [TIME_W-1:0] i_now,
    output logic              o_init_done,

    // Flow events
    input  logic     i_fev_valid,
    input  flow_ev_t i_fev,
    output logic     o_fev_ready,

    // Flows due now, to rank
    output logic      o_direct_valid,
    output rank_req_t o_direct,
    input  logic      i_direct_ready,

    // Flows to file in the wheel
    output logic      o_file_valid,
    output rank_req_t o_file,
    input  logic      i_file_ready,

    // Head record write
    output logic                   o_head_we,
    output logic      [FIDX_W-1:0] o_head_waddr,
    output head_rec_t              o_head_wdata,

    // Configuration
    input  logic      i_cfg_valid,
    input  cfg_req_t  i_cfg,
    output logic      o_cfg_ack,
    output flow_cfg_t o_cfg_rdata
);

  localparam int unsigned IN_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 6;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned REC_W = $bits(time_rec_t);
  localparam logic [PACE_FRAC_W-1:0] FRAC_ZERO = '0;

  typedef enum logic [2:0] {
    CFG_IDLE,
    CFG_ACCESS,
    CFG_READ_DATA,
    CFG_ACK
  } cfg_state_e;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                            init_busy_r;
  logic                            init_done_r;
  logic          [     FIDX_W-1:0] init_ptr_r;

  cfg_state_e                      cfg_state_r;
  cfg_op_e                         cfg_op_r;
  logic          [     FIDX_W-1:0] cfg_flow_r;
  logic          [     PACE_W-1:0] cfg_interval_r;
  logic                            cfg_ack_r;
  flow_cfg_t                       cfg_rdata_r;

  logic                            in_valid;
  flow_ev_t                        in_ev;
  logic                            accept;
  logic                            stall;
  logic                            cfg_grant;
  logic                            scrub_grant;
  logic                            scrub_want;
  logic                            scrub_force;
  logic          [     FIDX_W-1:0] scrub_flow;
  logic                            scrub_wr_valid;
  logic          [     FIDX_W-1:0] scrub_wr_flow;
  time_rec_t                       scrub_wr_rec;
  logic                            scrub_wr_grant;
  logic          [     TIME_W-1:0] scrub_now;

  logic                            rd_en;
  logic          [     FIDX_W-1:0] rd_flow;
  logic          [     PACE_W-1:0] interval_rdata;
  time_rec_t                       rec_rdata;
  logic                            interval_we;
  logic          [     FIDX_W-1:0] interval_waddr;
  logic          [     PACE_W-1:0] interval_wdata;
  logic                            rec_we;
  logic          [     FIDX_W-1:0] rec_waddr;
  time_rec_t                       rec_wdata;
  logic                            wr_last_valid_r;
  logic          [     FIDX_W-1:0] wr_last_flow_r;
  time_rec_t                       wr_last_rec_r;

  // Lookup stage
  logic                            look_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The departed length is not needed, because spans are taken at the head.
  flow_ev_t                        look_ev_r;
  /* verilator lint_on UNUSEDSIGNAL */
  time_rec_t                       look_rec;
  logic                            look_rec_later;
  logic          [     TIME_W-1:0] look_arrival;
  logic          [  ELIG_FX_W-1:0] look_base;

  // Update stage
  logic                            upd_valid_r;
  flow_ev_kind_e                   upd_kind_r;
  logic          [     FIDX_W-1:0] upd_flow_r;
  logic          [      LEN_W-1:0] upd_len_r;
  logic          [     TIME_W-1:0] upd_arrival_r;
  logic                            upd_paced_r;
  logic                            upd_write;
  logic          [  ELIG_FX_W-1:0] upd_base_r;
  logic          [PACE_SPAN_W-1:0] upd_span_r;
  logic          [  ELIG_FX_W-1:0] upd_next;

  // Route stage
  logic                            route_valid_r;
  logic          [     FIDX_W-1:0] route_flow_r;
  logic          [      LEN_W-1:0] route_len_r;
  logic          [     TIME_W-1:0] route_arrival_r;
  logic                            route_paced_r;
  logic          [     TIME_W-1:0] route_elig_r;
  logic                            route_wait;
  rank_req_t                       route_req;

  logic          [  OUT_CNT_W-1:0] direct_count;
  logic          [  OUT_CNT_W-1:0] file_count;
  logic                            direct_wr_ready;
  logic                            file_wr_ready;
  logic                            room;
  logic          [            2:0] in_count_unused;
  logic                            in_wr_ready;

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_done_r <= 1'b0;
      init_ptr_r  <= '0;
    end else if (init_busy_r) begin
      init_ptr_r <= init_ptr_r + FIDX_W'(1);
      if (32'(init_ptr_r) == FLOWS - 1) begin
        init_busy_r <= 1'b0;
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------------
  // Event queue
  // ---------------------------------------------------------------------------
  agt_fifo #(
      .T    (flow_ev_t),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_fev_valid && init_done_r),
      .o_wr_ready(in_wr_ready),
      .i_wr_data (i_fev),
      .o_rd_valid(in_valid),
      .i_rd_ready(accept),
      .o_rd_data (in_ev),
      .o_count   (in_count_unused)
  );

  assign o_fev_ready = in_wr_ready && init_done_r;

  // ---------------------------------------------------------------------------
  // Read slot
  // ---------------------------------------------------------------------------
  // Priority: hazard re-read, configuration, event, scrubber.
  assign stall = look_valid_r && upd_valid_r && (FIDX_W'(look_ev_r.flow) == upd_flow_r);
  assign room        = ((32'(direct_count) + 32'(look_valid_r) + 32'(upd_valid_r)
                         + 32'(route_valid_r)) < OUT_DEPTH)
                       && ((32'(file_count) + 32'(look_valid_r) + 32'(upd_valid_r)
                           + 32'(route_valid_r)) < OUT_DEPTH);
  assign accept      = in_valid && init_done_r && !stall && (cfg_state_r != CFG_ACCESS)
                       && !scrub_force && room;
  assign cfg_grant = init_done_r && !stall && (cfg_state_r == CFG_ACCESS);
  assign scrub_grant = init_done_r && !stall && !cfg_grant && !accept && scrub_want;

  always_comb begin
    rd_en   = 1'b1;
    rd_flow = scrub_flow;
    if (stall) begin
      rd_flow = FIDX_W'(look_ev_r.flow);
    end else if (cfg_grant) begin
      rd_flow = cfg_flow_r;
    end else if (accept) begin
      rd_flow = FIDX_W'(in_ev.flow);
    end else if (!scrub_grant) begin
      rd_en = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------
  logic [REC_W-1:0] rec_rdata_raw;

  agt_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(PACE_W)
  ) u_interval_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (rd_en),
      .i_raddr(rd_flow),
      .o_rdata(interval_rdata),
      .i_we   (interval_we),
      .i_waddr(interval_waddr),
      .i_wdata(interval_wdata)
  );

  agt_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(REC_W)
  ) u_time_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (rd_en),
      .i_raddr(rd_flow),
      .o_rdata(rec_rdata_raw),
      .i_we   (rec_we),
      .i_waddr(rec_waddr),
      .i_wdata(rec_wdata)
  );

  assign rec_rdata = time_rec_t'(rec_rdata_raw);

  // Pace table writes
  always_comb begin
    interval_we    = 1'b0;
    interval_waddr = cfg_flow_r;
    interval_wdata = cfg_interval_r;
    if (init_busy_r) begin
      interval_we    = 1'b1;
      interval_waddr = init_ptr_r;
      interval_wdata = '0;
    end else if (cfg_grant && (cfg_op_r == CFG_WRITE)) begin
      interval_we = 1'b1;
    end
  end

  // Record writes: sweep, event, scrubber
  always_comb begin
    rec_we         = 1'b1;
    rec_waddr      = upd_flow_r;
    rec_wdata      = '0;
    scrub_wr_grant = 1'b0;
    if (init_busy_r) begin
      rec_waddr = init_ptr_r;
    end else if (upd_write) begin
      rec_wdata.elig  = upd_next[ELIG_FX_W-1-:TIME_W];
      rec_wdata.frac  = upd_next[PACE_FRAC_W-1:0];
      rec_wdata.valid = 1'b1;
    end else if (scrub_wr_valid) begin
      rec_waddr      = scrub_wr_flow;
      rec_wdata      = scrub_wr_rec;
      scrub_wr_grant = 1'b1;
    end else begin
      rec_we = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_last_valid_r <= 1'b0;
    end else begin
      wr_last_valid_r <= rec_we;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_last_flow_r <= rec_waddr;
    wr_last_rec_r  <= rec_wdata;
  end

  // A record is marked stale only once it lies SCRUB_AGE cycles in the past,
  // because a recent earliest time still spaces the next head.
  assign scrub_now = i_now - TIME_W'(SCRUB_AGE);

  agt_scrub #(
      .FLOWS    (FLOWS),
      .SCRUB_W  (SCRUB_W),
      .REC_W    ($bits(time_rec_t)),
      .STAMP_W  (TIME_W),
      .MIN_AGE  (0),
      .KEEP_MASK('0)
  ) u_scrub (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_enable   (init_done_r),
      .o_want     (scrub_want),
      .o_force    (scrub_force),
      .o_rd_flow  (scrub_flow),
      .i_rd_grant (scrub_grant),
      .i_rd_rec   (rec_rdata),
      .i_rd_valid (rec_rdata.valid),
      .i_rd_stamp (rec_rdata.elig),
      .i_cur_stamp(scrub_now),
      .i_upd_wr   (upd_write),
      .i_upd_flow (upd_flow_r),
      .o_wr_valid (scrub_wr_valid),
      .o_wr_flow  (scrub_wr_flow),
      .o_wr_rec   (scrub_wr_rec),
      .i_wr_grant (scrub_wr_grant)
  );

  // ---------------------------------------------------------------------------
  // Lookup stage: eligible time and span of the new head
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r <= 1'b0;
    end else if (!stall) begin
      look_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      look_ev_r <= in_ev;
    end
  end

  // The read misses a write made in its own cycle, so that write is forwarded.
  always_comb begin
    look_rec = rec_rdata;
    if (wr_last_valid_r && (wr_last_flow_r == FIDX_W'(look_ev_r.flow))) begin
      look_rec = wr_last_rec_r;
    end
  end

  // The record holds the earliest time for the flow's next head, so the new
  // head is due at that time or at its own arrival, whichever is later.
  assign look_arrival = look_ev_r.head_arrival;
  assign look_rec_later = look_rec.valid && !serial_lt(look_rec.elig, look_arrival);
  assign look_base = look_rec_later ? {look_rec.elig, look_rec.frac} : {look_arrival, FRAC_ZERO};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
    end else begin
      upd_valid_r <= look_valid_r && !stall;
    end
  end

  always_ff @(posedge i_clk) begin
    upd_kind_r    <= look_ev_r.kind;
    upd_flow_r    <= FIDX_W'(look_ev_r.flow);
    upd_len_r     <= look_ev_r.head_len;
    upd_arrival_r <= look_arrival;
    upd_paced_r   <= (interval_rdata != '0);
    upd_base_r    <= look_base;
    upd_span_r    <= PACE_SPAN_W'(look_ev_r.head_len) * PACE_SPAN_W'(interval_rdata);
  end

  // ---------------------------------------------------------------------------
  // Update stage: earliest time for the head after this one
  // ---------------------------------------------------------------------------
  // An IDLE event changes nothing, because the departed head already left its
  // successor's earliest time in the record.
  assign upd_write = upd_valid_r && (upd_kind_r != FEV_IDLE);
  assign upd_next  = upd_base_r + ELIG_FX_W'(upd_span_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      route_valid_r <= 1'b0;
    end else begin
      route_valid_r <= upd_write;
    end
  end

  always_ff @(posedge i_clk) begin
    route_flow_r    <= upd_flow_r;
    route_len_r     <= upd_len_r;
    route_arrival_r <= upd_arrival_r;
    route_paced_r   <= upd_paced_r;
    route_elig_r    <= upd_base_r[ELIG_FX_W-1-:TIME_W];
  end

  // ---------------------------------------------------------------------------
  // Route stage: rank now or wait in the wheel
  // ---------------------------------------------------------------------------
  assign route_wait         = route_paced_r && serial_lt(i_now, route_elig_r);
  assign route_req.flow     = FLOW_W'(route_flow_r);
  assign route_req.len      = route_len_r;
  assign route_req.arrival  = route_arrival_r;
  assign route_req.eligible = route_elig_r;

  agt_fifo #(
      .T    (rank_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_direct_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(route_valid_r && !route_wait),
      .o_wr_ready(direct_wr_ready),
      .i_wr_data (route_req),
      .o_rd_valid(o_direct_valid),
      .i_rd_ready(i_direct_ready),
      .o_rd_data (o_direct),
      .o_count   (direct_count)
  );

  agt_fifo #(
      .T    (rank_req_t),
      .DEPTH(OUT_DEPTH)
  ) u_file_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(route_valid_r && route_wait),
      .o_wr_ready(file_wr_ready),
      .i_wr_data (route_req),
      .o_rd_valid(o_file_valid),
      .i_rd_ready(i_file_ready),
      .o_rd_data (o_file),
      .o_count   (file_count)
  );

  // Waiting flows keep length, arrival and eligible time for their release
  assign o_head_we            = route_valid_r && route_wait;
  assign o_head_waddr         = route_flow_r;
  assign o_head_wdata.len     = route_len_r;
  assign o_head_wdata.arrival = route_arrival_r;
  assign o_head_wdata.elig    = route_elig_r;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_state_r <= CFG_IDLE;
      cfg_ack_r   <= 1'b0;
    end else begin
      cfg_ack_r <= 1'b0;
      unique case (cfg_state_r)
        CFG_IDLE: begin
          if (i_cfg_valid) begin
            if ((i_cfg.op == CFG_WRITE) || (i_cfg.op == CFG_READ)) begin
              cfg_state_r <= CFG_ACCESS;
            end else begin
              cfg_ack_r <= 1'b1;
            end
          end
        end
        CFG_ACCESS: begin
          if (cfg_grant) begin
            cfg_state_r <= (cfg_op_r == CFG_READ) ? CFG_READ_DATA : CFG_ACK;
          end
        end
        CFG_READ_DATA: begin
          cfg_state_r <= CFG_ACK;
        end
        CFG_ACK: begin
          cfg_ack_r   <= 1'b1;
          cfg_state_r <= CFG_IDLE;
        end
        default: cfg_state_r <= CFG_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if ((cfg_state_r == CFG_IDLE) && i_cfg_valid) begin
      cfg_op_r       <= i_cfg.op;
      cfg_flow_r     <= FIDX_W'(i_cfg.flow);
      cfg_interval_r <= i_cfg.data.pace_interval;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_rdata_r <= '0;
    end else if (cfg_state_r == CFG_READ_DATA) begin
      cfg_rdata_r               <= '0;
      cfg_rdata_r.pace_interval <= interval_rdata;
    end
  end

  assign o_cfg_ack   = cfg_ack_r;
  assign o_cfg_rdata = cfg_rdata_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_fev_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fev_valid && !o_fev_ready |=> i_fev_valid && $stable(
      i_fev
  ));
  ap_direct_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    route_valid_r && !route_wait |-> direct_wr_ready);
  ap_file_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    route_valid_r && route_wait |-> file_wr_ready);
  ap_stall_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall |=> !stall);
  ap_flow_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (32'(in_ev.flow) < FLOWS));
  ap_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_ack |=> !o_cfg_ack);
`endif

endmodule
