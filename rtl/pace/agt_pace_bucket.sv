// =============================================================================
// agt_pace_bucket.sv : one token bucket
// =============================================================================

module agt_pace_bucket
  import agt_pkg::*;
  import agt_pace_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic        [ RATE_W-1:0] i_rate,
    input  logic        [BURST_W-1:0] i_burst,
    input  logic signed [DELTA_W-1:0] i_delta,
    output logic                      o_below,
    output logic                      o_above,
    output logic signed [LEVEL_W-1:0] o_level
);

  logic signed [LEVEL_W-1:0] level_r;
  logic signed [LEVEL_W-1:0] rate;
  logic signed [LEVEL_W-1:0] burst;
  logic signed [LEVEL_W-1:0] delta;
  logic signed [LEVEL_W-1:0] refilled;
  logic signed [LEVEL_W-1:0] capped;
  logic signed [LEVEL_W-1:0] headroom;
  logic                      at_floor;
  logic                      enable;

  assign enable = (i_rate != '0);
  assign rate   = LEVEL_W'(i_rate);
  assign burst  = LEVEL_W'({i_burst, {RATE_FRAC_W{1'b0}}});

  // Charges stop at the floor (-2^20 bytes) so that the level cannot wrap.
  assign at_floor = level_r[LEVEL_W-1] && !level_r[LEVEL_W-2];
  assign delta    = (at_floor && i_delta[DELTA_W-1]) ? '0
                                                     : LEVEL_W'(i_delta) <<< RATE_FRAC_W;

  // Refill and charge in one step: the cap is picked by a parallel compare.
  assign headroom = burst - level_r - rate;
  assign refilled = level_r + rate + delta;
  assign capped   = burst + delta;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !enable) begin
      level_r <= '0;
    end else begin
      level_r <= headroom[LEVEL_W-1] ? capped : refilled;
    end
  end

  assign o_below = enable && level_r[LEVEL_W-1];
  assign o_above = enable && !level_r[LEVEL_W-1] && (level_r != '0);
  assign o_level = level_r;

`ifndef SYNTHESIS
  ap_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enable |-> (level_r < (burst + (LEVEL_W'(1) <<< (LEN_W + RATE_FRAC_W + 1)))));
`endif

endmodule
