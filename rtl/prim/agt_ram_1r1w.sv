// =============================================================================
// agt_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

// READ_LATENCY is 1 or 2. A read requested in cycle t returns its word in
// t + READ_LATENCY, and o_rdata holds it until the next read returns. At
// either latency a read returns every write requested before cycle t, and
// not a write requested in cycle t or later.
module agt_ram_1r1w #(
    parameter  int unsigned DEPTH        = 256,
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned READ_LATENCY = 1,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  if (READ_LATENCY != 1 && READ_LATENCY != 2) begin : g_bad_latency
    $error("agt_ram_1r1w: READ_LATENCY must be 1 or 2");
  end

  // ---------------------------------------------------------------------------
  // Mapping
  // ---------------------------------------------------------------------------
  // Arrays over 4,096 bits map to PDK macros when the synthesis flow defines
  // AGT_ASAP7_MACROS. Smaller ones, and every array in the unit and top-level
  // tests, use the behavioral model.
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_D = 128;
  localparam int unsigned MACRO_A = 7;
  localparam int unsigned FANOUT = 16;
  localparam bit MAPPED = (DEPTH * WIDTH > 4096);

`ifdef AGT_ASAP7_MACROS
  localparam bit USE_MACRO = MAPPED;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Simulation runs the write schedule of the tiling beside the behavioral
  // model, so that every test checks it against the reads of its array.
  // Synthesis and the formal proofs leave it out.
`ifdef SYNTHESIS
  localparam bit SHADOW = 1'b0;
`elsif FORMAL
  localparam bit SHADOW = 1'b0;
`else
  localparam bit SHADOW = MAPPED;
