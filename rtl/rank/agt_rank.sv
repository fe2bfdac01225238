// =============================================================================
// agt_rank.sv : virtual time, flow tags and rank programs
// =============================================================================

module agt_rank
  import agt_pkg::*;
  import agt_rank_pkg::*;
#(
    parameter int unsigned FLOWS   = 16384,
    parameter int unsigned TIERS   = 32,
    parameter int unsigned SCRUB_W = 17
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [TIME_W-1:0] i_now,
    output logic              o_init_done,

    // Requests from pacing
    input  logic      i_req_valid,
    input  rank_req_t i_req,
    output logic      o_req_ready,

    // Appends to the tier lists
    output logic      o_app_valid,
    output tier_app_t o_app,
    input  logic      i_app_ready,

    // Decisions, dequeue results and packet starts, for virtual time
    input logic    i_pop_ev_valid,
    input pop_ev_t i_pop_ev,
    input logic    i_refund_valid,
    input logic    i_refund_empty,
    input logic    i_pkt_start,

    // Virtual time of every class, for the PIFO window
    output logic [NUM_CLASS-1:0][VALUE_W-1:0] o_vtime,

    // Configuration
    input  class_cfg_t [NUM_CLASS-1:0] i_class_cfg,
    input  logic                       i_cfg_valid,
    input  cfg_req_t                   i_cfg,
    output logic                       o_cfg_ack,
    output flow_cfg_t                  o_cfg_rdata,

    // Inverse weight table access
    input  logic                i_weight_wr_valid,
    input  logic [  LIST_W-1:0] i_weight_wr_list,
    input  logic [WEIGHT_W-1:0] i_weight_wr_value,
    input  logic [  LIST_W-1:0] i_weight_rd_list,
    output logic [WEIGHT_W-1:0] o_weight_rd_value,

    // Classes with a flow being ranked
    output logic [NUM_CLASS-1:0] o_class_busy
);

  localparam int unsigned FIDX_W = $clog2(FLOWS);
  localparam int unsigned SCHED_W = $bits(flow_sched_t);
  localparam int unsigned REC_W = $bits(tag_rec_t);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    CFG_IDLE,
    CFG_ACCESS,
    CFG_READ_DATA,
    CFG_UPDATE,
    CFG_CLEAR,
    CFG_ACK
  } cfg_state_e;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Initialization
  logic                                     init_busy_r;
  logic                                     init_done_r;
  logic        [   FIDX_W-1:0]              init_ptr_r;

  // Configuration
  cfg_state_e                               cfg_state_r;
  cfg_op_e                                  cfg_op_r;
  logic        [   FIDX_W-1:0]              cfg_flow_r;
  flow_sched_t                              cfg_sched_r;
  logic                                     cfg_ack_r;
  flow_cfg_t                                cfg_rdata_r;

  // Memory ports
  logic                                     rd_en;
  logic        [   FIDX_W-1:0]              rd_flow;
  flow_sched_t                              sched_rdata;
  tag_rec_t                                 tag_rdata;
  logic                                     sched_we;
  logic        [   FIDX_W-1:0]              sched_waddr;
  flow_sched_t                              sched_wdata;
  logic                                     tag_we;
  logic        [   FIDX_W-1:0]              tag_waddr;
  tag_rec_t                                 tag_wdata;
  logic                                     wr_last_valid_r;
  logic        [   FIDX_W-1:0]              wr_last_flow_r;
  tag_rec_t                                 wr_last_rec_r;

  // Read slot owners
  logic                                     accept;
  logic                                     stall;
  logic                                     cfg_grant;
  logic                                     scrub_grant;
  logic                                     scrub_want;
  logic                                     scrub_force;
  logic        [   FIDX_W-1:0]              scrub_flow;
  logic                                     scrub_wr_valid;
  logic        [   FIDX_W-1:0]              scrub_wr_flow;
  tag_rec_t                                 scrub_wr_rec;
  logic                                     scrub_wr_grant;
  logic                                     cfg_clear_grant;

  // Virtual time
  logic        [NUM_CLASS-1:0][VALUE_W-1:0] vtime;
  logic        [NUM_CLASS-1:0][  LAP_W-1:0] lap;
  logic                                     move_valid;
  logic        [  CLASS_W-1:0]              move_cls;
  logic                                     move_lap;
  logic        [NUM_CLASS-1:0][VALUE_W-1:0] vtime_at;

  // Lookup stage
  logic                                     look_valid_r;
  rank_req_t                                look_req_r;
  tag_rec_t                                 look_rec;
  logic        [   LIST_W-1:0]              look_list;
  logic        [  VALUE_W-1:0]              look_vtime;
  logic        [    LAP_W-1:0]              look_lap;
  logic        [    LAP_W-1:0]              look_lap_diff;
  logic                                     look_behind;
  logic                                     look_ahead;
  logic                                     look_use_prev;
  logic        [NUM_CLASS-1:0][VALUE_W-1:0] lead_vtime;
  logic        [NUM_CLASS-1:0][  LAP_W-1:0] lead_lap;
  logic                                     look_laps_ahead;
  logic                                     look_far;

  // Tag stage
  logic                                     tag_valid_r;
  logic        [   FIDX_W-1:0]              tag_flow_r;
  logic        [    LEN_W-1:0]              tag_len_r;
  logic        [   TIME_W-1:0]              tag_arrival_r;
  logic        [   TIME_W-1:0]              tag_eligible_r;
  logic        [   LIST_W-1:0]              tag_list_r;
  rank_prog_e                               tag_prog;
  logic        [  VALUE_W-1:0]              tag_const;
  logic                                     tag_use_prev_r;
  logic        [  VALUE_W-1:0]              tag_prev_r;
  logic        [    LAP_W-1:0]              tag_prev_lap_r;
  logic        [  VALUE_W-1:0]              tag_vtime_r;
  logic        [    LAP_W-1:0]              tag_vlap_r;
  logic                                     tag_far_r;
  logic        [  VALUE_W-1:0]              tag_lead_r;
  logic        [    LAP_W-1:0]              tag_lead_lap_r;
  logic                                     tag_take_prev;
  logic        [  VALUE_W-1:0]              tag_prev_capped;
  logic        [    LAP_W-1:0]              tag_prev_capped_lap;
  logic        [  VALUE_W-1:0]              tag_start;
  logic        [    LAP_W-1:0]              tag_start_lap;
  logic        [   SPAN_W-1:0]              tag_span_r;
  logic        [  VALUE_W-1:0]              tag_finish_prev;
  logic        [  VALUE_W-1:0]              tag_finish_vtime;
  logic        [    LAP_W-1:0]              tag_finish_prev_lap;
  logic        [    LAP_W-1:0]              tag_finish_vtime_lap;
  logic        [  VALUE_W-1:0]              tag_finish;
  logic        [    LAP_W-1:0]              tag_finish_lap;
  tier_app_t                                tag_app;

  // Output queue
  logic                                     out_wr_ready;
  logic        [OUT_CNT_W-1:0]              out_count;
  logic                                     out_room;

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
  // Read slot
  // ---------------------------------------------------------------------------
  // Priority: hazard re-read, configuration, request, scrubber.
  assign stall = look_valid_r && tag_valid_r && (FIDX_W'(look_req_r.flow) == tag_flow_r);
  assign out_room = (32'(out_count) + 32'(look_valid_r) + 32'(tag_valid_r)) < OUT_DEPTH;
  // A request read in CFG_UPDATE would see the flow's old class and write its
  // tag record back after the CFG_CLEAR of the next cycle, so requests also
  // wait out CFG_UPDATE.
  assign o_req_ready = init_done_r && !stall && (cfg_state_r != CFG_ACCESS)
                       && (cfg_state_r != CFG_UPDATE) && !scrub_force && out_room;
  assign accept = i_req_valid && o_req_ready;
  assign cfg_grant = init_done_r && !stall && (cfg_state_r == CFG_ACCESS);
  assign scrub_grant = init_done_r && !stall && !cfg_grant && !accept && scrub_want;

  always_comb begin
    rd_en   = 1'b1;
    rd_flow = scrub_flow;
    if (stall) begin
      rd_flow = FIDX_W'(look_req_r.flow);
    end else if (cfg_grant) begin
      rd_flow = cfg_flow_r;
    end else if (accept) begin
      rd_flow = FIDX_W'(i_req.flow);
    end else if (!scrub_grant) begin
      rd_en = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------
  logic [SCHED_W-1:0] sched_rdata_raw;
  logic [  REC_W-1:0] tag_rdata_raw;

  agt_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(SCHED_W)
  ) u_sched_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (rd_en),
      .i_raddr(rd_flow),
      .o_rdata(sched_rdata_raw),
      .i_we   (sched_we),
      .i_waddr(sched_waddr),
      .i_wdata(sched_wdata)
  );

  agt_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(REC_W)
  ) u_tag_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (rd_en),
      .i_raddr(rd_flow),
      .o_rdata(tag_rdata_raw),
      .i_we   (tag_we),
      .i_waddr(tag_waddr),
      .i_wdata(tag_wdata)
  );

  assign sched_rdata = flow_sched_t'(sched_rdata_raw);
  assign tag_rdata   = tag_rec_t'(tag_rdata_raw);

  // Flow table writes
  always_comb begin
    sched_we    = 1'b0;
    sched_waddr = cfg_flow_r;
    sched_wdata = cfg_sched_r;
    if (init_busy_r) begin
      sched_we    = 1'b1;
      sched_waddr = init_ptr_r;
      sched_wdata = '0;
    end else if (cfg_state_r == CFG_UPDATE) begin
      sched_we = 1'b1;
    end
  end

  // Tag writes: sweep, append, configuration clear, scrubber
  always_comb begin
    tag_we          = 1'b1;
    tag_waddr       = tag_flow_r;
    tag_wdata       = '0;
    cfg_clear_grant = 1'b0;
    scrub_wr_grant  = 1'b0;
    if (init_busy_r) begin
      tag_waddr = init_ptr_r;
    end else if (tag_valid_r) begin
      tag_wdata.finish = tag_finish;
      tag_wdata.lap    = tag_finish_lap;
      tag_wdata.valid  = 1'b1;
    end else if (cfg_state_r == CFG_CLEAR) begin
      tag_waddr       = cfg_flow_r;
      cfg_clear_grant = 1'b1;
    end else if (scrub_wr_valid) begin
      tag_waddr      = scrub_wr_flow;
      tag_wdata      = scrub_wr_rec;
      scrub_wr_grant = 1'b1;
    end else begin
      tag_we = 1'b0;
    end
  end

  // Last write, for the read issued in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_last_valid_r <= 1'b0;
    end else begin
      wr_last_valid_r <= tag_we;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_last_flow_r <= tag_waddr;
    wr_last_rec_r  <= tag_wdata;
  end

  // ---------------------------------------------------------------------------
  // Inverse weights
  // ---------------------------------------------------------------------------
  logic [MAX_LISTS-1:0][WEIGHT_W-1:0] inv_weight;
  logic [ WEIGHT_W-1:0]               pop_weight;

  agt_rank_weights #(
      .TIERS(TIERS)
  ) u_weights (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (i_weight_wr_valid),
      .i_wr_list   (i_weight_wr_list),
      .i_wr_value  (i_weight_wr_value),
      .i_rd_list   (i_weight_rd_list),
      .o_rd_value  (o_weight_rd_value),
      .i_pop_list  (i_pop_ev.list),
      .o_pop_value (pop_weight),
      .o_inv_weight(inv_weight)
  );

  // ---------------------------------------------------------------------------
  // Virtual time and scrubber
  // ---------------------------------------------------------------------------
  agt_rank_vtime u_vtime (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pop_ev_valid(i_pop_ev_valid),
      .i_pop_ev      (i_pop_ev),
      .i_refund_valid(i_refund_valid),
      .i_refund_empty(i_refund_empty),
      .i_pkt_start   (i_pkt_start),
      .i_class_cfg   (i_class_cfg),
      .i_pop_weight  (pop_weight),
      .o_vtime       (vtime),
      .o_lap         (lap),
      .o_move_valid  (move_valid),
      .o_move_cls    (move_cls),
      .o_move_lap    (move_lap)
  );

  assign o_vtime = vtime;

  // Virtual time of the time cycle of the request in the lookup stage. The
  // eligible time serves as the time cycle, because pacing sets it to the
  // arrival time for a flow without pacing.
  agt_rank_vhist u_vhist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_now        (i_now),
      .i_vtime      (vtime),
      .i_move_valid (move_valid),
      .i_move_cls   (move_cls),
      .i_move_lap   (move_lap),
      .i_accept     (accept),
      .i_accept_time(i_req.eligible),
      .i_stall      (stall),
      .i_stall_addr (look_req_r.eligible[HIST_ADDR_W-1:0]),
      .o_vtime      (vtime_at)
  );

  // A record two or more laps behind its class is cleared.
  agt_scrub #(
      .FLOWS    (FLOWS),
      .SCRUB_W  (SCRUB_W),
      .REC_W    ($bits(tag_rec_t)),
      .STAMP_W  (LAP_W),
      .MIN_AGE  (2),
      .KEEP_MASK(tag_rec_t'{finish: '1, lap: '1, valid: 1'b0})
  ) u_scrub (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_enable   (init_done_r),
      .o_want     (scrub_want),
      .o_force    (scrub_force),
      .o_rd_flow  (scrub_flow),
      .i_rd_grant (scrub_grant),
      .i_rd_rec   (tag_rdata),
      .i_rd_valid (tag_rdata.valid),
      .i_rd_stamp (tag_rdata.lap),
      .i_cur_stamp(lap[sched_rdata.cls]),
      .i_upd_wr   (tag_valid_r),
      .i_upd_flow (tag_flow_r),
      .o_wr_valid (scrub_wr_valid),
      .o_wr_flow  (scrub_wr_flow),
      .o_wr_rec   (scrub_wr_rec),
      .i_wr_grant (scrub_wr_grant)
  );

  // ---------------------------------------------------------------------------
  // Lookup stage: start tag compare and span multiply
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
      look_req_r <= i_req;
    end
  end

  // The read misses a write made in its own cycle, so that write is forwarded.
  always_comb begin
    look_rec = tag_rdata;
    if (wr_last_valid_r && (wr_last_flow_r == FIDX_W'(look_req_r.flow))) begin
      look_rec = wr_last_rec_r;
    end
  end

  assign look_list     = {sched_rdata.cls, sched_rdata.tier};
  assign look_vtime    = vtime_at[sched_rdata.cls];
  assign look_lap      = lap[sched_rdata.cls];
  // The lap difference settles the order when it is outside {0, 1}, and the
  // serial compare is exact inside it. A time cycle taken from the history
  // is in the lap of V, so the lap count of V serves for it.
  assign look_lap_diff = look_lap - look_rec.lap;
  assign look_behind   = !look_lap_diff[LAP_W-1] && (look_lap_diff[LAP_W-2:1] != '0);
  assign look_ahead    = look_lap_diff[LAP_W-1] || serial_lt(look_vtime, look_rec.finish);
  assign look_use_prev = look_rec.valid && !look_behind && look_ahead;

  // Start tag limit against V of the lookup cycle, not of the time cycle.
  // V + START_LEAD is formed for every class before the class is known. A
  // lap difference below -1 puts F_prev more than 2^30 ahead, where the
  // serial compare can alias, so it is far ahead whatever that compare says.
  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      lead_vtime[cls] = vtime[cls] + VALUE_W'(START_LEAD);
      lead_lap[cls] = lap[cls] +
          lap_step(vtime[cls][VALUE_W-1-:QUARTER_W], lead_vtime[cls][VALUE_W-1-:QUARTER_W]);
    end
  end

  assign look_laps_ahead = look_lap_diff[LAP_W-1] && (look_lap_diff != '1);
  assign look_far = look_laps_ahead || serial_lt(lead_vtime[sched_rdata.cls], look_rec.finish);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= 1'b0;
    end else begin
      tag_valid_r <= look_valid_r && !stall;
    end
  end

  always_ff @(posedge i_clk) begin
    tag_flow_r     <= FIDX_W'(look_req_r.flow);
    tag_len_r      <= look_req_r.len;
    tag_arrival_r  <= look_req_r.arrival;
    tag_eligible_r <= look_req_r.eligible;
    tag_list_r     <= look_list;
    tag_use_prev_r <= look_use_prev;
    tag_prev_r     <= look_rec.finish;
    tag_prev_lap_r <= look_rec.lap;
    tag_vtime_r    <= look_vtime;
    tag_vlap_r     <= look_lap;
    tag_far_r      <= look_far;
    tag_lead_r     <= lead_vtime[sched_rdata.cls];
    tag_lead_lap_r <= lead_lap[sched_rdata.cls];
    tag_span_r     <= SPAN_W'(look_req_r.len) * SPAN_W'(inv_weight[look_list]);
  end

  // ---------------------------------------------------------------------------
  // Tag stage: finish tag and rank value
  // ---------------------------------------------------------------------------
  // The program is read one cycle after the class, when the class busy vector
  // already counts the flow, so that a class table write that finds the class
  // idle takes effect before the read.
  assign tag_prog = i_class_cfg[tag_list_r[LIST_W-1-:CLASS_W]].prog;
  assign tag_const = i_class_cfg[tag_list_r[LIST_W-1-:CLASS_W]].const_value;

  // Only a tag program starts at F_prev. V stands still under the others, so
  // their records stay within one L x INV_WEIGHT of V, and a class that
  // changes to a tag program finds no record laps ahead of V.
  assign tag_take_prev = tag_use_prev_r && is_tag_prog(tag_prog);

  // F_prev capped at V + START_LEAD
  assign tag_prev_capped = tag_far_r ? tag_lead_r : tag_prev_r;
  assign tag_prev_capped_lap = tag_far_r ? tag_lead_lap_r : tag_prev_lap_r;
  assign tag_start = tag_take_prev ? tag_prev_capped : tag_vtime_r;
  assign tag_start_lap = tag_take_prev ? tag_prev_capped_lap : tag_vlap_r;

  // Both finish tags are formed before the program select, which comes late
  // from the class table, so that the select is the last step to the tag
  // memory write data.
  assign tag_finish_prev = tag_prev_capped + VALUE_W'(tag_span_r);
  assign tag_finish_vtime = tag_vtime_r + VALUE_W'(tag_span_r);
  assign tag_finish_prev_lap = tag_prev_capped_lap + lap_step(
      tag_prev_capped[VALUE_W-1-:QUARTER_W], tag_finish_prev[VALUE_W-1-:QUARTER_W]
  );
  assign tag_finish_vtime_lap = tag_vlap_r + lap_step(
      tag_vtime_r[VALUE_W-1-:QUARTER_W], tag_finish_vtime[VALUE_W-1-:QUARTER_W]
  );
  assign tag_finish = tag_take_prev ? tag_finish_prev : tag_finish_vtime;
  assign tag_finish_lap = tag_take_prev ? tag_finish_prev_lap : tag_finish_vtime_lap;

  always_comb begin
    tag_app.list = tag_list_r;
    tag_app.flow = FLOW_W'(tag_flow_r);
    tag_app.len  = tag_len_r;
    unique case (tag_prog)
      RANK_START_TAG:  tag_app.value = tag_start;
      RANK_FINISH_TAG: tag_app.value = tag_finish;
      RANK_ARRIVAL:    tag_app.value = tag_arrival_r;
      RANK_PACING:     tag_app.value = tag_eligible_r;
      default:         tag_app.value = tag_const;
    endcase
  end

  agt_fifo #(
      .T    (tier_app_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(tag_valid_r),
      .o_wr_ready(out_wr_ready),
      .i_wr_data (tag_app),
      .o_rd_valid(o_app_valid),
      .i_rd_ready(i_app_ready),
      .o_rd_data (o_app),
      .o_count   (out_count)
  );

  // Classes in flight from the lookup to the tier lists
  agt_rank_busy #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_busy (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_look_valid(look_valid_r),
      .i_look_class(sched_rdata.cls),
      .i_tag_valid (tag_valid_r),
      .i_tag_class (tag_list_r[LIST_W-1-:CLASS_W]),
      .i_out_take  (o_app_valid && i_app_ready),
      .i_out_class (o_app.list[LIST_W-1-:CLASS_W]),
      .o_class_busy(o_class_busy)
  );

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
            cfg_state_r <= (cfg_op_r == CFG_READ) ? CFG_READ_DATA : CFG_UPDATE;
          end
        end
        CFG_READ_DATA: begin
          cfg_state_r <= CFG_ACK;
        end
        CFG_UPDATE: begin
          cfg_state_r <= (sched_rdata.cls != cfg_sched_r.cls) ? CFG_CLEAR : CFG_ACK;
        end
        CFG_CLEAR: begin
          if (cfg_clear_grant) begin
            cfg_state_r <= CFG_ACK;
          end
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
      cfg_op_r         <= i_cfg.op;
      cfg_flow_r       <= FIDX_W'(i_cfg.flow);
      cfg_sched_r.cls  <= i_cfg.data.cls;
      cfg_sched_r.tier <= i_cfg.data.tier;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_rdata_r <= '0;
    end else if (cfg_state_r == CFG_READ_DATA) begin
      cfg_rdata_r      <= '0;
      cfg_rdata_r.cls  <= sched_rdata.cls;
      cfg_rdata_r.tier <= sched_rdata.tier;
    end
  end

  assign o_cfg_ack   = cfg_ack_r;
  assign o_cfg_rdata = cfg_rdata_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));
  ap_app_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_app_valid && !i_app_ready |=> o_app_valid && $stable(
      o_app
  ));
  ap_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_valid_r |-> out_wr_ready);
  ap_stall_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall |=> !stall);
  ap_no_req_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !o_req_ready);
  ap_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_ack |=> !o_cfg_ack);
  ap_flow_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (32'(i_req.flow) < FLOWS));
  ap_tiers_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_valid_r |-> (32'(tag_list_r[TIER_W-1:0]) < TIERS));

  // A request read while the flow schedule is read or written for a
  // configuration could take the class from before the write.
  ap_no_req_in_cfg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((cfg_state_r == CFG_ACCESS) || (cfg_state_r == CFG_UPDATE)) |-> !accept);

  // Flow whose record the last class change cleared, kept until the next
  // schedule write. Every later append of it must carry the new class, so
  // that none comes from a request read before the change.
  logic               cleared_valid_r;
  logic [ FIDX_W-1:0] cleared_flow_r;
  logic [CLASS_W-1:0] cleared_class_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cleared_valid_r <= 1'b0;
    end else if (cfg_clear_grant) begin
      cleared_valid_r <= 1'b1;
    end else if (sched_we) begin
      cleared_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cfg_clear_grant) begin
      cleared_flow_r  <= cfg_flow_r;
      cleared_class_r <= cfg_sched_r.cls;
    end
  end

  ap_clear_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_valid_r && cleared_valid_r && (tag_flow_r == cleared_flow_r)
    |-> (tag_list_r[LIST_W-1-:CLASS_W] == cleared_class_r));

  // Start tag lead over V of the tag stage cycle. The lap counts bound it
  // too, because a serial compare cannot see a lead of 2^31 or more.
  logic [CLASS_W-1:0] tag_class;
  logic [VALUE_W-1:0] tag_vtime_lead;
  logic [  LAP_W-1:0] tag_laps_ahead;
  logic               tag_start_in_lead;

  assign tag_class = tag_list_r[LIST_W-1-:CLASS_W];
  assign tag_vtime_lead = vtime[tag_class] + VALUE_W'(START_LEAD);
  assign tag_laps_ahead = tag_start_lap - lap[tag_class];
  assign tag_start_in_lead = !serial_lt(
      tag_vtime_lead, tag_start
  ) && (tag_laps_ahead[LAP_W-1] || (tag_laps_ahead[LAP_W-2:1] == '0));

  ap_start_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_valid_r |-> tag_start_in_lead);
`endif

endmodule
