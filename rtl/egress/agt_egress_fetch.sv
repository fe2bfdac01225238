// =============================================================================
// agt_egress_fetch.sv : cell beat fetch, link follow and cell free
// =============================================================================

module agt_egress_fetch
  import agt_pkg::*;
  import agt_egress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_fatal,

    // Decision queue head
    input  logic      i_desc_valid,
    // The arrival time is not needed on the way out.
    /* verilator lint_off UNUSEDSIGNAL */
    input  egr_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_desc_take,

    // Output FIFO state
    input logic [OUT_CNT_W-1:0] i_out_count,

    // Cell buffer reads
    output logic                o_rd_valid,
    output cb_rd_t              o_rd,
    output logic                o_link_rd_valid,
    output logic   [CELL_W-1:0] o_link_rd_cell,
    input  logic                i_link_rd_valid,
    input  logic   [CELL_W-1:0] i_link_rd_next,
    input  logic                i_link_rd_uncorr,

    // Control of the beat whose data arrives in this cycle
    output logic       o_meta_valid,
    output beat_meta_t o_meta,

    // Cell free and charge release
    output logic                     o_free_valid,
    output logic        [CELL_W-1:0] o_free_cell,
    output logic                     o_rel_push,
    output adm_charge_t              o_rel,
    input  logic                     i_rel_room
);

  localparam int unsigned INFLIGHT_W = $clog2(RD_STAGES + 1);

  // Packet being fetched
  logic                          active_r;
  logic                          first_r;
  logic        [     FLOW_W-1:0] flow_r;
  logic        [      LEN_W-1:0] len_r;
  logic                          ce_r;
  adm_charge_t                   charge_r;
  logic        [     CELL_W-1:0] cell_r;
  logic        [ BEAT_SEL_W-1:0] beat_r;
  logic        [PKT_BEATS_W-1:0] left_r;
  logic                          link_have_r;
  logic        [     CELL_W-1:0] link_next_r;
  logic                          link_bad_r;
  logic                          halted_r;

  // Read issue registers
  logic                          rd_valid_r;
  cb_rd_t                        rd_r;
  logic                          link_rd_valid_r;
  logic        [     CELL_W-1:0] link_rd_cell_r;
  logic                          free_valid_r;
  logic        [     CELL_W-1:0] free_cell_r;
  logic        [  RD_STAGES-1:0] meta_valid_r;
  beat_meta_t  [  RD_STAGES-1:0] meta_r;

  logic                          link_ok;
  logic        [     CELL_W-1:0] link_next;
  logic                          abort_now;
  logic                          pkt_last;
  logic                          cell_last;
  logic                          next_cell;
  logic                          room;
  logic                          issue;
  logic                          halt;
  logic                          load;
  logic        [ INFLIGHT_W-1:0] inflight;
  beat_meta_t                    meta_new;

  // ---------------------------------------------------------------------------
  // Issue decision
  // ---------------------------------------------------------------------------
  // A link result belongs to the cell being fetched, because the link is read
  // with beat 0 and the cell cannot be left before its result is in.
  assign link_ok   = link_have_r || i_link_rd_valid;
  assign link_next = link_have_r ? link_next_r : i_link_rd_next;
  assign abort_now = (link_have_r && link_bad_r) || (i_link_rd_valid && i_link_rd_uncorr);

  assign pkt_last  = (left_r == PKT_BEATS_W'(1)) || abort_now;
  assign cell_last = pkt_last || (beat_r == BEAT_SEL_W'(CELL_BEATS - 1));
  assign next_cell = cell_last && !pkt_last;

  always_comb begin
    inflight = '0;
    for (int unsigned stage = 0; stage < RD_STAGES; stage++) begin
      inflight = inflight + INFLIGHT_W'(meta_valid_r[stage]);
    end
  end

  // Every read in flight must find a free entry when its data arrives.
  assign room        = (32'(i_out_count) + 32'(inflight)) < OUT_DEPTH;

  // A packet's first beat waits for release FIFO room. No other charge is
  // pushed before this packet's own, so the room is still there at its last
  // beat, which never waits and leaves no gap inside the packet on the MAC.
  assign issue       = active_r && room && (!first_r || i_rel_room) && (!next_cell || link_ok);

  // A packet that aborts ends the fetch; otherwise a fatal error lets the
  // current packet finish and starts no other.
  assign halt        = halted_r || i_fatal || (issue && abort_now);
  assign load        = i_desc_valid && !halt && (!active_r || (issue && pkt_last));
  assign o_desc_take = load;

  assign o_rel_push  = issue && pkt_last;
  assign o_rel       = charge_r;

  // ---------------------------------------------------------------------------
  // Packet state
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      first_r     <= 1'b0;
      link_have_r <= 1'b0;
      halted_r    <= 1'b0;
    end else begin
      halted_r <= halt;
      if (load) begin
        active_r    <= 1'b1;
        link_have_r <= 1'b0;
      end else if (issue && pkt_last) begin
        active_r    <= 1'b0;
        link_have_r <= 1'b0;
      end else if (issue && next_cell) begin
        link_have_r <= 1'b0;
      end else if (i_link_rd_valid) begin
        link_have_r <= 1'b1;
      end
      if (load) begin
        first_r <= 1'b1;
      end else if (issue) begin
        first_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      flow_r <= i_desc.flow;
      len_r <= i_desc.info.len;
      ce_r <= i_desc.info.ce;
      charge_r <= i_desc.info.charge;
      cell_r <= i_desc.head;
      beat_r <= '0;
      left_r <= len_beats(i_desc.info.len);
    end else if (issue) begin
      left_r <= left_r - PKT_BEATS_W'(1);
      beat_r <= beat_r + BEAT_SEL_W'(1);
      if (next_cell) begin
        cell_r <= link_next;
      end
    end
    if (i_link_rd_valid) begin
      link_next_r <= i_link_rd_next;
      link_bad_r  <= i_link_rd_uncorr;
    end
  end

  // ---------------------------------------------------------------------------
  // Read, link and free requests
  // ---------------------------------------------------------------------------
  // The link of a cell is read with its first beat, four beats before it is
  // needed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r      <= 1'b0;
      link_rd_valid_r <= 1'b0;
      free_valid_r    <= 1'b0;
      meta_valid_r    <= '0;
    end else begin
      rd_valid_r      <= issue;
      link_rd_valid_r <= issue && (beat_r == '0) && (left_r > PKT_BEATS_W'(CELL_BEATS));
      free_valid_r    <= issue && cell_last;
      meta_valid_r    <= {meta_valid_r[RD_STAGES-2:0], issue};
    end
  end

  assign meta_new.last    = pkt_last;
  assign meta_new.aborted = abort_now;
  assign meta_new.ce      = ce_r;
  assign meta_new.cls     = charge_r.cls;
  assign meta_new.flow    = flow_r;
  assign meta_new.len     = len_r;

  always_ff @(posedge i_clk) begin
    rd_r.cell_id   <= cell_r;
    rd_r.beat      <= beat_r;
    link_rd_cell_r <= cell_r;
    free_cell_r    <= cell_r;
    meta_r         <= {meta_r[RD_STAGES-2:0], meta_new};
  end

  assign o_rd_valid      = rd_valid_r;
  assign o_rd            = rd_r;
  assign o_link_rd_valid = link_rd_valid_r;
  assign o_link_rd_cell  = link_rd_cell_r;
  assign o_free_valid    = free_valid_r;
  assign o_free_cell     = free_cell_r;
  assign o_meta_valid    = meta_valid_r[RD_STAGES-1];
  assign o_meta          = meta_r[RD_STAGES-1];

`ifndef SYNTHESIS
  ap_link_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_link_rd_valid |-> active_r && !link_have_r && (beat_r != '0));
  ap_link_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && next_cell && room |-> link_ok);
  ap_len_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> i_desc.info.len != '0);
  ap_no_start_halted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halted_r |-> !load);
  ap_halt_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    halted_r && !active_r |=> !active_r && !rd_valid_r && !link_rd_valid_r);
  ap_left_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> left_r != '0);
  ap_rel_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r && !first_r |-> i_rel_room);
`endif

endmodule
