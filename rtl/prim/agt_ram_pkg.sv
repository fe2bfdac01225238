// =============================================================================
// agt_ram_pkg.sv : RAM macro tiling sizes
// =============================================================================

package agt_ram_pkg;

  // ---------------------------------------------------------------------------
  // Register file macro
  // ---------------------------------------------------------------------------
  localparam int unsigned RF_WIDTH = 64;
  localparam int unsigned RF_DEPTH = 128;

  // Pins that one registered address, data or select net drives
  localparam int unsigned FANOUT = 16;

  // ---------------------------------------------------------------------------
  // Sizing functions
  // ---------------------------------------------------------------------------
  // Largest power of two at or below the given count, at least one
  function automatic int unsigned pow2_floor(input int unsigned count);
    int unsigned result;
    result = 1;
    while (2 * result <= count) begin
      result = 2 * result;
    end
    return result;
  endfunction

  // Rows per group, a power of two, so that a net of the group drives about
  // FANOUT pins when each row puts the given load on it
  function automatic int unsigned group_rows(input int unsigned rows, input int unsigned load);
    int unsigned limit;
    limit = pow2_floor(FANOUT / ((load > 0) ? load : 1));
    return (rows < limit) ? pow2_floor(rows) : limit;
  endfunction

  // Words per register file word, a power of two
  function automatic int unsigned lanes_for(input int unsigned width, input int unsigned depth);
    int unsigned lanes;
    lanes = 1;
    while ((2 * lanes * width <= RF_WIDTH) && (2 * lanes <= depth)) begin
      lanes = 2 * lanes;
    end
    return lanes;
  endfunction

  // Register file rows of a tiling
  function automatic int unsigned rows_for(input int unsigned width, input int unsigned depth);
    int unsigned lanes;
    lanes = lanes_for(width, depth);
    return (((depth + lanes - 1) / lanes) + RF_DEPTH - 1) / RF_DEPTH;
  endfunction

  // Register file columns of a tiling
  function automatic int unsigned cols_for(input int unsigned width, input int unsigned depth);
    return (lanes_for(width, depth) * width + RF_WIDTH - 1) / RF_WIDTH;
  endfunction

  // Rows per group with one set of write registers. A packed data bit drives
  // one pin per lane and a lane mask bit one per data bit, so the larger of
  // the two is the load of a row.
  function automatic int unsigned write_group_rows(input int unsigned width,
                                                   input int unsigned depth);
    int unsigned lanes;
    int unsigned load;
    lanes = lanes_for(width, depth);
    load  = (lanes > 1) ? ((width > lanes) ? width : lanes) : cols_for(width, depth);
    return group_rows(rows_for(width, depth), load);
  endfunction

  // Rows per group with one read address
  function automatic int unsigned read_group_rows(input int unsigned width,
                                                  input int unsigned depth);
    return group_rows(rows_for(width, depth), cols_for(width, depth));
  endfunction

endpackage
