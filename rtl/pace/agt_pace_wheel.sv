// =============================================================================
// agt_pace_wheel.sv : timing wheel, parking list and releases
// =============================================================================

module agt_pace_wheel
  import agt_pkg::*;
  import agt_pace_pkg::*;
#(
    parameter  int unsigned FLOWS        = 16384,
    parameter  int unsigned WHEEL_SLOTS  = 4096,
    parameter  int unsigned SLOT_CYCLES  = 256,
    parameter  int unsigned RELEASE_LEAD = 24,
    parameter  int unsigned HOLD_DEPTH   = 16,
    localparam int unsigned FIDX_W       = $clog2(FLOWS)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [TIME_W-1:0] i_now,
    output logic              o_init_done,

    // Flows to file
    input  logic      i_file_valid,
    input  rank_req_t i_file,
    output logic      o_file_ready,

    // Head record write
    input logic                   i_head_we,
    input logic      [FIDX_W-1:0] i_head_waddr,
    input head_rec_t              i_head_wdata,

    // Released flows
    output logic      o_release_valid,
    output rank_req_t o_release,
    input  logic      i_release_ready,

    // Flows found due at filing
    output logic      o_pass_valid,
    output rank_req_t o_pass,
    input  logic      i_pass_ready,

    // Status
    output logic o_ecc_corr,
    output logic o_ecc_fatal,

    // Error injection and capture
    input  ecc_inject_t i_ecc_inject,
    output logic        o_injected,
    output ecc_capt_t   o_ecc_capt_slot,
    output ecc_capt_t   o_ecc_capt_node
);

  localparam int unsigned SIDX_W = $clog2(WHEEL_SLOTS);
  localparam int unsigned SLOT_SHIFT = $clog2(SLOT_CYCLES);
  localparam int unsigned ABS_W = TIME_W - SLOT_SHIFT;
  localparam int unsigned HALF_SLOTS = WHEEL_SLOTS / 2;
  localparam int unsigned SLOT_W = 2 * FIDX_W + 1;
  localparam int unsigned SLOT_CODE_W = agt_secded_pkg::code_bits(SLOT_W);
  localparam int unsigned NODE_CODE_W = agt_secded_pkg::code_bits(FIDX_W);
  localparam int unsigned SLOT_PAR_W = agt_secded_pkg::par_bits(SLOT_W);
  localparam int unsigned NODE_PAR_W = agt_secded_pkg::par_bits(FIDX_W);
  localparam int unsigned HEAD_W = $bits(head_rec_t);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned HOLD_CNT_W = $clog2(HOLD_DEPTH) + 1;

  if (RELEASE_LEAD >= SLOT_CYCLES) begin : g_bad_lead
    $error("agt_pace_wheel: RELEASE_LEAD must be less than a slot");
  end

  typedef struct packed {
    logic [FIDX_W-1:0] head;
    logic [FIDX_W-1:0] tail;
    logic              valid;
  } slot_rec_t;

  typedef enum logic [2:0] {
    OP_NONE,
    OP_LOAD,
    OP_FILE,
    OP_PARK,
    OP_PASS
  } op_e;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                        init_busy_r;
  logic                        init_done_r;
  logic      [     SIDX_W-1:0] init_ptr_r;

  logic      [      ABS_W-1:0] rel_ptr_r;
  logic      [      ABS_W-1:0] rel_ptr_next_r;
  logic      [      ABS_W-1:0] now_slot;
  logic      [      ABS_W-1:0] lead;
  logic                        load_due;

  // Issue stage
  logic                        refile_valid;
  rank_req_t                   refile;
  logic                        refile_take;
  logic                        file_take;
  rank_req_t                   cand;
  logic      [      ABS_W-1:0] cand_slot;
  logic                        cand_borrow;
  logic      [ SLOT_SHIFT-1:0] cand_at;
  logic      [      ABS_W-1:0] cand_dist;
  logic                        pass_hold;
  op_e                         op;
  logic      [     SIDX_W-1:0] op_idx;

  // Slot stage
  op_e                         op2_r;
  logic      [     SIDX_W-1:0] op2_idx_r;
  logic      [     FIDX_W-1:0] op2_flow_r;
  logic      [SLOT_CODE_W-1:0] slot_rcode;
  slot_rec_t                   slot_rdata;
  logic                        slot_corr;
  logic                        slot_fatal;
  logic      [ SLOT_PAR_W-1:0] slot_syndrome;
  logic      [SLOT_CODE_W-1:0] slot_wcode_inj;
  logic                        slot_inject_done;
  slot_rec_t                   slot_cur;
  logic                        slot_fwd;
  logic                        slot_we;
  logic      [     SIDX_W-1:0] slot_waddr;
  slot_rec_t                   slot_wdata;
  logic      [SLOT_CODE_W-1:0] slot_wcode;
  logic                        slot_last_valid_r;
  logic      [     SIDX_W-1:0] slot_last_idx_r;
  slot_rec_t                   slot_last_rec_r;

  // Nodes
  logic                        node_we;
  logic      [     FIDX_W-1:0] node_waddr;
  logic      [     FIDX_W-1:0] node_wdata;
  logic      [NODE_CODE_W-1:0] node_wcode;
  logic      [NODE_CODE_W-1:0] node_rcode;
  logic      [     FIDX_W-1:0] node_next;
  logic                        node_corr;
  logic                        node_fatal;
  logic      [ NODE_PAR_W-1:0] node_syndrome;
  logic      [NODE_CODE_W-1:0] node_wcode_inj;
  logic                        node_inject_done;
  logic                        node_re;
  logic      [     FIDX_W-1:0] node_raddr;
  head_rec_t                   head_rdata;

  // Parking list
  logic                        park_valid_r;
  logic      [     FIDX_W-1:0] park_head_r;
  logic      [     FIDX_W-1:0] park_tail_r;
  logic                        detach_pend_r;
  logic                        detach;

  // Release walker
  logic                        cur_active_r;
  logic      [     FIDX_W-1:0] cur_head_r;
  logic      [     FIDX_W-1:0] cur_tail_r;
  logic                        rel_wait_r;
  logic                        rel_last_r;
  logic      [     FIDX_W-1:0] rel_flow_r;
  logic                        rel_issue;

  // Park walker
  logic                        pw_active_r;
  logic      [     FIDX_W-1:0] pw_head_r;
  logic      [     FIDX_W-1:0] pw_tail_r;
  logic                        pw_wait_r;
  logic                        pw_last_r;
  logic      [     FIDX_W-1:0] pw_flow_r;
  logic                        pw_issue;

  // Hold and queues
  logic      [ SLOT_SHIFT-1:0] now_at;
  logic      [ SLOT_SHIFT-1:0] walk_at;
  logic                        walk_hold;
  logic                        hold_room;
  logic                        hold_valid;
  rank_req_t                   hold_req;
  logic                        hold_drain;
  logic      [ HOLD_CNT_W-1:0] hold_count;
  rank_req_t                   walk_req;
  logic                        release_wr_ready;
  logic      [ FIFO_CNT_W-1:0] release_count;
  logic                        refile_wr_ready;
  logic      [ FIFO_CNT_W-1:0] refile_count;
  logic                        pass_wr_ready;
  logic      [ FIFO_CNT_W-1:0] pass_count_unused;

  logic                        ecc_corr_r;
  logic                        ecc_fatal_r;

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_done_r <= 1'b0;
      init_ptr_r  <= '0;
    end else if (init_busy_r) begin
      init_ptr_r <= init_ptr_r + SIDX_W'(1);
      if (32'(init_ptr_r) == WHEEL_SLOTS - 1) begin
        init_busy_r <= 1'b0;
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------------
  // Release pointer
  // ---------------------------------------------------------------------------
  // The pointer names the slot being released. It moves on once that slot is
  // empty and time has reached the next one, so a backlog carries over.
  assign now_slot = i_now[TIME_W-1:SLOT_SHIFT];
  assign now_at = i_now[SLOT_SHIFT-1:0];
  assign lead = now_slot - rel_ptr_r;
  assign load_due = init_done_r && !cur_active_r && (op2_r != OP_LOAD) && !lead[ABS_W-1]
                    && (lead != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || init_busy_r) begin
      rel_ptr_r      <= now_slot;
      rel_ptr_next_r <= now_slot + ABS_W'(1);
    end else if (op == OP_LOAD) begin
      rel_ptr_r      <= rel_ptr_next_r;
      rel_ptr_next_r <= rel_ptr_next_r + ABS_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue stage
  // ---------------------------------------------------------------------------
  // Priority: slot load, new filing, parked flow re-filing. A flow is filed by
  // its release cycle, RELEASE_LEAD cycles ahead of its eligible time. A flow
  // whose release cycle falls in the slot being released, or earlier, goes
  // straight to rank, or to the hold when that cycle is still to come. One
  // 4,095 or more slots ahead is parked, so it can never land in the slot
  // being released.
  assign o_file_ready = init_done_r && !load_due && pass_wr_ready;
  assign file_take    = i_file_valid && o_file_ready;
  assign refile_take  = refile_valid && init_done_r && !load_due && pass_wr_ready && !i_file_valid;
  assign cand         = i_file_valid ? i_file : refile;
  assign cand_slot    = cand.eligible[TIME_W-1:SLOT_SHIFT];
  assign cand_borrow  = 32'(cand.eligible[SLOT_SHIFT-1:0]) < RELEASE_LEAD;
  assign cand_at      = cand.eligible[SLOT_SHIFT-1:0] - SLOT_SHIFT'(RELEASE_LEAD);

  // The borrow from the slot number is taken on the pointer side, so the
  // distance stays one subtraction.
  assign cand_dist    = cand_slot - (cand_borrow ? rel_ptr_next_r : rel_ptr_r);

  always_comb begin
    op     = OP_NONE;
    op_idx = SIDX_W'(cand_slot) - SIDX_W'(cand_borrow);
    if (load_due) begin
      op     = OP_LOAD;
      op_idx = SIDX_W'(rel_ptr_r + ABS_W'(1));
    end else if (file_take || refile_take) begin
      if (cand_dist[ABS_W-1] || (cand_dist == '0)) begin
        op = OP_PASS;
      end else if (cand_dist >= ABS_W'(WHEEL_SLOTS - 1)) begin
        op = OP_PARK;
      end else begin
        op = OP_FILE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op2_r <= OP_NONE;
    end else begin
      op2_r <= op;
    end
  end

  always_ff @(posedge i_clk) begin
    op2_idx_r  <= op_idx;
    op2_flow_r <= FIDX_W'(cand.flow);
  end

  // ---------------------------------------------------------------------------
  // Slot memory
  // ---------------------------------------------------------------------------
  agt_ram_1r1w #(
      .DEPTH(WHEEL_SLOTS),
      .WIDTH(SLOT_CODE_W)
  ) u_slot_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   ((op == OP_LOAD) || (op == OP_FILE)),
      .i_raddr(op_idx),
      .o_rdata(slot_rcode),
      .i_we   (slot_we),
      .i_waddr(slot_waddr),
      .i_wdata(slot_wcode_inj)
  );

  agt_secded_dec #(
      .DATA_W(SLOT_W)
  ) u_slot_dec (
      .i_code         (slot_rcode),
      .o_data         (slot_rdata),
      .o_corrected    (slot_corr),
      .o_uncorrectable(slot_fatal),
      .o_syndrome     (slot_syndrome)
  );

  agt_secded_enc #(
      .DATA_W(SLOT_W)
  ) u_slot_enc (
      .i_data(slot_wdata),
      .o_code(slot_wcode)
  );

  agt_secded_inject #(
      .CODE_W(SLOT_CODE_W),
      .MEM   (MEM_WHEEL_SLOT)
  ) u_slot_inject (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_inject (i_ecc_inject),
      .i_we     (slot_we),
      .i_code   (slot_wcode),
      .o_code   (slot_wcode_inj),
      .o_applied(slot_inject_done)
  );

  // The read misses a write made in its own cycle, so that write is forwarded.
  assign slot_fwd = slot_last_valid_r && (slot_last_idx_r == op2_idx_r);
  assign slot_cur = slot_fwd ? slot_last_rec_r : slot_rdata;

  always_comb begin
    slot_we    = 1'b0;
    slot_waddr = op2_idx_r;
    slot_wdata = '0;
    if (init_busy_r) begin
      slot_we    = 1'b1;
      slot_waddr = init_ptr_r;
    end else if (op2_r == OP_LOAD) begin
      slot_we = 1'b1;
    end else if (op2_r == OP_FILE) begin
      slot_we          = 1'b1;
      slot_wdata.head  = slot_cur.valid ? slot_cur.head : op2_flow_r;
      slot_wdata.tail  = op2_flow_r;
      slot_wdata.valid = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_last_valid_r <= 1'b0;
    end else begin
      slot_last_valid_r <= slot_we;
    end
  end

  always_ff @(posedge i_clk) begin
    slot_last_idx_r <= slot_waddr;
    slot_last_rec_r <= slot_wdata;
  end

  // ---------------------------------------------------------------------------
  // Node and head memories
  // ---------------------------------------------------------------------------
  always_comb begin
    node_we    = 1'b0;
    node_waddr = slot_cur.tail;
    node_wdata = op2_flow_r;
    if ((op2_r == OP_FILE) && slot_cur.valid) begin
      node_we = 1'b1;
    end else if ((op2_r == OP_PARK) && park_valid_r) begin
      node_we    = 1'b1;
      node_waddr = park_tail_r;
    end
  end

  assign node_re    = rel_issue || pw_issue;
  assign node_raddr = rel_issue ? cur_head_r : pw_head_r;

  agt_secded_enc #(
      .DATA_W(FIDX_W)
  ) u_node_enc (
      .i_data(node_wdata),
      .o_code(node_wcode)
  );

  agt_secded_inject #(
      .CODE_W(NODE_CODE_W),
      .MEM   (MEM_WHEEL_NODE)
  ) u_node_inject (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_inject (i_ecc_inject),
      .i_we     (node_we),
      .i_code   (node_wcode),
      .o_code   (node_wcode_inj),
      .o_applied(node_inject_done)
  );

  assign o_injected = slot_inject_done || node_inject_done;

  agt_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(NODE_CODE_W)
  ) u_node_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (node_re),
      .i_raddr(node_raddr),
      .o_rdata(node_rcode),
      .i_we   (node_we),
      .i_waddr(node_waddr),
      .i_wdata(node_wcode_inj)
  );

  agt_secded_dec #(
      .DATA_W(FIDX_W)
  ) u_node_dec (
      .i_code         (node_rcode),
      .o_data         (node_next),
      .o_corrected    (node_corr),
      .o_uncorrectable(node_fatal),
      .o_syndrome     (node_syndrome)
  );

  logic [HEAD_W-1:0] head_rdata_raw;

  agt_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(HEAD_W)
  ) u_head_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (node_re),
      .i_raddr(node_raddr),
      .o_rdata(head_rdata_raw),
      .i_we   (i_head_we),
      .i_waddr(i_head_waddr),
      .i_wdata(i_head_wdata)
  );

  assign head_rdata = head_rec_t'(head_rdata_raw);

  // ---------------------------------------------------------------------------
  // Parking list
  // ---------------------------------------------------------------------------
  // The list is handed to the park walker every half revolution, so a parked
  // flow is always re-filed before its slot comes round.
  assign detach = detach_pend_r && !pw_active_r && !pw_wait_r && (op2_r != OP_PARK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r  <= 1'b0;
      detach_pend_r <= 1'b0;
    end else begin
      if ((op2_r == OP_LOAD) && ((32'(op2_idx_r) % HALF_SLOTS) == 0)) begin
        detach_pend_r <= 1'b1;
      end else if (detach) begin
        detach_pend_r <= 1'b0;
      end
      if (op2_r == OP_PARK) begin
        park_valid_r <= 1'b1;
      end else if (detach) begin
        park_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (op2_r == OP_PARK) begin
      park_tail_r <= op2_flow_r;
      if (!park_valid_r) begin
        park_head_r <= op2_flow_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Release walker
  // ---------------------------------------------------------------------------
  assign rel_issue = cur_active_r && !rel_wait_r
                     && ((32'(release_count) + 32'(hold_drain)) < FIFO_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_active_r <= 1'b0;
      rel_wait_r   <= 1'b0;
    end else begin
      rel_wait_r <= rel_issue;
      if (op2_r == OP_LOAD) begin
        cur_active_r <= slot_cur.valid;
      end else if (rel_issue && (cur_head_r == cur_tail_r)) begin
        cur_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (op2_r == OP_LOAD) begin
      cur_head_r <= slot_cur.head;
      cur_tail_r <= slot_cur.tail;
    end else if (rel_wait_r && !rel_last_r) begin
      cur_head_r <= node_next;
    end
    if (rel_issue) begin
      rel_flow_r <= cur_head_r;
      rel_last_r <= (cur_head_r == cur_tail_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Park walker
  // ---------------------------------------------------------------------------
  assign pw_issue = pw_active_r && !pw_wait_r && !rel_issue
                    && ((32'(refile_count) + 32'(pw_wait_r)) < FIFO_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pw_active_r <= 1'b0;
      pw_wait_r   <= 1'b0;
    end else begin
      pw_wait_r <= pw_issue;
      if (detach) begin
        pw_active_r <= park_valid_r;
      end else if (pw_issue && (pw_head_r == pw_tail_r)) begin
        pw_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (detach) begin
      pw_head_r <= park_head_r;
      pw_tail_r <= park_tail_r;
    end else if (pw_wait_r && !pw_last_r) begin
      pw_head_r <= node_next;
    end
    if (pw_issue) begin
      pw_flow_r <= pw_head_r;
      pw_last_r <= (pw_head_r == pw_tail_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  assign walk_req.flow = FLOW_W'(rel_wait_r ? rel_flow_r : pw_flow_r);
  assign walk_req.len = head_rdata.len;
  assign walk_req.arrival = head_rdata.arrival;
  assign walk_req.eligible = head_rdata.elig;

  // ---------------------------------------------------------------------------
  // Hold
  // ---------------------------------------------------------------------------
  // A released flow whose release cycle is still to come in the current slot
  // waits in the hold, which gives releases a precision of a cycle rather than
  // a slot. When the hold is full the flow goes on at once, up to a slot early.
  assign walk_at = head_rdata.elig[SLOT_SHIFT-1:0] - SLOT_SHIFT'(RELEASE_LEAD);
  assign walk_hold = rel_wait_r && (lead == '0) && (walk_at > now_at) && hold_room;
  assign pass_hold = (op == OP_PASS) && (cand_dist == '0) && (lead == '0) && (cand_at > now_at)
                     && hold_room && !walk_hold;
  assign hold_drain = hold_valid && !rel_wait_r && release_wr_ready;

  agt_pace_hold #(
      .DEPTH     (HOLD_DEPTH),
      .SLOT_SHIFT(SLOT_SHIFT)
  ) u_hold (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_now     (i_now),
      .i_wr_valid(walk_hold || pass_hold),
      .i_wr      (walk_hold ? walk_req : cand),
      .i_wr_at   (walk_hold ? walk_at : cand_at),
      .o_wr_room (hold_room),
      .o_rd_valid(hold_valid),
      .o_rd      (hold_req),
      .i_rd_ready(hold_drain),
      .o_count   (hold_count)
  );

  agt_fifo #(
      .T    (rank_req_t),
      .DEPTH(FIFO_DEPTH)
  ) u_release_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid((rel_wait_r && !walk_hold) || hold_drain),
      .o_wr_ready(release_wr_ready),
      .i_wr_data (rel_wait_r ? walk_req : hold_req),
      .o_rd_valid(o_release_valid),
      .i_rd_ready(i_release_ready),
      .o_rd_data (o_release),
      .o_count   (release_count)
  );

  agt_fifo #(
      .T    (rank_req_t),
      .DEPTH(FIFO_DEPTH)
  ) u_refile_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(pw_wait_r),
      .o_wr_ready(refile_wr_ready),
      .i_wr_data (walk_req),
      .o_rd_valid(refile_valid),
      .i_rd_ready(refile_take),
      .o_rd_data (refile),
      .o_count   (refile_count)
  );

  agt_fifo #(
      .T    (rank_req_t),
      .DEPTH(FIFO_DEPTH)
  ) u_pass_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid((op == OP_PASS) && !pass_hold),
      .o_wr_ready(pass_wr_ready),
      .i_wr_data (cand),
      .o_rd_valid(o_pass_valid),
      .i_rd_ready(i_pass_ready),
      .o_rd_data (o_pass),
      .o_count   (pass_count_unused)
  );

  // ---------------------------------------------------------------------------
  // Memory errors
  // ---------------------------------------------------------------------------
  logic slot_used;
  logic node_used;

  assign slot_used = ((op2_r == OP_LOAD) || (op2_r == OP_FILE)) && !slot_fwd;
  assign node_used = (rel_wait_r && !rel_last_r) || (pw_wait_r && !pw_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_corr_r  <= 1'b0;
      ecc_fatal_r <= 1'b0;
    end else begin
      ecc_corr_r  <= (slot_used && slot_corr) || (node_used && node_corr);
      ecc_fatal_r <= (slot_used && slot_fatal) || (node_used && node_fatal);
    end
  end

  assign o_ecc_corr  = ecc_corr_r;
  assign o_ecc_fatal = ecc_fatal_r;

  // Error capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc_capt_slot <= '0;
      o_ecc_capt_node <= '0;
    end else begin
      o_ecc_capt_slot.corr     <= slot_used && slot_corr;
      o_ecc_capt_slot.fatal    <= slot_used && slot_fatal;
      o_ecc_capt_slot.addr     <= ECC_ADDR_W'(op2_idx_r);
      o_ecc_capt_slot.syndrome <= ECC_SYND_W'(slot_syndrome);
      o_ecc_capt_node.corr     <= node_used && node_corr;
      o_ecc_capt_node.fatal    <= node_used && node_fatal;
      o_ecc_capt_node.addr     <= ECC_ADDR_W'(rel_wait_r ? rel_flow_r : pw_flow_r);
      o_ecc_capt_node.syndrome <= ECC_SYND_W'(node_syndrome);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_file_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_file_valid && !o_file_ready |=> i_file_valid && $stable(
      i_file
  ));
  ap_release_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_wait_r |-> release_wr_ready);
  ap_refile_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pw_wait_r |-> refile_wr_ready);
  ap_one_walker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rel_wait_r && pw_wait_r));
  ap_never_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (op == OP_FILE) |-> (op_idx != SIDX_W'(rel_ptr_r)));
  ap_ptr_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_done_r |-> (rel_ptr_next_r == rel_ptr_r + ABS_W'(1)));
  ap_release_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_wait_r && !walk_hold |-> serial_lt(
      head_rdata.elig - TIME_W'(RELEASE_LEAD), i_now + TIME_W'(SLOT_CYCLES)
  ));
  ap_release_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rel_wait_r && !walk_hold && hold_room |-> !serial_lt(
      i_now, head_rdata.elig - TIME_W'(RELEASE_LEAD)
  ));
  ap_pass_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (op == OP_PASS) |-> serial_lt(
      cand.eligible - TIME_W'(RELEASE_LEAD), i_now + TIME_W'(SLOT_CYCLES)
  ));
  ap_hold_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(hold_count) <= HOLD_DEPTH);
  ap_ptr_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done_r |-> !lead[ABS_W-1]);
`endif

endmodule
