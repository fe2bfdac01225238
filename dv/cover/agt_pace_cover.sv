// =============================================================================
// agt_pace_cover.sv : wheel and parking cover points, bound into agt_pace_wheel
// =============================================================================

module agt_pace_cover (
    input logic i_clk,
    input logic i_rst_n,

    // Filing outcomes of new and parked flows
    input logic i_file_pass,
    input logic i_file_wheel,
    input logic i_file_park,
    input logic i_refile_wheel,
    input logic i_refile_park,

    // Distance from the release pointer, in slots, at the horizon
    input logic i_dist_horizon_less_2,
    input logic i_dist_horizon_less_1,
    input logic i_dist_horizon,

    // Release of a filed flow
    input logic i_release
);

  cp_file_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_file_pass);
  cp_file_wheel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_file_wheel);
  cp_park :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_file_park);
  cp_refile_wheel :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refile_wheel);
  cp_refile_park :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refile_park);
  cp_horizon_less_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dist_horizon_less_2);
  cp_horizon_less_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dist_horizon_less_1);
  cp_horizon :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dist_horizon);
  cp_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_release);

endmodule

bind agt_pace_wheel agt_pace_cover u_cover (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_file_pass          (file_take && (op == OP_PASS)),
    .i_file_wheel         (file_take && (op == OP_FILE)),
    .i_file_park          (file_take && (op == OP_PARK)),
    .i_refile_wheel       (refile_take && (op == OP_FILE)),
    .i_refile_park        (refile_take && (op == OP_PARK)),
    .i_dist_horizon_less_2((file_take || refile_take) && (32'(cand_dist) == WHEEL_SLOTS - 2)),
    .i_dist_horizon_less_1((file_take || refile_take) && (32'(cand_dist) == WHEEL_SLOTS - 1)),
    .i_dist_horizon       ((file_take || refile_take) && (32'(cand_dist) == WHEEL_SLOTS)),
    .i_release            (o_release_valid && i_release_ready)
);
