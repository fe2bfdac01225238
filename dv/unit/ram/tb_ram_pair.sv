// =============================================================================
// tb_ram_pair.sv : one RAM wrapper against a reference array
// =============================================================================

module tb_ram_pair #(
    parameter int unsigned DEPTH        = 1024,
    parameter int unsigned WIDTH        = 8,
    parameter bit          ONE_PORT     = 1'b0,
    parameter int unsigned READ_LATENCY = 1,
    parameter int unsigned CYCLES       = 20000
) (
    input  logic        i_clk,
    input  int unsigned i_seed,
    output logic        o_done,
    output int unsigned o_errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned HISTORY = 4;

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] ref_rdata;
  logic [ WIDTH-1:0] dut_rdata;

  // ---------------------------------------------------------------------------
  // Reference and wrapper
  // ---------------------------------------------------------------------------
  // The reference states the port rule of both wrappers: a read in cycle t
  // returns the word as written by every write before cycle t, in cycle
  // t + READ_LATENCY, and keeps it until the next read returns.
  logic [WIDTH-1:0] ref_mem       [DEPTH];
  logic [WIDTH-1:0] ref_early_r;
  logic [WIDTH-1:0] ref_late_r;
  logic             ref_read_r;
  logic             ref_read;
  logic [ADDR_W-1:0] ref_raddr;

  assign ref_read  = re && !(ONE_PORT && we);
  assign ref_raddr = raddr;

  always_ff @(posedge i_clk) begin
    if (we) begin
      ref_mem[waddr] <= wdata;
    end
    if (ref_read) begin
      ref_early_r <= ref_mem[ref_raddr];
    end
    ref_read_r <= ref_read;
    if (ref_read_r) begin
      ref_late_r <= ref_early_r;
    end
  end

  assign ref_rdata = (READ_LATENCY == 2) ? ref_late_r : ref_early_r;

  if (ONE_PORT) begin : g_1p
    agt_ram_1p #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_dut (
        .i_clk  (i_clk),
        .i_req  (re || we),
        .i_we   (we),
        .i_addr (we ? waddr : raddr),
        .i_wdata(wdata),
        .o_rdata(dut_rdata)
    );
  end else begin : g_1r1w
    // The schedule of each tiling: reads that meet the staged write of their
    // macro word (the collision the wrappers avoid), reads that meet the held
    // write, new writes joined to the held one, and held writes left waiting
    // for a staged write of their group. The split shapes have two tilings.
    localparam int unsigned PARTS = ((WIDTH > 64) && (WIDTH % 64 != 0) && (WIDTH % 64 <= 32)) ? 2 : 1;

    for (genvar part = 0; part < PARTS; part++) begin : g_part
      always @(posedge i_clk) begin
        if (counting) begin
          packed_part[part] = ($bits(u_dut.g_tiled.g_part[part].held_mask_r) > 1);
          if (u_dut.g_tiled.g_part[part].cur_block) staged_meets[part]++;
          if (u_dut.g_tiled.g_part[part].held_block) held_meets[part]++;
          if (u_dut.g_tiled.g_part[part].merge) joins[part]++;
          if (u_dut.g_tiled.g_part[part].held_valid_r && !u_dut.g_tiled.g_part[part].held_block
              && !u_dut.g_tiled.g_part[part].held_write) begin
            group_waits[part]++;
          end
        end
      end
    end

    agt_ram_1r1w #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .READ_LATENCY(READ_LATENCY)
    ) u_dut (
        .i_clk  (i_clk),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(dut_rdata),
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

  // Reads at each distance from a write of the same address, distance 0
  // being a write in the same cycle
  int unsigned near[HISTORY];

  // Schedule events per tiling, counted in the random phase
  logic        counting;
  int unsigned parts;
  logic        packed_part [2];
  int unsigned staged_meets[2];
  int unsigned held_meets  [2];
  int unsigned joins       [2];
  int unsigned group_waits [2];

  initial begin
    int unsigned       errors;
    int unsigned       reads;
    int unsigned       first_read;
    int unsigned       distance;
    int unsigned       burst;
    int unsigned       window;
    logic [ADDR_W-1:0] base;
    logic              hist_we  [HISTORY];
    logic [ADDR_W-1:0] hist_addr[HISTORY];

    void'($urandom(i_seed + DEPTH + WIDTH + READ_LATENCY));
    counting   = 1'b0;
    parts      = (!ONE_PORT && (WIDTH > 64) && (WIDTH % 64 != 0) && (WIDTH % 64 <= 32)) ? 2 : 1;
    burst      = 0;
    window     = 15;
    base       = '0;
    for (int unsigned part = 0; part < 2; part++) begin
      packed_part[part]  = 1'b0;
      staged_meets[part] = 0;
      held_meets[part]   = 0;
      joins[part]        = 0;
      group_waits[part]  = 0;
    end
    o_done     = 1'b0;
    o_errors   = 0;
    errors     = 0;
    reads      = 0;
    first_read = 0;
    re         = 1'b0;
    we         = 1'b0;
    raddr      = '0;
    waddr      = '0;
    wdata      = '0;
    for (int unsigned idx = 0; idx < HISTORY; idx++) begin
      near[idx]      = 0;
      hist_we[idx]   = 1'b0;
      hist_addr[idx] = '0;
    end

    // Every word written once
    for (int unsigned addr = 0; addr < DEPTH; addr++) begin
      @(negedge i_clk);
      we    = 1'b1;
      waddr = ADDR_W'(addr);
      wdata = random_word();
    end
    @(negedge i_clk);
    we = 1'b0;

    // Random reads and writes. A third of the reads go to the address of a
    // write in the same cycle or one of the three before, and a sixth to
    // another address of the same macro word as the write one cycle before
    // (one to three low address bits changed). Bursts of 32 cycles read and
    // write 4 or 16 neighbouring addresses, so that reads meet held writes,
    // new writes join them and writes queue in one macro row.
    counting = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      if (reads > 0 && cycle >= first_read + READ_LATENCY && dut_rdata !== ref_rdata) begin
        errors++;
        if (errors < 10) begin
          $display("FAIL tb_ram[%0d x %0d%s latency %0d] cycle %0d: wrapper %h, reference %h",
                   DEPTH, WIDTH, ONE_PORT ? " 1p" : "", READ_LATENCY, cycle, dut_rdata, ref_rdata);
        end
      end
      for (int unsigned idx = HISTORY - 1; idx > 0; idx--) begin
        hist_we[idx]   = hist_we[idx-1];
        hist_addr[idx] = hist_addr[idx-1];
      end
      we    = ($urandom_range(0, 1) == 0);
      waddr = ADDR_W'($urandom);
      wdata = random_word();
      re    = ONE_PORT ? !we : ($urandom_range(0, 3) != 0);
      raddr = ADDR_W'($urandom);
      distance = $urandom_range(ONE_PORT ? 1 : 0, HISTORY - 1);
      if (burst == 0 && $urandom_range(0, 99) == 0) begin
        burst  = 32;
        window = ($urandom_range(0, 1) == 0) ? 3 : 15;
        base   = ADDR_W'($urandom) & ~ADDR_W'(window);
      end
      if (burst > 0) begin
        burst--;
        waddr = base | ADDR_W'($urandom_range(0, window));
        raddr = base | ADDR_W'($urandom_range(0, window));
      end else if ($urandom_range(0, 2) == 0) begin
        if (distance == 0) begin
          raddr = waddr;
        end else if (hist_we[distance]) begin
          raddr = hist_addr[distance];
        end
      end else if ($urandom_range(0, 3) == 0 && hist_we[1]) begin
        raddr = hist_addr[1] ^ ADDR_W'($urandom_range(1, 7) >> $urandom_range(0, 2));
      end
      hist_we[0]   = we;
      hist_addr[0] = waddr;
      if (re) begin
        if (reads == 0) first_read = cycle;
        reads++;
        for (int unsigned idx = 0; idx < HISTORY; idx++) begin
          if (hist_we[idx] && hist_addr[idx] == raddr) near[idx]++;
        end
      end
    end
    @(negedge i_clk);
    counting = 1'b0;
    re = 1'b0;
    we = 1'b0;
    repeat (READ_LATENCY) @(negedge i_clk);
    if (dut_rdata !== ref_rdata) errors++;

    for (int unsigned idx = ONE_PORT ? 1 : 0; idx < HISTORY; idx++) begin
      if (near[idx] < CYCLES / 80) begin
        errors++;
        $display("FAIL tb_ram[%0d x %0d latency %0d]: %0d reads at distance %0d from a write",
                 DEPTH, WIDTH, READ_LATENCY, near[idx], idx);
      end
    end
    // Every tiling meets the collision, and a packed one also the held cases
    for (int unsigned part = 0; part < parts && !ONE_PORT; part++) begin
      if (staged_meets[part] < CYCLES / 100
          || (packed_part[part] && (held_meets[part] < CYCLES / 1000
          || joins[part] < CYCLES / 1000 || group_waits[part] < CYCLES / 1000))) begin
        errors++;
        $display("FAIL tb_ram[%0d x %0d latency %0d] tiling %0d: %0d/%0d/%0d/%0d reads meeting staged/held writes, joins, group waits",
                 DEPTH, WIDTH, READ_LATENCY, part, staged_meets[part], held_meets[part],
                 joins[part], group_waits[part]);
      end
    end
    for (int unsigned part = 0; part < parts && !ONE_PORT; part++) begin
      $display("tb_ram[%0d x %0d latency %0d] tiling %0d%s: %0d/%0d/%0d/%0d reads meeting staged/held writes, joins, group waits",
               DEPTH, WIDTH, READ_LATENCY, part, packed_part[part] ? " (packed)" : "",
               staged_meets[part], held_meets[part], joins[part], group_waits[part]);
    end
    $display("tb_ram[%0d x %0d%s latency %0d]: %0d reads, %0d/%0d/%0d/%0d at distance 0/1/2/3 from a write, %0d errors",
             DEPTH, WIDTH, ONE_PORT ? " 1p" : "", READ_LATENCY, reads, near[0], near[1], near[2],
             near[3], errors);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
