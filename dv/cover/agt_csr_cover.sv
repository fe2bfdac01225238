// =============================================================================
// agt_csr_cover.sv : register access cover points, bound into agt_csr_apb
// =============================================================================

module agt_csr_cover
  import agt_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_apb_psel,
    input logic                  i_apb_penable,
    input logic                  i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic                  o_apb_pready,
    input logic                  o_apb_pslverr,
    input logic                  i_init_done
);

  logic access;
  logic done;
  logic flow_region;
  logic class_cfg;

  assign access      = i_apb_psel && i_apb_penable;
  assign done        = access && o_apb_pready;
  assign flow_region = (i_apb_paddr[19:17] == 3'b010) || (i_apb_paddr[19:17] == 3'b100);
  assign class_cfg   = (i_apb_paddr[19:9] == 11'h008) && (i_apb_paddr[5:0] == 6'h00);

  cp_flow_access_before_init :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    access && !o_apb_pready && flow_region && !i_init_done);
  cp_class_cfg_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    done && i_apb_pwrite && class_cfg && o_apb_pslverr);
  cp_class_cfg_written :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    done && i_apb_pwrite && class_cfg && !o_apb_pslverr);

endmodule

bind agt_csr_apb agt_csr_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_apb_psel   (i_apb_psel),
    .i_apb_penable(i_apb_penable),
    .i_apb_pwrite (i_apb_pwrite),
    .i_apb_paddr  (i_apb_paddr),
    .o_apb_pready (o_apb_pready),
    .o_apb_pslverr(o_apb_pslverr),
    .i_init_done  (i_init_done)
);
