// =============================================================================
// agt_cellbuf_cover.sv : bank skid cover points, bound into agt_cellbuf_data
// =============================================================================

module agt_cellbuf_cover
  import agt_pkg::*;
#(
    parameter int unsigned BANKS = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_wr_valid,
    input logic [BANKS-1:0] skid_room
);

  if (BANKS != 4) begin : g_bad_banks
    $error("agt_cellbuf_cover: the cover points name four banks");
  end

  // Cover points in a generate loop are merged into one by Verilator, so every bank is
  // written out.
  cp_skid_full_bank_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && !skid_room[0]);
  cp_skid_full_bank_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && !skid_room[1]);
  cp_skid_full_bank_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && !skid_room[2]);
  cp_skid_full_bank_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && !skid_room[3]);

endmodule

bind agt_cellbuf_data agt_cellbuf_cover #(
    .BANKS(BANKS)
) u_cover (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_wr_valid(i_wr_valid),
    .skid_room (skid_room)
);
