// =============================================================================
// agt_cellbuf_freelist_fv.sv : free list properties at sixteen cells
// =============================================================================

module agt_cellbuf_freelist_fv
  import agt_pkg::*;
#(
    parameter int unsigned CELLS    = 16,
    parameter int unsigned PF_DEPTH = 16
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Allocation
    output logic              o_alloc_valid,
    output logic [CELL_W-1:0] o_alloc_cell,
    input  logic              i_alloc_take,

    // Frees
    input  logic              i_free_valid,
    input  logic [CELL_W-1:0] i_free_cell,
    input  logic              i_walk_valid,
    input  logic [CELL_W-1:0] i_walk_cell,
    output logic              o_walk_ready,

    // Status
    output logic [CELL_CNT_W-1:0] o_free_count,
    output logic                  o_ecc_corr,
    output logic                  o_ecc_fatal
);

  localparam int unsigned ADDR_W = $clog2(CELLS);
  localparam int unsigned CNT_W = $clog2(CELLS + 1);
  localparam int unsigned PF_PTR_W = $clog2(PF_DEPTH);
  localparam int unsigned PF_CNT_W = $clog2(PF_DEPTH + 1);
  localparam int unsigned CODE_W = agt_secded_pkg::code_bits(CELL_W);
  localparam int unsigned FREE_DELAY = CB_RD_LAT;
  localparam int unsigned AGE_W = 3;

  // Earliest allocation after an egress free, in cycles
  localparam int unsigned REUSE_GAP = 5;

  // The used places are found with wrapping pointer differences
  if ((CELLS & (CELLS - 1)) != 0 || (PF_DEPTH & (PF_DEPTH - 1)) != 0) begin : g_bad_size
    $error("agt_cellbuf_freelist_fv: CELLS and PF_DEPTH must be powers of two");
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  agt_cellbuf_freelist #(
      .CELLS   (CELLS),
      .PF_DEPTH(PF_DEPTH)
  ) u_freelist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (o_init_done),
      .o_alloc_valid(o_alloc_valid),
      .o_alloc_cell (o_alloc_cell),
      .i_alloc_take (i_alloc_take),
      .i_free_valid (i_free_valid),
      .i_free_cell  (i_free_cell),
      .i_walk_valid (i_walk_valid),
      .i_walk_cell  (i_walk_cell),
      .o_walk_ready (o_walk_ready),
      .o_push_valid (),
      .o_push_cell  (),
      .o_list_cells (),
      .o_free_count (o_free_count),
      .o_ecc_corr   (o_ecc_corr),
      .o_ecc_fatal  (o_ecc_fatal),
      .i_ecc_inject ('0),
      .o_injected   (),
      .o_ecc_capt   ()
  );

  // Views of the free list state
  logic                              init_done;
  logic [    ADDR_W-1:0]             init_cell;
  logic [FREE_DELAY-1:0]             delay_valid;
  logic [FREE_DELAY-1:0][CELL_W-1:0] delay_cell;
  logic [    ADDR_W-1:0]             list_wr_ptr;
  logic [    ADDR_W-1:0]             list_rd_ptr;
  logic [     CNT_W-1:0]             list_count;
  logic [    CODE_W-1:0]             list_mem    [   CELLS];
  logic                              rd_pending;
  logic [    CODE_W-1:0]             rd_code;
  logic [  PF_PTR_W-1:0]             pf_wr_ptr;
  logic [  PF_PTR_W-1:0]             pf_rd_ptr;
  logic [  PF_CNT_W-1:0]             pf_count;
  logic [    CELL_W-1:0]             pf_mem      [PF_DEPTH];

  assign init_done   = u_freelist.init_done_r;
  assign init_cell   = u_freelist.init_cell_r;
  assign delay_valid = u_freelist.delay_valid_r;
  assign delay_cell  = u_freelist.delay_cell_r;
  assign list_wr_ptr = u_freelist.wr_ptr_r;
  assign list_rd_ptr = u_freelist.rd_ptr_r;
  assign list_count  = u_freelist.list_count_r;
  assign list_mem    = u_freelist.u_list_ram.g_model.mem_r;
  assign rd_pending  = u_freelist.rd_pending_r;
  assign rd_code     = u_freelist.u_list_ram.g_model.rdata_r;
  assign pf_wr_ptr   = u_freelist.u_prefetch.wr_ptr_r;
  assign pf_rd_ptr   = u_freelist.u_prefetch.rd_ptr_r;
  assign pf_count    = u_freelist.u_prefetch.count_r;
  assign pf_mem      = u_freelist.u_prefetch.data_r;

  // List word of every cell id
  logic [CELLS-1:0][CODE_W-1:0] cell_code;

  for (genvar id = 0; id < CELLS; id++) begin : g_code
    agt_secded_enc #(
        .DATA_W(CELL_W)
    ) u_enc (
        .i_data(CELL_W'(id)),
        .o_code(cell_code[id])
    );
  end

  // ---------------------------------------------------------------------------
  // Free places
  // ---------------------------------------------------------------------------
  // Every place that can hold a free cell: list words, the list read in
  // flight, prefetch entries and the free delay line. Two more codes stand
  // for a cell owned by the environment and a cell not yet swept.
  localparam int unsigned PLACE_READ = CELLS;
  localparam int unsigned PLACE_PF = CELLS + 1;
  localparam int unsigned PLACE_DELAY = PLACE_PF + PF_DEPTH;
  localparam int unsigned NUM_PLACES = PLACE_DELAY + FREE_DELAY;
  localparam int unsigned PLACE_OWNED = NUM_PLACES;
  localparam int unsigned PLACE_UNSWEPT = NUM_PLACES + 1;
  localparam int unsigned PLACE_W = $clog2(NUM_PLACES + 2);

  logic [NUM_PLACES-1:0]             place_used;
  logic [NUM_PLACES-1:0]             place_known;
  logic [NUM_PLACES-1:0][ADDR_W-1:0] place_id;

  always_comb begin
    // List words between the read and write pointers, and the read in flight
    for (int unsigned place = 0; place <= PLACE_READ; place++) begin
      logic [CODE_W-1:0] word;
      word = (place == PLACE_READ) ? rd_code : list_mem[place];
      place_used[place] = (place == PLACE_READ) ? rd_pending
          : (32'(ADDR_W'(ADDR_W'(place) - list_rd_ptr)) < 32'(list_count));
      place_known[place] = 1'b0;
      place_id[place] = '0;
      for (int unsigned id = 0; id < CELLS; id++) begin
        if (word == cell_code[id]) begin
          place_known[place] = 1'b1;
          place_id[place] = place_id[place] | ADDR_W'(id);
        end
      end
    end

    // Prefetch entries
    for (int unsigned slot = 0; slot < PF_DEPTH; slot++) begin
      place_used[PLACE_PF+slot] = 32'(PF_PTR_W'(PF_PTR_W'(slot) - pf_rd_ptr)) < 32'(pf_count);
      place_known[PLACE_PF+slot] = 32'(pf_mem[slot]) < CELLS;
      place_id[PLACE_PF+slot] = ADDR_W'(pf_mem[slot]);
    end

    // Free delay line
    for (int unsigned stage = 0; stage < FREE_DELAY; stage++) begin
      place_used[PLACE_DELAY+stage] = delay_valid[stage];
      place_known[PLACE_DELAY+stage] = 32'(delay_cell[stage]) < CELLS;
      place_id[PLACE_DELAY+stage] = ADDR_W'(delay_cell[stage]);
    end
  end

  // ---------------------------------------------------------------------------
  // Ownership map
  // ---------------------------------------------------------------------------
  // The place of every cell follows the moves of the unit from its pointers
  // and handshakes alone. The map never reads the list or prefetch data,
  // because that data is what it is checked against.
  logic                          alloc;
  logic                          walk_take;
  logic                          list_re;
  logic [CELLS-1:0][PLACE_W-1:0] cell_place_r;
  logic [CELLS-1:0][PLACE_W-1:0] cell_place_nxt;
  logic [CELLS-1:0]              owned;
  logic [CELLS-1:0][  AGE_W-1:0] free_age_r;

  assign alloc     = o_alloc_valid && i_alloc_take;
  assign walk_take = i_walk_valid && o_walk_ready;
  assign list_re   = u_freelist.list_re;

  always_comb begin
    for (int unsigned id = 0; id < CELLS; id++) begin
      logic [PLACE_W-1:0] place;
      place = cell_place_r[id];
      owned[id] = (32'(place) == PLACE_OWNED);
      cell_place_nxt[id] = place;
      if (!init_done && 32'(init_cell) == id) begin
        cell_place_nxt[id] = PLACE_W'(list_wr_ptr);
      end else if (32'(place) == PLACE_DELAY + FREE_DELAY - 1) begin
        cell_place_nxt[id] = PLACE_W'(list_wr_ptr);
      end else if (32'(place) >= PLACE_DELAY && 32'(place) < NUM_PLACES) begin
        cell_place_nxt[id] = place + PLACE_W'(1);
      end else if (owned[id] && i_free_valid && 32'(i_free_cell) == id) begin
        cell_place_nxt[id] = PLACE_W'(PLACE_DELAY);
      end else if (owned[id] && walk_take && 32'(i_walk_cell) == id) begin
        cell_place_nxt[id] = PLACE_W'(list_wr_ptr);
      end else if (list_re && place == PLACE_W'(list_rd_ptr)) begin
        cell_place_nxt[id] = PLACE_W'(PLACE_READ);
      end else if (rd_pending && 32'(place) == PLACE_READ) begin
        cell_place_nxt[id] = PLACE_W'(PLACE_PF) + PLACE_W'(pf_wr_ptr);
      end else if (alloc && 32'(place) == PLACE_PF + 32'(pf_rd_ptr)) begin
        cell_place_nxt[id] = PLACE_W'(PLACE_OWNED);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_place_r <= {CELLS{PLACE_W'(PLACE_UNSWEPT)}};
    end else begin
      cell_place_r <= cell_place_nxt;
    end
  end

  // Cycles since the last egress free of each cell, saturating
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_age_r <= '1;
    end else begin
      for (int unsigned id = 0; id < CELLS; id++) begin
        if (i_free_valid && 32'(i_free_cell) == id) begin
          free_age_r[id] <= AGE_W'(1);
        end else if (free_age_r[id] != '1) begin
          free_age_r[id] <= free_age_r[id] + AGE_W'(1);
        end
      end
    end
  end

  // Owned cells and valid delay stages
  logic [CNT_W-1:0] owned_count;
  logic [CNT_W-1:0] delay_count;

  always_comb begin
    owned_count = '0;
    for (int unsigned id = 0; id < CELLS; id++) begin
      owned_count = owned_count + CNT_W'(owned[id]);
    end
    delay_count = '0;
    for (int unsigned stage = 0; stage < FREE_DELAY; stage++) begin
      delay_count = delay_count + CNT_W'(delay_valid[stage]);
    end
  end

  // ---------------------------------------------------------------------------
  // Property terms
  // ---------------------------------------------------------------------------
  logic conserved;
  logic swept_in_order;
  logic sweep_full;
  logic alloc_fresh;
  logic reuse_late;
  logic freed_behind;
  logic pointers_match;
  logic cells_placed;
  logic places_mapped;
  logic sweep_mapped;
  logic init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= init_done;
    end
  end

  assign conserved = 32'(o_free_count) + 32'(owned_count) == CELLS;

  // The sweep writes cell i at list address i, and the prefetch takes the
  // list from address 0 with nothing allocated.
  always_comb begin
    swept_in_order = (32'(list_wr_ptr) == 32'(init_cell)) && (pf_rd_ptr == '0)
                     && (32'(list_rd_ptr) == 32'(pf_count) + 32'(rd_pending))
                     && (delay_valid == '0) && (owned == '0)
                     && (32'(o_free_count) == 32'(init_cell));
    for (int unsigned place = 0; place < CELLS; place++) begin
      if (place_used[place] && 32'(place_id[place]) != place) begin
        swept_in_order = 1'b0;
      end
    end
    if (rd_pending && place_id[PLACE_READ] != ADDR_W'(list_rd_ptr - ADDR_W'(1))) begin
      swept_in_order = 1'b0;
    end
    for (int unsigned slot = 0; slot < PF_DEPTH; slot++) begin
      if (place_used[PLACE_PF+slot] && 32'(place_id[PLACE_PF+slot]) != slot) begin
        swept_in_order = 1'b0;
      end
    end
  end

  always_comb begin
    sweep_full = 32'(o_free_count) == CELLS;
    for (int unsigned id = 0; id < CELLS; id++) begin
      sweep_full = sweep_full && (32'(cell_place_r[id]) < NUM_PLACES);
    end
  end

  // Every cell's mapped place is used and holds it, every used place holds
  // the cell mapped to it, and only the cells not yet swept are unmapped.
  always_comb begin
    cells_placed = 1'b1;
    sweep_mapped = 1'b1;
    for (int unsigned id = 0; id < CELLS; id++) begin
      logic [PLACE_W-1:0] place;
      place = cell_place_r[id];
      if (32'(place) < NUM_PLACES) begin
        cells_placed = cells_placed && place_used[place] && (32'(place_id[place]) == id);
      end else if (32'(place) != PLACE_OWNED) begin
        cells_placed = cells_placed && (32'(place) == PLACE_UNSWEPT);
      end
      sweep_mapped = sweep_mapped
                     && ((32'(place) == PLACE_UNSWEPT) == (!init_done && id >= 32'(init_cell)));
    end
  end

  always_comb begin
    places_mapped = 1'b1;
    for (int unsigned place = 0; place < NUM_PLACES; place++) begin
      if (place_used[place]) begin
        places_mapped = places_mapped && place_known[place]
                        && (32'(cell_place_r[place_id[place]]) == place);
      end
    end
  end

  // A cell freed by egress a cycles ago sits in delay stage a - 1 for the
  // first FREE_DELAY cycles, then in the list, then in the read in flight.
  always_comb begin
    freed_behind = 1'b1;
    for (int unsigned id = 0; id < CELLS; id++) begin
      logic [PLACE_W-1:0] place;
      place = cell_place_r[id];
      if (32'(place) >= PLACE_DELAY && 32'(place) < NUM_PLACES) begin
        freed_behind = freed_behind && (32'(free_age_r[id]) == 32'(place) - PLACE_DELAY + 1);
      end
      if (free_age_r[id] == '0) begin
        freed_behind = 1'b0;
      end else if (32'(free_age_r[id]) <= FREE_DELAY) begin
        freed_behind = freed_behind && (32'(place) == PLACE_DELAY + 32'(free_age_r[id]) - 1);
      end else if (32'(free_age_r[id]) < REUSE_GAP - 1) begin
        freed_behind = freed_behind && (32'(place) < CELLS);
      end else if (32'(free_age_r[id]) < REUSE_GAP) begin
        freed_behind = freed_behind && (32'(place) <= PLACE_READ);
      end
    end
  end

  assign alloc_fresh = (32'(o_alloc_cell) < CELLS) && !owned[ADDR_W'(o_alloc_cell)];
  assign reuse_late = 32'(free_age_r[ADDR_W'(o_alloc_cell)]) >= REUSE_GAP;
  assign pointers_match = (ADDR_W'(list_rd_ptr + ADDR_W'(list_count)) == list_wr_ptr)
                          && (32'(list_count) <= CELLS)
                          && (PF_PTR_W'(pf_rd_ptr + PF_PTR_W'(pf_count)) == pf_wr_ptr)
                          && (32'(pf_count) + 32'(rd_pending) <= PF_DEPTH)
                          && (32'(o_free_count) == 32'(list_count) + 32'(rd_pending)
                              + 32'(pf_count) + 32'(delay_count));

`ifdef FORMAL
  // ===========================================================================
  // Formal checks
  // ===========================================================================
  // Formal traces start in reset
  logic start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  logic              walk_wait_r;
  logic [CELL_W-1:0] walk_cell_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_wait_r <= 1'b0;
    end else begin
      walk_wait_r <= i_walk_valid && !o_walk_ready;
    end
    walk_cell_r <= i_walk_cell;
  end

  // Assumptions
  always_comb begin
    if (start_r) begin
      am_start_in_reset : assume (!i_rst_n);
    end
    if (i_rst_n) begin
      am_take_valid : assume (!i_alloc_take || o_alloc_valid);
      am_free_owned :
      assume (!i_free_valid || ((32'(i_free_cell) < CELLS)
                              && owned[ADDR_W'(i_free_cell)]
                              && !(i_walk_valid && i_walk_cell == i_free_cell)));
      am_walk_owned :
      assume (!i_walk_valid || ((32'(i_walk_cell) < CELLS) && owned[ADDR_W'(i_walk_cell)]));
      if (walk_wait_r) begin
        am_walk_stable : assume (i_walk_valid && i_walk_cell == walk_cell_r);
      end
    end
  end

  // Properties
  always_comb begin
    if (i_rst_n) begin
      ap_conserved : assert (!init_done || conserved);
      ap_alloc_fresh : assert (!o_alloc_valid || alloc_fresh);
      ap_reuse_gap : assert (!alloc || reuse_late);
      ap_sweep : assert (init_done || swept_in_order);
      ap_sweep_done : assert (!(init_done && !init_done_r) || sweep_full);
      ap_no_ecc : assert (!o_ecc_corr && !o_ecc_fatal);
      // Induction lemmas
      ap_pointers : assert (pointers_match);
      ap_freed_behind : assert (freed_behind);
      ap_cells_placed : assert (cells_placed);
      ap_places_mapped : assert (places_mapped);
      ap_sweep_mapped : assert (sweep_mapped);
    end
  end

  // Reachability
  always_comb begin
    if (i_rst_n) begin
      cp_sweep_done : cover (init_done && !init_done_r);
      cp_alloc : cover (alloc);
      cp_free : cover (i_free_valid);
      cp_walk : cover (walk_take);
      cp_walk_blocked : cover (i_walk_valid && !o_walk_ready);
      cp_pf_full : cover (init_done && 32'(pf_count) == PF_DEPTH);
    end
  end

`else
  // ===========================================================================
  // Simulation checks
  // ===========================================================================
  // Environment
  am_take_valid :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_take |-> o_alloc_valid);
  am_free_owned :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> (32'(i_free_cell) < CELLS) && owned[ADDR_W'(i_free_cell)]
                     && !(i_walk_valid && i_walk_cell == i_free_cell));
  am_walk_owned :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_valid |-> (32'(i_walk_cell) < CELLS) && owned[ADDR_W'(i_walk_cell)]);
  am_walk_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_valid && !o_walk_ready |=> i_walk_valid && $stable(
      i_walk_cell
  ));

  // Properties
  ap_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done |-> conserved);
  ap_alloc_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> alloc_fresh);
  ap_reuse_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> reuse_late);
  ap_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done |-> swept_in_order);
  ap_sweep_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(init_done) |-> sweep_full);
  ap_no_ecc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ecc_corr && !o_ecc_fatal);
  ap_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pointers_match);
  ap_freed_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) freed_behind);
  ap_cells_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cells_placed);
  ap_places_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) places_mapped);
  ap_sweep_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_mapped);

  // Reachability
  cp_alloc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) alloc);
  cp_walk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_take);
  cp_walk_blocked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_valid && !o_walk_ready);
  cp_all_owned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) owned == '1);
  cp_reuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc && 32'(free_age_r[ADDR_W'(o_alloc_cell)]) == REUSE_GAP);
`endif

endmodule
