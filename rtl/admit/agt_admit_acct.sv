// =============================================================================
// agt_admit_acct.sv : pool occupancy, admission decision and XOFF
// =============================================================================

module agt_admit_acct
  import agt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Request entering the table read, decided in the next cycle
    input logic               i_req_valid,
    input logic [CLASS_W-1:0] i_req_cls,
    input logic [  LEN_W-1:0] i_req_len,

    // Staged beats of each source, at the head and behind it
    input logic [NUM_SRC-1:0]              i_stage_valid,
    input logic [NUM_SRC-1:0][CLASS_W-1:0] i_stage_cls,
    input logic [NUM_SRC-1:0][  LEN_W-1:0] i_stage_len,
    input logic [NUM_SRC-1:0]              i_stage_next_valid,
    input logic [NUM_SRC-1:0][CLASS_W-1:0] i_stage_next_cls,
    input logic [NUM_SRC-1:0][  LEN_W-1:0] i_stage_next_len,
    input logic [NUM_SRC-1:0]              i_stage_pop,

    // Decision request (error-free first beat)
    input  logic                    i_dec_valid,
    input  logic  [      SRC_W-1:0] i_dec_src,
    input  logic  [    CLASS_W-1:0] i_dec_cls,
    input  logic  [PKT_CELLS_W-1:0] i_dec_cells,
    input  logic                    i_dec_ecn,
    output logic                    o_dec_accept,
    output pool_e                   o_dec_pool,
    output logic                    o_dec_ce,

    // Charge release
    input  logic        [NUM_REL-1:0] i_rel_valid,
    input  adm_charge_t [NUM_REL-1:0] i_rel,
    output logic        [NUM_REL-1:0] o_rel_ready,

    // Configuration
    input class_cfg_t [ NUM_CLASS-1:0] i_class_cfg,
    input logic       [     LEN_W-1:0] i_mtu,
    input logic       [CELL_CNT_W-1:0] i_shared_cells,
    input logic                        i_hold_all,

    // Flow control and status
    output logic     [NUM_SRC-1:0][NUM_CLASS-1:0] o_xoff,
    output logic     [NUM_SRC-1:0][NUM_CLASS-1:0] o_xoff_ev,
    output logic     [NUM_SRC-1:0][NUM_CLASS-1:0] o_hold,
    output adm_occ_t                              o_occ
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned SUM_W = CELL_CNT_W + 1;
  localparam int unsigned FREE_W = CELL_CNT_W + 2;
  localparam int unsigned REL_IDX_W = $clog2(NUM_REL);

  typedef logic [CELL_CNT_W-1:0] cnt_t;
  typedef logic signed [FREE_W-1:0] free_t;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  cnt_t        [NUM_CLASS-1:0]                res_occ_r;
  cnt_t        [NUM_CLASS-1:0]                shr_occ_r;
  cnt_t        [NUM_CLASS-1:0]                hdrm_occ_r;
  cnt_t        [NUM_CLASS-1:0]                cls_occ_r;
  cnt_t        [  NUM_SRC-1:0][NUM_CLASS-1:0] hdrm_src_r;
  cnt_t                                       shared_used_r;
  cnt_t                                       shared_cfg_r;
  free_t                                      free_r;

  logic        [  NUM_SRC-1:0][NUM_CLASS-1:0] xoff_r;
  logic        [  NUM_SRC-1:0][NUM_CLASS-1:0] xoff_ev_r;
  logic        [  NUM_SRC-1:0][NUM_CLASS-1:0] hold;
  logic        [NUM_CLASS-1:0]                xon_ok_r;

  // ---------------------------------------------------------------------------
  // Release queues and arbiter
  // ---------------------------------------------------------------------------
  logic        [  NUM_REL-1:0]                rel_head_valid;
  adm_charge_t [  NUM_REL-1:0]                rel_head;
  logic        [  NUM_REL-1:0]                rel_grant;
  logic        [REL_IDX_W-1:0]                rel_grant_idx;
  logic                                       rel_fire;
  adm_charge_t                                rel_sel;
  // Queue fill is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  NUM_REL-1:0][          1:0] rel_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar req = 0; req < NUM_REL; req++) begin : g_rel_q
    agt_fifo #(
        .T    (adm_charge_t),
        .DEPTH(2)
    ) u_rel_q (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_wr_valid(i_rel_valid[req]),
        .o_wr_ready(o_rel_ready[req]),
        .i_wr_data (i_rel[req]),
        .o_rd_valid(rel_head_valid[req]),
        .i_rd_ready(rel_grant[req]),
        .o_rd_data (rel_head[req]),
        .o_count   (rel_count[req])
    );
  end

  agt_rr_arb #(
      .N(NUM_REL)
  ) u_rel_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rel_head_valid),
      .i_advance  (1'b1),
      .o_valid    (rel_fire),
      .o_grant    (rel_grant),
      .o_grant_idx(rel_grant_idx)
  );

  assign rel_sel = rel_head[rel_grant_idx];

  // ---------------------------------------------------------------------------
  // Thresholds
  // ---------------------------------------------------------------------------
  function automatic cnt_t dyn_threshold(input free_t free, input logic [3:0] alpha_shift);
    if (free <= 0) begin
      return '0;
    end
    return CELL_CNT_W'($unsigned(free) >> alpha_shift);
  endfunction

  function automatic logic fits(input cnt_t occ, input logic [PKT_CELLS_W-1:0] cells,
                                input cnt_t limit);
    return (SUM_W'(occ) + SUM_W'(cells)) <= SUM_W'(limit);
  endfunction

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  logic       dec_lossless;
  logic [3:0] dec_alpha;
  cnt_t       dec_min;
  cnt_t       dec_hdrm;
  cnt_t       dec_ecn;
  cnt_t       dec_thr;
  logic       res_fit;
  logic       shr_fit;
  logic       hdrm_fit;
  logic       dec_xoff;
  logic       dec_over;
  logic       xoff_touch;

  assign dec_lossless = i_class_cfg[i_dec_cls].lossless;
  assign dec_alpha    = i_class_cfg[i_dec_cls].alpha_shift;
  assign dec_min      = i_class_cfg[i_dec_cls].min_cells;
  assign dec_hdrm     = i_class_cfg[i_dec_cls].hdrm_cells;
  assign dec_ecn      = i_class_cfg[i_dec_cls].ecn_cells;
  assign dec_thr      = dyn_threshold(free_r, dec_alpha);
  assign res_fit      = fits(res_occ_r[i_dec_cls], i_dec_cells, dec_min);
  assign shr_fit      = fits(shr_occ_r[i_dec_cls], i_dec_cells, dec_thr);
  assign hdrm_fit     = fits(hdrm_occ_r[i_dec_cls], i_dec_cells, dec_hdrm);
  assign dec_xoff     = xoff_r[i_dec_src][i_dec_cls];
  assign dec_over     = !res_fit && !shr_fit;

  always_comb begin
    o_dec_accept = 1'b1;
    o_dec_pool   = POOL_RESERVE;
    o_dec_ce     = 1'b0;
    xoff_touch   = 1'b0;
    if (!dec_lossless) begin
      // Lossy: reserve, then shared under the dynamic threshold
      if (res_fit) begin
        o_dec_pool = POOL_RESERVE;
      end else if (shr_fit) begin
        o_dec_pool = POOL_SHARED;
      end else begin
        o_dec_accept = 1'b0;
      end
      o_dec_ce = o_dec_accept && i_dec_ecn && (cls_occ_r[i_dec_cls] >= dec_ecn);
    end else begin
      // Lossless: headroom first while XOFF is set. The hold keeps a fitting
      // pool unless a limit, the MTU, LOSSLESS or ENABLE changed in the last
      // few cycles. Such a packet still goes beyond the threshold, and the
      // free count runs below zero until it is released.
      xoff_touch = dec_xoff || dec_over;
      if (dec_xoff && hdrm_fit) begin
        o_dec_pool = POOL_HEADROOM;
      end else if (res_fit) begin
        o_dec_pool = POOL_RESERVE;
      end else if (shr_fit) begin
        o_dec_pool = POOL_SHARED;
      end else if (hdrm_fit) begin
        o_dec_pool = POOL_HEADROOM;
      end else begin
        o_dec_pool = POOL_BEYOND;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter updates
  // ---------------------------------------------------------------------------
  logic                    chg;
  logic                    rel;
  logic  [PKT_CELLS_W-1:0] chg_cells;
  logic  [PKT_CELLS_W-1:0] rel_cells;
  logic                    chg_shared;
  logic                    rel_shared;
  free_t                   free_adjust;

  assign chg = i_dec_valid && o_dec_accept;
  assign rel = rel_fire;
  assign chg_cells = i_dec_cells;
  assign rel_cells = rel_sel.cells;
  assign chg_shared = chg && (o_dec_pool inside {POOL_SHARED, POOL_BEYOND});
  assign rel_shared = rel && (rel_sel.pool inside {POOL_SHARED, POOL_BEYOND});

  // Release and configuration terms do not depend on the decision, so they are
  // summed first and the decision adds one term at the end of the cycle.
  assign free_adjust = (rel_shared ? free_t'(rel_cells) : '0) + free_t'($signed(
      {2'b0, i_shared_cells}
  ) - $signed(
      {2'b0, shared_cfg_r}
  ));

  function automatic cnt_t upd(input cnt_t value, input logic add, input logic sub,
                               input logic [PKT_CELLS_W-1:0] add_cells,
                               input logic [PKT_CELLS_W-1:0] sub_cells);
    return value + (add ? cnt_t'(add_cells) : '0) - (sub ? cnt_t'(sub_cells) : '0);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_occ_r     <= '0;
      shr_occ_r     <= '0;
      hdrm_occ_r    <= '0;
      cls_occ_r     <= '0;
      hdrm_src_r    <= '0;
      shared_used_r <= '0;
      shared_cfg_r  <= '0;
      free_r        <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASS; c++) begin
        logic chg_c;
        logic rel_c;
        chg_c = chg && (i_dec_cls == CLASS_W'(c));
        rel_c = rel && (rel_sel.cls == CLASS_W'(c));
        res_occ_r[c] <= upd(
            res_occ_r[c],
            chg_c && (o_dec_pool == POOL_RESERVE),
            rel_c && (rel_sel.pool == POOL_RESERVE),
            chg_cells,
            rel_cells
        );
        shr_occ_r[c] <= upd(
            shr_occ_r[c], chg_c && chg_shared, rel_c && rel_shared, chg_cells, rel_cells
        );
        hdrm_occ_r[c] <= upd(
            hdrm_occ_r[c],
            chg_c && (o_dec_pool == POOL_HEADROOM),
            rel_c && (rel_sel.pool == POOL_HEADROOM),
            chg_cells,
            rel_cells
        );
        cls_occ_r[c] <= upd(cls_occ_r[c], chg_c, rel_c, chg_cells, rel_cells);
        for (int s = 0; s < NUM_SRC; s++) begin
          hdrm_src_r[s][c] <= upd(
              hdrm_src_r[s][c],
              chg_c && (o_dec_pool == POOL_HEADROOM) && (i_dec_src == SRC_W'(s)),
              rel_c && (rel_sel.pool == POOL_HEADROOM) && (rel_sel.src == SRC_W'(s)),
              chg_cells,
              rel_cells
          );
        end
      end
      shared_used_r <= upd(shared_used_r, chg_shared, rel_shared, chg_cells, rel_cells);
      shared_cfg_r  <= i_shared_cells;
      free_r        <= free_r + free_adjust - (chg_shared ? free_t'(chg_cells) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // XOFF and XON
  // ---------------------------------------------------------------------------
  // The XON threshold test is registered, so it lags the counters by a cycle.
  // A shared charge can push a class back over its threshold in that cycle,
  // so the test is voided after any shared charge to keep XON from coming
  // early. The zero-occupancy test is voided only by a charge of the class
  // itself, because other classes cannot raise its count. It releases a
  // class whose XON_OFFSET is above the threshold of an empty pool. The
  // headroom-empty test uses the live counter, so XOFF never drops while the
  // source still holds headroom cells.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xoff_r    <= '0;
      xoff_ev_r <= '0;
      xon_ok_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASS; c++) begin
        logic [SUM_W-1:0] xon_level;
        logic [SUM_W-1:0] xon_limit;
        logic             shr_empty;
        logic             chg_own;
        xon_level = SUM_W'(shr_occ_r[c]) + SUM_W'(i_class_cfg[c].xon_offset);
        xon_limit = SUM_W'(dyn_threshold(free_r, i_class_cfg[c].alpha_shift));
        shr_empty = (shr_occ_r[c] == '0);
        chg_own   = chg_shared && (i_dec_cls == CLASS_W'(c));
        xon_ok_r[c] <= !i_class_cfg[c].lossless || (!chg_shared && (xon_level <= xon_limit)) ||
            (!chg_own && shr_empty);
        for (int s = 0; s < NUM_SRC; s++) begin
          logic set;
          logic clr;
          set = i_dec_valid && dec_lossless && xoff_touch && (i_dec_cls == CLASS_W'(c)) &&
              (i_dec_src == SRC_W'(s));
          clr = xon_ok_r[c] && (hdrm_src_r[s][c] == '0);
          xoff_r[s][c]    <= set || (xoff_r[s][c] && !clr);
          xoff_ev_r[s][c] <= set && !xoff_r[s][c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hold
  // ---------------------------------------------------------------------------
  // A first beat merged in cycle m is decided in m+2, behind the decisions of
  // m-1, m and m+1. In m-1 the room each pool keeps for a source's staged
  // packet is registered, from the counters less the decision and the request
  // of m-1 and less the packet's own cells. Both the head and the beat behind
  // it are worked out, and the pop of m-1 picks the one that is the head in m.
  // The request of m is then compared as a length against the registered
  // room, so no cell count is formed on that path.
  localparam int unsigned CELL_SHIFT = $clog2(CELL_BYTES);
  localparam int unsigned ROOM_W = LEN_W - CELL_SHIFT;
  localparam int unsigned NUM_POOLS = 3;
  localparam int unsigned RES = 0;
  localparam int unsigned HDRM = 1;
  localparam int unsigned FREE = 2;

  typedef logic signed [FREE_W-1:0] slack_t;
  typedef logic [PKT_CELLS_W-1:0] cells_t;
  // Room of a pool for a staged packet in whole cells: none, 64 or more, or
  // the count
  typedef struct packed {
    logic              neg;
    logic              big;
    logic [ROOM_W-1:0] cells;
  } room_t;

  logic                               hold_all_r;
  logic  [NUM_SRC-1:0]                known_r;
  logic  [NUM_SRC-1:0]                exempt_r;
  logic  [NUM_SRC-1:0][  CLASS_W-1:0] cls_r;
  room_t [NUM_SRC-1:0][NUM_POOLS-1:0] room_r;

  function automatic room_t room_of(input slack_t slack);
    room_t room;
    room.neg   = (slack < 0);
    room.big   = (slack >= slack_t'(2 ** ROOM_W));
    room.cells = slack[ROOM_W-1:0];
    return room;
  endfunction

  function automatic cells_t pend_cells(input logic valid, input logic [CLASS_W-1:0] cls,
                                        input cells_t cells, input logic any_class,
                                        input logic [CLASS_W-1:0] c);
    return (valid && (any_class || (cls == c))) ? cells : '0;
  endfunction

  // Room of n cells holds a packet of len bytes when ceil(len/256) <= n
  function automatic logic len_fits(input logic [LEN_W-1:0] len, input logic counts,
                                    input room_t room);
    logic [ROOM_W-1:0] whole;
    logic              part;
    whole = len[LEN_W-1:CELL_SHIFT];
    part  = (len[CELL_SHIFT-1:0] != '0);
    return !room.neg && (!counts || room.big || (whole < room.cells) ||
                         ((whole == room.cells) && !part));
  endfunction

  // Pool slack after the request of this cycle
  slack_t [NUM_CLASS-1:0] res_base;
  slack_t [NUM_CLASS-1:0] hdrm_base;
  slack_t                 free_base;
  cells_t                 req_cells;

  always_comb begin
    req_cells = len_cells(i_req_len);
    for (int c = 0; c < NUM_CLASS; c++) begin
      slack_t req_c;
      req_c = slack_t'(pend_cells(i_req_valid, i_req_cls, req_cells, 1'b0, CLASS_W'(c)));
      res_base[c] = slack_t'(i_class_cfg[c].min_cells) - slack_t'(res_occ_r[c]) - req_c;
      hdrm_base[c] = slack_t'(i_class_cfg[c].hdrm_cells) - slack_t'(hdrm_occ_r[c]) - req_c;
    end
    free_base = free_r - slack_t'(pend_cells(i_req_valid, i_req_cls, req_cells, 1'b1, '0));
  end

  // Room left for each staged packet, head and behind it. The decision of
  // this cycle is taken off in a second copy, and its valid, which comes late
  // from the checks, picks one of the two.
  logic  [NUM_SRC-1:0][1:0]                cand_valid;
  logic  [NUM_SRC-1:0][1:0][  CLASS_W-1:0] cand_cls;
  logic  [NUM_SRC-1:0][1:0]                cand_exempt;
  room_t [NUM_SRC-1:0][1:0][NUM_POOLS-1:0] cand_room;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      logic [1:0][LEN_W-1:0] len;
      cand_valid[s] = {i_stage_next_valid[s], i_stage_valid[s]};
      cand_cls[s]   = {i_stage_next_cls[s], i_stage_cls[s]};
      len           = {i_stage_next_len[s], i_stage_len[s]};
      for (int k = 0; k < 2; k++) begin
        slack_t [NUM_POOLS-1:0] no_dec;
        slack_t [NUM_POOLS-1:0] with_dec;
        slack_t                 cells;
        slack_t                 dec_c;
        cells = slack_t'(len_cells(len[k]));
        dec_c = slack_t'(pend_cells(1'b1, i_dec_cls, i_dec_cells, 1'b0, cand_cls[s][k]));
        cand_exempt[s][k] = (len[k] == '0) || (len[k] > i_mtu);
        no_dec[RES] = res_base[cand_cls[s][k]] - cells;
        no_dec[HDRM] = hdrm_base[cand_cls[s][k]] - cells;
        no_dec[FREE] = free_base - cells;
        with_dec[RES] = no_dec[RES] - dec_c;
        with_dec[HDRM] = no_dec[HDRM] - dec_c;
        with_dec[FREE] = no_dec[FREE] - slack_t'(i_dec_cells);
        for (int p = 0; p < NUM_POOLS; p++) begin
          cand_room[s][k][p] = i_dec_valid ? room_of(with_dec[p]) : room_of(no_dec[p]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_all_r <= 1'b1;
      known_r    <= '0;
      exempt_r   <= '0;
      cls_r      <= '0;
      room_r     <= '0;
    end else begin
      hold_all_r <= i_hold_all;
      for (int s = 0; s < NUM_SRC; s++) begin
        int unsigned k;
        k = i_stage_pop[s] ? 1 : 0;
        known_r[s]  <= cand_valid[s][k];
        exempt_r[s] <= cand_exempt[s][k];
        cls_r[s]    <= cand_cls[s][k];
        room_r[s]   <= cand_room[s][k];
      end
    end
  end

  // Request of this cycle against the registered room
  logic [NUM_SRC-1:0][NUM_POOLS-1:0] pool_fits;
  logic [NUM_SRC-1:0]                room;

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      logic same_cls;
      same_cls = i_req_valid && (i_req_cls == cls_r[s]);
      for (int p = 0; p < NUM_POOLS; p++) begin
        pool_fits[s][p] = len_fits(i_req_len, (p == FREE) ? i_req_valid : same_cls, room_r[s][p]);
      end
      room[s] = exempt_r[s] || (pool_fits[s] != '0);
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SRC; s++) begin
      for (int c = 0; c < NUM_CLASS; c++) begin
        hold[s][c] = hold_all_r ||
            (i_class_cfg[c].lossless && i_class_cfg[c].enable && !(known_r[s] && room[s]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_xoff             = xoff_r;
  assign o_xoff_ev          = xoff_ev_r;
  assign o_hold             = hold;
  assign o_occ.class_cells  = cls_occ_r;
  assign o_occ.hdrm_cells   = hdrm_occ_r;
  assign o_occ.shared_cells = shared_used_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic logic rel_underflow(input adm_charge_t charge, input cnt_t [NUM_CLASS-1:0] res,
                                         input cnt_t [NUM_CLASS-1:0] shr,
                                         input cnt_t [NUM_SRC-1:0][NUM_CLASS-1:0] hdrm);
    case (charge.pool)
      POOL_RESERVE:  return cnt_t'(charge.cells) > res[charge.cls];
      POOL_HEADROOM: return cnt_t'(charge.cells) > hdrm[charge.src][charge.cls];
      default:       return cnt_t'(charge.cells) > shr[charge.cls];
    endcase
  endfunction

  logic [NUM_CLASS-1:0] occ_sum_ok;
  logic [NUM_CLASS-1:0] hdrm_sum_ok;
  always_comb begin
    for (int c = 0; c < NUM_CLASS; c++) begin
      cnt_t hdrm_sum;
      hdrm_sum = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        hdrm_sum = hdrm_sum + hdrm_src_r[s][c];
      end
      hdrm_sum_ok[c] = (hdrm_sum == hdrm_occ_r[c]);
      occ_sum_ok[c]  = (cls_occ_r[c] == res_occ_r[c] + shr_occ_r[c] + hdrm_occ_r[c]);
    end
  end

  ap_rel_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel |-> !rel_underflow(
      rel_sel, res_occ_r, shr_occ_r, hdrm_src_r
  ));
  ap_rel_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel |-> (rel_sel.cells != '0));
  // A lossless packet finds room in a pool unless a limit was lowered, the
  // MTU raised, or LOSSLESS or ENABLE changed, within the last HOLD_AHEAD
  // cycles
  localparam int unsigned HOLD_AHEAD = 4;

  class_cfg_t [ NUM_CLASS-1:0] cfg_seen_r;
  logic       [     LEN_W-1:0] mtu_seen_r;
  cnt_t                        shared_seen_r;
  logic       [HOLD_AHEAD-1:0] lowered_r;
  logic                        lowered;
  logic                        lossless_room;

  always_comb begin
    lowered = (i_mtu > mtu_seen_r) || (i_shared_cells < shared_seen_r);
    for (int c = 0; c < NUM_CLASS; c++) begin
      lowered = lowered || (i_class_cfg[c].min_cells < cfg_seen_r[c].min_cells) ||
          (i_class_cfg[c].hdrm_cells < cfg_seen_r[c].hdrm_cells) ||
          (i_class_cfg[c].lossless != cfg_seen_r[c].lossless) ||
          (i_class_cfg[c].enable != cfg_seen_r[c].enable);
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_seen_r    <= i_class_cfg;
    mtu_seen_r    <= i_mtu;
    shared_seen_r <= i_shared_cells;
    if (!i_rst_n) begin
      lowered_r <= '1;
    end else begin
      lowered_r <= {lowered_r[HOLD_AHEAD-2:0], lowered};
    end
  end

  assign lossless_room = res_fit || shr_fit || hdrm_fit || (free_r >= free_t'(i_dec_cells));

  ap_lossless_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && dec_lossless && !lowered && (lowered_r == '0) |-> lossless_room);
  ap_free_tracks_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r == free_t'($signed(
      {2'b0, shared_cfg_r}
  ) - $signed(
      {2'b0, shared_used_r}
  )));
  ap_class_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &occ_sum_ok);
  ap_hdrm_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &hdrm_sum_ok);
  ap_rel_one_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rel_grant));
  ap_stage_pop_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_stage_pop));
  ap_stage_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_stage_pop & ~i_stage_valid) == '0);
  ap_xoff_lossless :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && !dec_lossless |-> !xoff_touch);
`endif

endmodule
