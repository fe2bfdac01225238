// =============================================================================
// tb_cellbuf_freelist_fv.sv : random run of the free list properties
// =============================================================================

module tb_cellbuf_freelist_fv;

  import agt_pkg::*;

  localparam int unsigned CELLS = 16;
  localparam int unsigned CYCLES = 100000;
  localparam int unsigned RESET_AT = 40000;

  logic                  clk;
  logic                  rst_n;
  logic                  init_done;
  logic                  alloc_valid;
  logic [    CELL_W-1:0] alloc_cell;
  logic                  alloc_take;
  logic                  free_valid;
  logic [    CELL_W-1:0] free_cell;
  logic                  walk_valid;
  logic [    CELL_W-1:0] walk_cell;
  logic                  walk_ready;
  logic [CELL_CNT_W-1:0] free_count;
  logic                  ecc_corr;
  logic                  ecc_fatal;

  agt_cellbuf_freelist_fv #(
      .CELLS(CELLS)
  ) u_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_init_done  (init_done),
      .o_alloc_valid(alloc_valid),
      .o_alloc_cell (alloc_cell),
      .i_alloc_take (alloc_take),
      .i_free_valid (free_valid),
      .i_free_cell  (free_cell),
      .i_walk_valid (walk_valid),
      .i_walk_cell  (walk_cell),
      .o_walk_ready (walk_ready),
      .o_free_count (free_count),
      .o_ecc_corr   (ecc_corr),
      .o_ecc_fatal  (ecc_fatal)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned             seed;
  logic        [CELLS-1:0] owned;
  int unsigned             allocs;
  int unsigned             frees;
  int unsigned             walks;
  int unsigned             reuse_hits;
  int unsigned             full_hits;

  // A random owned cell other than the one excluded, or -1
  function automatic int pick_owned(input logic [CELLS-1:0] mask, input int exclude);
    int unsigned start;
    start = $urandom % CELLS;
    for (int unsigned step = 0; step < CELLS; step++) begin
      int unsigned id;
      id = (start + step) % CELLS;
      if (mask[id] && int'(id) != exclude) begin
        return int'(id);
      end
    end
    return -1;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n      = 1'b0;
    alloc_take = 1'b0;
    free_valid = 1'b0;
    free_cell  = '0;
    walk_valid = 1'b0;
    walk_cell  = '0;
    owned      = '0;
    allocs     = 0;
    frees      = 0;
    walks      = 0;
    reuse_hits = 0;
    full_hits  = 0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      logic              next_rst_n;
      logic              next_take;
      logic              next_free;
      logic [CELL_W-1:0] next_free_cell;
      logic              next_walk;
      logic [CELL_W-1:0] next_walk_cell;
      int                pick;

      // Transfers of this cycle, taken at the coming edge
      @(negedge clk);
      next_walk      = walk_valid;
      next_walk_cell = walk_cell;
      // Cases too deep for the formal covers
      if (rst_n && u_fv.alloc && u_fv.free_age_r[alloc_cell[3:0]] == 3'(u_fv.REUSE_GAP)) begin
        reuse_hits++;
      end
      if (rst_n && u_fv.owned == '1) begin
        full_hits++;
      end

      if (rst_n) begin
        if (alloc_take) begin
          owned[alloc_cell[3:0]] = 1'b1;
          allocs++;
        end
        if (free_valid) begin
          owned[free_cell[3:0]] = 1'b0;
          frees++;
        end
        if (walk_valid && walk_ready) begin
          owned[walk_cell[3:0]] = 1'b0;
          next_walk = 1'b0;
          walks++;
        end
      end

      // Reset at the start and once in mid-run
      next_rst_n = !(cycle < 3 || (cycle >= RESET_AT && cycle < RESET_AT + 2));
      if (!next_rst_n) begin
        owned     = '0;
        next_walk = 1'b0;
      end

      // Owned cells, less the ones already on their way back
      next_free = 1'b0;
      next_free_cell = '0;
      if (next_rst_n && !next_walk && ($urandom % 4) == 0) begin
        pick = pick_owned(owned, -1);
        if (pick >= 0) begin
          next_walk      = 1'b1;
          next_walk_cell = CELL_W'(pick);
        end
      end
      if (next_rst_n && ($urandom % 3) == 0) begin
        pick = pick_owned(owned, next_walk ? int'(next_walk_cell) : -1);
        if (pick >= 0) begin
          next_free      = 1'b1;
          next_free_cell = CELL_W'(pick);
        end
      end

      @(posedge clk);
      rst_n      <= next_rst_n;
      free_valid <= next_free;
      free_cell  <= next_free_cell;
      walk_valid <= next_walk;
      walk_cell  <= next_walk_cell;
      next_take = ($urandom % 2) == 0;
      alloc_take <= 1'b0;
      #1;
      alloc_take <= next_take && alloc_valid && rst_n;
    end

    if (reuse_hits == 0 || full_hits == 0) begin
      $display("FAIL tb_cellbuf_freelist_fv: %0d reuses at the earliest cycle, %0d full",
               reuse_hits, full_hits);
      $fatal(1);
    end
    $display(
        "PASS tb_cellbuf_freelist_fv seed %0d: %0d allocations, %0d frees, %0d walker frees, %0d earliest reuses, %0d cycles full",
        seed, allocs, frees, walks, reuse_hits, full_hits);
    $finish;
  end

endmodule
