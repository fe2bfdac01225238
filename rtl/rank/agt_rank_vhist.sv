// =============================================================================
// agt_rank_vhist.sv : virtual time of the last 128 cycles
// =============================================================================

module agt_rank_vhist
  import agt_pkg::*;
  import agt_rank_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [TIME_W-1:0] i_now,

    // Virtual time seen in this cycle, and its move at the end of it
    input logic [NUM_CLASS-1:0][VALUE_W-1:0] i_vtime,
    input logic                              i_move_valid,
    input logic [  CLASS_W-1:0]              i_move_cls,
    input logic                              i_move_lap,

    // Time cycle of the request that enters or repeats the lookup stage
    input logic                   i_accept,
    input logic [     TIME_W-1:0] i_accept_time,
    input logic                   i_stall,
    input logic [HIST_ADDR_W-1:0] i_stall_addr,

    // Virtual time per class for the lookup stage
    output logic [NUM_CLASS-1:0][VALUE_W-1:0] o_vtime
);

  localparam int unsigned FILL_W = HIST_ADDR_W + 1;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Fill count
  logic [     FILL_W-1:0]                  fill_r;
  logic                                    hist_full;

  // Memory ports
  logic                                    read_en;
  logic [HIST_ADDR_W-1:0]                  read_addr;
  logic [  NUM_CLASS-1:0][    VALUE_W-1:0] hist_rdata;

  // Age of the time cycle at the lookup
  logic [     TIME_W-1:0]                  accept_age;
  logic                                    window_r;
  logic [HIST_ADDR_W-1:0]                  age_r;

  // Move of the previous cycle
  logic                                    last_valid_r;
  logic [    CLASS_W-1:0]                  last_cls_r;
  logic [    VALUE_W-1:0]                  last_value_r;

  // Cycles since each lap count moved
  logic [  NUM_CLASS-1:0][HIST_ADDR_W-1:0] lap_age_r;

  // Selection
  logic [  NUM_CLASS-1:0]                  use_hist;
  logic [  NUM_CLASS-1:0][    VALUE_W-1:0] last_vtime;

  // ---------------------------------------------------------------------------
  // Fill count
  // ---------------------------------------------------------------------------
  // Words written before reset hold no valid virtual time, so no word is
  // used until every word has been written since.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else if (!fill_r[FILL_W-1]) begin
      fill_r <= fill_r + FILL_W'(1);
    end
  end

  assign hist_full = fill_r[FILL_W-1];

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------
  // The word at i_now holds the virtual time a lookup in this cycle sees. A
  // stalled lookup reads again, so the word always comes from the cycle
  // before the lookup and holds every cycle up to two before it.
  assign read_en   = i_accept || i_stall;
  assign read_addr = i_stall ? i_stall_addr : i_accept_time[HIST_ADDR_W-1:0];

  // Written in every cycle out of reset, which the wrapper's reset of its
  // row enables already gives. The enable is the reset net and not a
  // constant, because synthesis keeps the wrapper as a module and does not
  // fold a constant port, which left the hold muxes of its write registers
  // on one unbuffered net.
  agt_ram_1r1w #(
      .DEPTH(HIST_DEPTH),
      .WIDTH(HIST_W)
  ) u_hist_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_re   (read_en),
      .i_raddr(read_addr),
      .o_rdata(hist_rdata),
      .i_we   (i_rst_n),
      .i_waddr(i_now[HIST_ADDR_W-1:0]),
      .i_wdata(i_vtime)
  );

  // ---------------------------------------------------------------------------
  // Age at the lookup
  // ---------------------------------------------------------------------------
  // The age is taken for the cycle after the accept, and ages 0 to 127 are
  // in the window. A stall adds one, and an age of 127 then wraps to 0,
  // which selects V of the lookup cycle as a time cycle 128 cycles back
  // requires. The window holds only in the cycle after a read.
  assign accept_age = i_now - i_accept_time + TIME_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= 1'b0;
    end else if (i_accept) begin
      window_r <= (accept_age < TIME_W'(HIST_DEPTH));
    end else if (!i_stall) begin
      window_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      age_r <= accept_age[HIST_ADDR_W-1:0];
    end else if (i_stall) begin
      age_r <= age_r + HIST_ADDR_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  // The memory word of the cycle before the lookup is written in the read
  // cycle and not returned, so that cycle is rebuilt from the one class
  // that moved at its end.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else begin
      last_valid_r <= i_move_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    last_cls_r   <= i_move_cls;
    last_value_r <= i_vtime[i_move_cls];
  end

  // ---------------------------------------------------------------------------
  // Lap guard
  // ---------------------------------------------------------------------------
  // A count of 0 means the lap count moved at the end of the previous cycle,
  // and the count stops at 127.
  for (genvar cls = 0; cls < NUM_CLASS; cls++) begin : g_lap_age
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lap_age_r[cls] <= '0;
      end else if (i_move_valid && i_move_lap && (i_move_cls == CLASS_W'(cls))) begin
        lap_age_r[cls] <= '0;
      end else if (lap_age_r[cls] != '1) begin
        lap_age_r[cls] <= lap_age_r[cls] + HIST_ADDR_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Selection per class
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      use_hist[cls]   = hist_full && window_r && (age_r != '0) && (age_r <= lap_age_r[cls]);

      last_vtime[cls] = i_vtime[cls];
      if (last_valid_r && (last_cls_r == CLASS_W'(cls))) begin
        last_vtime[cls] = last_value_r;
      end

      o_vtime[cls] = i_vtime[cls];
      if (use_hist[cls]) begin
        o_vtime[cls] = (age_r == HIST_ADDR_W'(1)) ? last_vtime[cls] : hist_rdata[cls];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  ap_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_accept && i_stall));
  ap_window_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_r |-> $past(read_en));

  // A time cycle from the history is in the lap of V and not after it.
  for (genvar cls = 0; cls < NUM_CLASS; cls++) begin : g_check
    ap_same_lap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      use_hist[cls] |-> (o_vtime[cls][VALUE_W-1-:QUARTER_W] == i_vtime[cls][VALUE_W-1-:QUARTER_W]));
    ap_not_ahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) use_hist[cls] |-> !serial_lt(
        i_vtime[cls], o_vtime[cls]
    ));
  end
`endif

endmodule