`endif
  localparam bit SCHEDULE = USE_MACRO || SHADOW;

  // A narrow remainder past whole 64-bit columns is kept in its own packed
  // tiling, so that it does not take a second column of mostly empty macros.
  localparam int unsigned TAIL_W = WIDTH % MACRO_W;
  localparam bit SPLIT = (WIDTH > MACRO_W) && (TAIL_W != 0) && (TAIL_W <= MACRO_W / 2);
  localparam int unsigned PARTS = SPLIT ? 2 : 1;
  localparam int unsigned MAIN_W = SPLIT ? (WIDTH - TAIL_W) : WIDTH;

  // Words per macro word, a power of two
  function automatic int unsigned lanes_for(input int unsigned width, input int unsigned depth);
    int unsigned lanes;
    lanes = 1;
    while ((2 * lanes * width <= MACRO_W) && (2 * lanes <= depth)) begin
      lanes = 2 * lanes;
    end
    return lanes;
  endfunction

  // Largest power of two at or below the given count, at least one
  function automatic int unsigned pow2_floor(input int unsigned count);
    int unsigned result;
    result = 1;
    while (2 * result <= count) begin
      result = 2 * result;
    end
    return result;
  endfunction

  // Macro rows of a tiling
  function automatic int unsigned rows_for(input int unsigned width, input int unsigned depth);
    int unsigned lanes;
    lanes = lanes_for(width, depth);
    return (((depth + lanes - 1) / lanes) + MACRO_D - 1) / MACRO_D;
  endfunction

  // Macro columns of a tiling
  function automatic int unsigned cols_for(input int unsigned width, input int unsigned depth);
    return (lanes_for(width, depth) * width + MACRO_W - 1) / MACRO_W;
  endfunction

  // Rows per group with one set of write registers, so that a registered
  // write net drives about FANOUT pins
  function automatic int unsigned write_group_rows(input int unsigned width,
                                                   input int unsigned depth);
    int unsigned lanes;
    int unsigned load;
    lanes = lanes_for(width, depth);
    load  = (lanes > 1) ? ((width > lanes) ? width : lanes) : cols_for(width, depth);
    return (rows_for(
        width, depth
    ) < pow2_floor(
        FANOUT / load
    )) ? pow2_floor(
        rows_for(width, depth)
    ) : pow2_floor(
        FANOUT / load
    );
  endfunction

  // Rows per group with one read address
  function automatic int unsigned read_group_rows(input int unsigned width,
                                                  input int unsigned depth);
    int unsigned cols;
    cols = cols_for(width, depth);
    return (rows_for(
        width, depth
    ) < pow2_floor(
        FANOUT / cols
    )) ? pow2_floor(
        rows_for(width, depth)
    ) : pow2_floor(
        FANOUT / cols
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Tiled form and write schedule
  // ---------------------------------------------------------------------------
  if (SCHEDULE) begin : g_tiled
    logic              src_valid;
    logic [ADDR_W-1:0] src_addr;
    logic [ WIDTH-1:0] src_data;
    logic              stage_read;
    logic [ADDR_W-1:0] stage_raddr;

    // At READ_LATENCY 2 a write is registered once (the pending write) before
    // the schedule, and a read reaches the macros one cycle after its request.
    // At either latency the write staged for the macros was requested one
    // cycle before the read that reaches them in the same edge.
    if (READ_LATENCY == 2) begin : g_stage_reg
      logic              pend_valid_r;
      logic [ADDR_W-1:0] pend_addr_r;
      logic [ WIDTH-1:0] pend_data_r;
      logic              read_r;
      logic [ADDR_W-1:0] raddr_r;

      always_ff @(posedge i_clk) begin
        pend_valid_r <= i_we;
        if (i_we) begin
          pend_addr_r <= i_waddr;
          pend_data_r <= i_wdata;
        end
        read_r <= i_re;
        if (i_re) begin
          raddr_r <= i_raddr;
        end
      end

      assign src_valid   = pend_valid_r;
      assign src_addr    = pend_addr_r;
      assign src_data    = pend_data_r;
      assign stage_read  = read_r;
      assign stage_raddr = raddr_r;
    end else begin : g_stage_port
      assign src_valid   = i_we;
      assign src_addr    = i_waddr;
      assign src_data    = i_wdata;
      assign stage_read  = i_re;
      assign stage_raddr = i_raddr;
    end

`ifndef SYNTHESIS
    // The checks below start once the registers that power up random have
    // been loaded from the ports.
    logic [1:0] check_wait;
    logic       check_on;

    initial check_wait = 2'd3;

    always @(posedge i_clk) begin
      if (check_wait != 2'd0) begin
        check_wait <= check_wait - 2'd1;
      end
    end

    assign check_on = (check_wait == 2'd0);
`endif

    for (genvar part = 0; part < PARTS; part++) begin : g_part
      localparam int unsigned PART_W = (part == 0) ? MAIN_W : TAIL_W;
      localparam int unsigned PART_LSB = (part == 0) ? 0 : MAIN_W;
      localparam int unsigned LANES = lanes_for(PART_W, DEPTH);
      localparam int unsigned LANE_SH = $clog2(LANES);
      localparam int unsigned LANE_W = (LANES > 1) ? LANE_SH : 1;
      localparam int unsigned WORD_W = ADDR_W - LANE_SH;
      localparam int unsigned WGRP_ROWS = write_group_rows(PART_W, DEPTH);
      localparam int unsigned GROUP_SH = MACRO_A + $clog2(WGRP_ROWS);
      localparam int unsigned LINE_BITS = LANES * PART_W;

      // -----------------------------------------------------------------------
      // Staged and held writes
      // -----------------------------------------------------------------------
      // The staged write goes to the macros in this edge unless the read of
      // this edge is of the same macro word, whose result the macro does not
      // define. A packed array then holds the write one or more cycles in the
      // held entry, which has its own path to the macro pins. A word of one
      // lane is read only at its own address, so an unpacked array instead
      // drops the macro read, whose data comes from the forwarded write.
      logic                 cur_valid_r;
      logic [   ADDR_W-1:0] cur_addr_r;
      logic [   PART_W-1:0] cur_data_r;
      logic                 held_valid_r;
      logic [   WORD_W-1:0] held_word_r;
      logic [LINE_BITS-1:0] held_line_r;
      logic [    LANES-1:0] held_mask_r;

      logic [   WORD_W-1:0] cur_word;
      logic [   WORD_W-1:0] read_word;
      logic [   WORD_W-1:0] src_word;
      logic                 cur_block;
      logic                 held_block;
      logic                 same_group;
      logic                 cur_write;
      logic                 held_write;
      logic                 read_skip;
      logic                 hold_valid;
      logic [   WORD_W-1:0] hold_word;
      logic                 hold_cur;
      logic                 merge;

      assign cur_word  = WORD_W'(cur_addr_r >> LANE_SH);
      assign read_word = WORD_W'(stage_raddr >> LANE_SH);
      assign src_word  = WORD_W'(src_addr >> LANE_SH);

      always_comb begin
        cur_block  = stage_read && cur_valid_r && (cur_word == read_word);
        held_block = stage_read && held_valid_r && (held_word_r == read_word);
        same_group = ((32'(cur_word) >> GROUP_SH) == (32'(held_word_r) >> GROUP_SH));

        // Staged write first, then the held one, one write per group
        if (LANES > 1) begin
          cur_write = cur_valid_r && !cur_block;
          read_skip = 1'b0;
        end else begin
          cur_write = cur_valid_r;
          read_skip = cur_block;
        end
        held_write = held_valid_r && !held_block && !(cur_write && same_group);

        // Entry left for the next cycle. The held entry stays only when it
        // was met by the read or by a staged write of its group, so that an
        // unknown valid bit after power-up clears in the first idle cycle.
        hold_cur = cur_valid_r && !cur_write;
        hold_valid = hold_cur || (held_valid_r && (held_block || (cur_write && same_group)));
        hold_word = hold_cur ? cur_word : held_word_r;

        // A new write of the held word joins the held entry, so that the
        // staged and held writes are never of one word
        merge = src_valid && hold_valid && (src_word == hold_word);
      end

      always_ff @(posedge i_clk) begin
        cur_valid_r <= src_valid && !merge;
        if (src_valid) begin
          cur_addr_r <= src_addr;
          cur_data_r <= src_data[PART_LSB+:PART_W];
        end
      end

      if (LANES > 1) begin : g_held
        logic [   LANE_W-1:0] cur_lane;
        logic [   LANE_W-1:0] src_lane;
        logic [LINE_BITS-1:0] held_line_nxt;
        logic [    LANES-1:0] held_mask_nxt;

        assign cur_lane = LANE_W'(cur_addr_r);
        assign src_lane = LANE_W'(src_addr);

        always_comb begin
          if (hold_cur) begin
            held_line_nxt = {LANES{cur_data_r}};
            held_mask_nxt = '0;
            held_mask_nxt[cur_lane] = 1'b1;
          end else begin
            held_line_nxt = held_line_r;
            held_mask_nxt = held_mask_r;
          end
          if (merge) begin
            held_line_nxt[src_lane*PART_W+:PART_W] = src_data[PART_LSB+:PART_W];
            held_mask_nxt[src_lane] = 1'b1;
          end
        end

        always_ff @(posedge i_clk) begin
          held_valid_r <= hold_valid;
          if (hold_valid) begin
            held_word_r <= hold_word;
            held_line_r <= held_line_nxt;
            held_mask_r <= held_mask_nxt;
          end
        end
      end else begin : g_no_held
        assign held_valid_r = 1'b0;
        assign held_word_r  = '0;
        assign held_line_r  = '0;
        assign held_mask_r  = '0;
      end

      // -----------------------------------------------------------------------
      // Forwarding
      // -----------------------------------------------------------------------
      // A read takes the staged or held write of its address when one is
      // waiting, the staged write being the newer.
      logic [LANE_W-1:0] read_lane;
      logic              fwd_cur;
      logic              fwd_held;
      logic              fwd_r;
      logic [PART_W-1:0] fwd_data_r;

      assign read_lane = (LANES > 1) ? LANE_W'(stage_raddr) : '0;
      assign fwd_cur   = cur_valid_r && (cur_addr_r == stage_raddr);
      assign fwd_held  = held_valid_r && (held_word_r == read_word) && held_mask_r[read_lane];

      always_ff @(posedge i_clk) begin
        if (stage_read) begin
          fwd_r      <= fwd_cur || fwd_held;
          fwd_data_r <= fwd_cur ? cur_data_r : held_line_r[read_lane*PART_W+:PART_W];
        end
      end

      // -----------------------------------------------------------------------
      // Macros
      // -----------------------------------------------------------------------
      if (USE_MACRO) begin : g_macro
        logic [PART_W-1:0] macro_rdata;

        agt_ram_1r1w_macro #(
            .DEPTH       (DEPTH),
            .WIDTH       (PART_W),
            .READ_LATENCY(READ_LATENCY),
            .LANES       (LANES),
            .WGRP_ROWS   (WGRP_ROWS),
            .RGRP_ROWS   (read_group_rows(PART_W, DEPTH))
        ) u_macro (
            .i_clk       (i_clk),
            .i_re        (i_re),
            .i_raddr     (i_raddr),
            .i_read_skip (read_skip),
            .o_rdata     (macro_rdata),
            .i_we        (src_valid),
            .i_waddr     (src_addr),
            .i_wdata     (src_data[PART_LSB+:PART_W]),
            .i_cur_write (cur_write),
            .i_held_write(held_write),
            .i_held_word (held_word_r),
            .i_held_line (held_line_r),
            .i_held_mask (held_mask_r)
        );

        assign o_rdata[PART_LSB+:PART_W] = fwd_r ? fwd_data_r : macro_rdata;
      end

`ifndef SYNTHESIS
      ap_read_write_word :
      assert property (@(posedge i_clk) check_on |-> !(stage_read && !read_skip
          && ((cur_write && (cur_word == read_word))
          || (held_write && (held_word_r == read_word)))));
      ap_one_held :
      assert property (@(posedge i_clk) check_on |-> !(hold_cur && held_valid_r && !held_write));
      ap_one_write_per_group :
      assert property (@(posedge i_clk) check_on |-> !(cur_write && held_write && same_group));
      ap_held_word :
      assert property (@(posedge i_clk) check_on |-> !(cur_valid_r && held_valid_r
          && (cur_word == held_word_r)));
      if (!USE_MACRO) begin : g_shadow_check
        // A forwarded word is the one the behavioral model returns
        ap_forward_data :
        assert property (@(posedge i_clk) check_on && stage_read |=> (!fwd_r
            || (o_rdata[PART_LSB+:PART_W] == fwd_data_r)));
      end
`endif
    end
  end

  // ---------------------------------------------------------------------------
  // Behavioral model
  // ---------------------------------------------------------------------------
  if (!USE_MACRO) begin : g_model
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    if (READ_LATENCY == 2) begin : g_late
      logic             read_r;
      logic [WIDTH-1:0] rdata_late_r;

      always_ff @(posedge i_clk) begin
        read_r <= i_re;
        if (read_r) begin
          rdata_late_r <= rdata_r;
        end
      end

      assign o_rdata = rdata_late_r;
    end else begin : g_early
      assign o_rdata = rdata_r;
    end
  end

`ifndef SYNTHESIS
  ap_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH));
  ap_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH));
`endif

endmodule
