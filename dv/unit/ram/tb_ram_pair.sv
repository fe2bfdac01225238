// =============================================================================
// tb_ram_pair.sv : one RAM macro tiling against a reference array
// =============================================================================

module tb_ram_pair #(
    parameter int unsigned DEPTH    = 1024,
    parameter int unsigned WIDTH    = 8,
    parameter bit          ONE_PORT = 1'b0,
    parameter int unsigned CYCLES   = 20000
) (
    input  logic        i_clk,
    input  int unsigned i_seed,
    output logic        o_done,
    output int unsigned o_errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] model_rdata;
  logic [ WIDTH-1:0] macro_rdata;

  // ---------------------------------------------------------------------------
  // Reference and wrapper
  // ---------------------------------------------------------------------------
  // The wrapper is built with AGT_ASAP7_MACROS, so it is the macro tiling.
  // The reference keeps the documented port behavior: read data one cycle
  // after the read and held until the next, the old word when a read meets a
  // write of its address.
  logic [WIDTH-1:0] ref_mem[DEPTH];

  if (ONE_PORT) begin : g_1p
    logic              req;
    logic [ADDR_W-1:0] addr;

    assign req  = re || we;
    assign addr = we ? waddr : raddr;

    always_ff @(posedge i_clk) begin
      if (req && we) begin
        ref_mem[addr] <= wdata;
      end
      if (req && !we) begin
        model_rdata <= ref_mem[addr];
      end
    end

    agt_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .i_clk  (i_clk),
        .i_req  (req),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(macro_rdata)
    );
  end else begin : g_1r1w
    always_ff @(posedge i_clk) begin
      if (we) begin
        ref_mem[waddr] <= wdata;
      end
      if (re) begin
        model_rdata <= ref_mem[raddr];
      end
    end

    agt_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .i_clk  (i_clk),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(macro_rdata),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Stimulus and compare
  // ---------------------------------------------------------------------------
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_idx = 0; bit_idx < WIDTH; bit_idx += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    int unsigned errors;
    int unsigned reads;
    int unsigned near;
    logic [ADDR_W-1:0] last_waddr;

    void'($urandom(i_seed + DEPTH + WIDTH));
    o_done     = 1'b0;
    o_errors   = 0;
    errors     = 0;
    reads      = 0;
    near       = 0;
    re         = 1'b0;
    we         = 1'b0;
    raddr      = '0;
    waddr      = '0;
    wdata      = '0;
    last_waddr = '0;

    // Every word written once
    for (int unsigned addr = 0; addr < DEPTH; addr++) begin
      @(negedge i_clk);
      we    = 1'b1;
      waddr = ADDR_W'(addr);
      wdata = random_word();
    end
    @(negedge i_clk);
    we = 1'b0;

    // Random reads and writes, a third of them on the address just written
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      if (cycle > 0 && reads > 0 && macro_rdata !== model_rdata) begin
        errors++;
        if (errors < 10) begin
          $display("FAIL tb_ram[%0d x %0d%s] cycle %0d: macro %h, model %h", DEPTH, WIDTH,
                   ONE_PORT ? " 1p" : "", cycle, macro_rdata, model_rdata);
        end
      end
      we = ($urandom_range(0, 2) == 0);
      waddr = ($urandom_range(0, 3) == 0) ? last_waddr : ADDR_W'($urandom);
      wdata = random_word();
      re = ($urandom_range(0, 3) != 0);
      raddr = ($urandom_range(0, 2) == 0) ? (($urandom_range(0, 1) == 0) ? waddr : last_waddr) :
          ADDR_W'($urandom);
      if (ONE_PORT && we) re = 1'b0;
      if (re) reads++;
      if (re && (raddr == waddr || raddr == last_waddr)) near++;
      if (we) last_waddr = waddr;
    end
    @(negedge i_clk);
    re = 1'b0;
    we = 1'b0;
    if (near < CYCLES / 10) begin
      errors++;
      $display("FAIL tb_ram[%0d x %0d]: %0d reads near a write", DEPTH, WIDTH, near);
    end
    $display("tb_ram[%0d x %0d%s]: %0d reads, %0d near a write, %0d errors", DEPTH, WIDTH,
             ONE_PORT ? " 1p" : "", reads, near, errors);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
