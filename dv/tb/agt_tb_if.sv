// =============================================================================
// agt_tb_if.sv : testbench interfaces of the block ports
// =============================================================================

// -----------------------------------------------------------------------------
// Clock, reset and cycle count
// -----------------------------------------------------------------------------
interface agt_sys_if (
  input logic clk
);
  logic   rst_n;
  longint cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface

// -----------------------------------------------------------------------------
// One AXI4-Stream source
// -----------------------------------------------------------------------------
interface agt_src_if (
  input logic clk
);
  logic         tvalid;
  logic         tready;
  logic         tlast;
  logic [511:0] tdata;
  logic [63:0]  tkeep;
  logic [31:0]  tuser;
  logic [7:0]   xoff;
endinterface

// -----------------------------------------------------------------------------
// MAC port
// -----------------------------------------------------------------------------
interface agt_mac_if (
  input logic clk
);
  logic         tvalid;
  logic         tready;
  logic         tlast;
  logic [511:0] tdata;
  logic [63:0]  tkeep;
  logic [4:0]   tuser;
  logic [7:0]   pause;
endinterface

// -----------------------------------------------------------------------------
// APB4 and interrupt
// -----------------------------------------------------------------------------
interface agt_apb_if (
  input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [19:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;
endinterface
