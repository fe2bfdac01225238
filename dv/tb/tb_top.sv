// =============================================================================
// tb_top.sv : top-level testbench of agt_top
// =============================================================================
module tb_top #(
  parameter int FLOWS       = 16384,
  parameter int CELLS       = 8192,
  parameter int TIERS       = 32,
  parameter int WHEEL_SLOTS = 4096,
  parameter int SLOT_CYCLES = 256
);
  import agt_model_pkg::*;
  import agt_tb_pkg::*;

  localparam int NSRC = 4;

  // ---------------------------------------------------------------------------
  // Clock, 400 MHz
  // ---------------------------------------------------------------------------
  logic clk;
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  agt_sys_if sys (.clk(clk));
  agt_src_if src0 (.clk(clk));
  agt_src_if src1 (.clk(clk));
  agt_src_if src2 (.clk(clk));
  agt_src_if src3 (.clk(clk));
  agt_mac_if mac (.clk(clk));
  agt_apb_if apb (.clk(clk));

  // ---------------------------------------------------------------------------
  // Port bundles
  // ---------------------------------------------------------------------------
  logic [NSRC-1:0]        src_tvalid;
  logic [NSRC-1:0]        src_tready;
  logic [NSRC-1:0]        src_tlast;
  logic [NSRC-1:0][511:0] src_tdata;
  logic [NSRC-1:0][63:0]  src_tkeep;
  logic [NSRC-1:0][31:0]  src_tuser;
  logic [NSRC-1:0][7:0]   src_xoff;

  assign src_tvalid = {src3.tvalid, src2.tvalid, src1.tvalid, src0.tvalid};
  assign src_tlast  = {src3.tlast, src2.tlast, src1.tlast, src0.tlast};
  assign src_tdata  = {src3.tdata, src2.tdata, src1.tdata, src0.tdata};
  assign src_tkeep  = {src3.tkeep, src2.tkeep, src1.tkeep, src0.tkeep};
  assign src_tuser  = {src3.tuser, src2.tuser, src1.tuser, src0.tuser};
  assign src0.tready = src_tready[0];
  assign src1.tready = src_tready[1];
  assign src2.tready = src_tready[2];
  assign src3.tready = src_tready[3];
  assign src0.xoff   = src_xoff[0];
  assign src1.xoff   = src_xoff[1];
  assign src2.xoff   = src_xoff[2];
  assign src3.xoff   = src_xoff[3];

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  agt_top #(
    .FLOWS       (FLOWS),
    .CELLS       (CELLS),
    .TIERS       (TIERS),
    .WHEEL_SLOTS (WHEEL_SLOTS),
    .SLOT_CYCLES (SLOT_CYCLES)
  ) u_dut (
    .i_clk         (clk),
    .i_rst_n       (sys.rst_n),
    .i_src_tvalid  (src_tvalid),
    .o_src_tready  (src_tready),
    .i_src_tlast   (src_tlast),
    .i_src_tdata   (src_tdata),
    .i_src_tkeep   (src_tkeep),
    .i_src_tuser   (src_tuser),
    .o_src_xoff    (src_xoff),
    .o_mac_tvalid  (mac.tvalid),
    .i_mac_tready  (mac.tready),
    .o_mac_tlast   (mac.tlast),
    .o_mac_tdata   (mac.tdata),
    .o_mac_tkeep   (mac.tkeep),
    .o_mac_tuser   (mac.tuser),
    .i_mac_pause   (mac.pause),
    .i_apb_psel    (apb.psel),
    .i_apb_penable (apb.penable),
    .i_apb_pwrite  (apb.pwrite),
    .i_apb_paddr   (apb.paddr),
    .i_apb_pwdata  (apb.pwdata),
    .i_apb_pstrb   (apb.pstrb),
    .i_apb_pprot   (apb.pprot),
    .o_apb_pready  (apb.pready),
    .o_apb_prdata  (apb.prdata),
    .o_apb_pslverr (apb.pslverr),
    .o_irq         (apb.irq)
  );

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  longint max_cycles;

  initial begin
    virtual agt_src_if src_vif [NSRC];
    agt_env            env;
    string             test;
    int                seed;

    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    tb_test = test;

    sys.rst_n   = 1'b0;
    mac.tready  = 1'b0;
    mac.pause   = '0;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    src_vif[0]  = src0;
    src_vif[1]  = src1;
    src_vif[2]  = src2;
    src_vif[3]  = src3;
    $display("INFO  [%s] seed %0d, FLOWS %0d CELLS %0d TIERS %0d", test, seed, FLOWS, CELLS, TIERS);

    env = new(sys, src_vif, mac, apb, FLOWS, CELLS, TIERS, seed);
    run_test(test, env);
    env.report();
    if (tb_errors != 0) $fatal(1, "test %s failed", test);
    $finish;
  end

  // Watchdog
  always @(posedge clk)
    if (sys.cycle > max_cycles) begin
      $display("ERROR [%s] watchdog: %0d cycles", tb_test, max_cycles);
      $display("FAIL %s watchdog", tb_test);
      $fatal(1, "watchdog");
    end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Outputs low from the second cycle of a reset on
  a_reset_outputs: assert property (@(posedge clk) sys.cycle > 2 && !sys.rst_n && $past(!sys.rst_n) |->
                                    src_tready == '0 && !mac.tvalid && !apb.pready && !apb.irq)
    else $error("outputs not low during reset");

  a_mac_hold: assert property (@(posedge clk) disable iff (!sys.rst_n)
                               mac.tvalid && !mac.tready |=> mac.tvalid && $stable(mac.tdata) &&
                               $stable(mac.tkeep) && $stable(mac.tlast) && $stable(mac.tuser))
    else $error("MAC payload not held under backpressure");

  a_mac_in_packet: assert property (@(posedge clk) disable iff (!sys.rst_n)
                                    mac.tvalid && mac.tready && !mac.tlast |=> mac.tvalid)
    else $error("MAC TVALID low inside a packet");

  a_mac_known: assert property (@(posedge clk) disable iff (!sys.rst_n) !$isunknown(mac.tvalid))
    else $error("MAC TVALID unknown");

  a_src_ready_known: assert property (@(posedge clk) disable iff (!sys.rst_n) !$isunknown(src_tready))
    else $error("source TREADY unknown");

  a_apb_known: assert property (@(posedge clk) disable iff (!sys.rst_n)
                                apb.psel |-> !$isunknown(apb.pready))
    else $error("APB PREADY unknown");
endmodule
