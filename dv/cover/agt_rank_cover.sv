// =============================================================================
// agt_rank_cover.sv : rank program and lap cover points, bound into agt_rank
// =============================================================================

module agt_rank_cover
  import agt_pkg::*;
  import agt_rank_pkg::LAP_W;
(
    input logic i_clk,
    input logic i_rst_n,

    // Ports of agt_rank
    input logic                       o_app_valid,
    input tier_app_t                  o_app,
    input logic                       i_app_ready,
    input class_cfg_t [NUM_CLASS-1:0] i_class_cfg,

    // Virtual time and laps, ports of agt_rank_vtime
    input logic [NUM_CLASS-1:0][VALUE_W-1:0] vtime,
    input logic [NUM_CLASS-1:0][  LAP_W-1:0] lap,

    // Finish tag in a later lap than its start
    input logic i_finish_lap_ahead,

    // Start tag taken as V + START_LEAD
    input logic i_start_limited
);

  // ---------------------------------------------------------------------------
  // Terms
  // ---------------------------------------------------------------------------
  logic                                append;
  rank_prog_e                          prog;
  logic                                lap_change;
  logic                                vtime_wrap;
  logic [NUM_CLASS-1:0][  LAP_W-1:0]   lap_r;
  logic [NUM_CLASS-1:0][VALUE_W-1:0]   vtime_r;

  assign append = o_app_valid && i_app_ready;
  assign prog   = i_class_cfg[o_app.list[LIST_W-1-:CLASS_W]].prog;

  // Reset to the values agt_rank_vtime resets to. Without it, the first cycle
  // after a one-cycle reset compares them with the values of the reset cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lap_r   <= '0;
      vtime_r <= '0;
    end else begin
      lap_r   <= lap;
      vtime_r <= vtime;
    end
  end

  always_comb begin
    lap_change   = 1'b0;
    vtime_wrap = 1'b0;
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      lap_change   = lap_change || (lap[cls] != lap_r[cls]);
      vtime_wrap = vtime_wrap || (vtime_r[cls][VALUE_W-1] && !vtime[cls][VALUE_W-1]
                                  && (vtime[cls] < vtime_r[cls]));
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cp_prog_start_tag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) append && prog == RANK_START_TAG);
  cp_prog_finish_tag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) append && prog == RANK_FINISH_TAG);
  cp_prog_arrival :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) append && prog == RANK_ARRIVAL);
  cp_prog_pacing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) append && prog == RANK_PACING);
  cp_prog_constant :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) append && prog == RANK_CONSTANT);
  cp_lap_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lap_change);
  cp_vtime_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) vtime_wrap);
  cp_finish_lap_ahead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_finish_lap_ahead);
  cp_start_limited :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start_limited);

endmodule

bind agt_rank agt_rank_cover u_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .o_app_valid       (o_app_valid),
    .o_app             (o_app),
    .i_app_ready       (i_app_ready),
    .i_class_cfg       (i_class_cfg),
    .vtime             (vtime),
    .lap               (lap),
    .i_finish_lap_ahead(tag_valid_r && (tag_finish_lap != tag_start_lap)),
    .i_start_limited   (tag_valid_r && tag_take_prev && tag_far_r)
);
