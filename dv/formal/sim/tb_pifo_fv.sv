// =============================================================================
// tb_pifo_fv.sv : random run of the agt_pifo properties
// =============================================================================

module tb_pifo_fv;

  import agt_pkg::*;

  localparam int unsigned ENTRIES = 8;
  localparam int unsigned CYCLES = 100000;
  localparam int unsigned RESET_AT = 40000;

  logic                        clk;
  logic                        rst_n;
  logic        [   TIME_W-1:0] now;
  logic                        push_valid;
  pifo_entry_t                 push;
  logic                        push_ready;
  logic                        pop_valid;
  pifo_entry_t                 pop;
  logic                        pop_ready;
  logic                        slot_end;
  logic        [NUM_CLASS-1:0] class_paused;
  logic        [NUM_CLASS-1:0] class_over_max;
  logic        [NUM_CLASS-1:0] class_under_min;
  logic                        port_over_max;
  logic        [NUM_CLASS-1:0] class_max_short;
  logic        [NUM_CLASS-1:0] class_max_near;
  logic                        port_max_short;
  logic                        port_max_near;
  logic                        budget_ok;
  logic                        budget_near;
  class_cfg_t  [NUM_CLASS-1:0] class_cfg;

  logic [NUM_CLASS-1:0][VALUE_W-1:0] vtime;

  agt_pifo_fv #(
      .ENTRIES(ENTRIES)
  ) u_fv (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_now            (now),
      .i_push_valid     (push_valid),
      .i_push           (push),
      .o_push_ready     (push_ready),
      .o_pop_valid      (pop_valid),
      .o_pop            (pop),
      .i_pop_ready      (pop_ready),
      .o_slot_end       (slot_end),
      .i_class_paused   (class_paused),
      .i_class_over_max (class_over_max),
      .i_class_under_min(class_under_min),
      .i_port_over_max  (port_over_max),
      .i_class_max_short(class_max_short),
      .i_class_max_near (class_max_near),
      .i_port_max_short (port_max_short),
      .i_port_max_near  (port_max_near),
      .i_budget_ok      (budget_ok),
      .i_budget_near    (budget_near),
      .i_class_cfg      (class_cfg),
      .i_vtime          (vtime)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned                 seed;
  logic        [  ENTRIES-1:0] held;
  logic        [  VALUE_W-1:0] base           [1<<PRIO_W];
  int unsigned                 since_reset;
  int unsigned                 pops;
  int unsigned                 pushes;
  int unsigned                 changes;
  int unsigned                 windowed;
  class_cfg_t  [NUM_CLASS-1:0] next_class_cfg;

  // V for phase B: at most 2^27 on from the V of the slot, within the reach
  // of every held tag of the class and of the push, from 3 x 2^29 behind
  // to 2^29 ahead. In phase A it is not sampled and is driven at random.
  function automatic logic [NUM_CLASS-1:0][VALUE_W-1:0] next_vtime(input logic phase_b_next);
    logic [NUM_CLASS-1:0][VALUE_W-1:0] result;
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      logic [VALUE_W-1:0] slot_v;
      logic [VALUE_W-1:0] room;
      logic [VALUE_W-1:0] reach;
      logic [VALUE_W-1:0] pushed;
      result[cls] = $urandom;
      if (!phase_b_next) continue;
      slot_v = u_fv.slot_vtime_r[cls];
      room   = 32'h0800_0000;
      for (int unsigned idx = 0; idx < ENTRIES; idx++) begin
        if (u_fv.valid[idx] && u_fv.entry[idx].list[LIST_W-1-:CLASS_W] == cls) begin
          reach = u_fv.entry[idx].rank.value - slot_v + 32'h6000_0000;
          if (reach < room) room = reach;
        end
      end
      result[cls] = slot_v + (($urandom % 4 == 0) ? 32'd0 : ($urandom % (room + 1)));
      // A push of the first slot after reset is not windowed, and V is
      // taken to it
      if (push_valid && push.list[LIST_W-1-:CLASS_W] == cls) begin
        pushed = u_fv.slot_tag_r[cls] ? window_of(push.rank.value, slot_v) : push.rank.value;
        reach  = pushed - slot_v + 32'h6000_0000;
        if (reach >= 32'h8000_0000) begin
          result[cls] = pushed;
        end else if (reach < result[cls] - slot_v) begin
          result[cls] = slot_v + reach;
        end
        if (u_fv.slot_tag_r[cls] && pushed != push.rank.value) windowed++;
      end
    end
    return result;
  endfunction

  function automatic logic [LIST_W-1:0] list_of(input int unsigned index);
    return LIST_W'({index[2:1], 4'b0000, index[0]});
  endfunction

  function automatic logic is_time(input logic [CLASS_W-1:0] cls);
    return (class_cfg[cls].prog == RANK_ARRIVAL) || (class_cfg[cls].prog == RANK_PACING);
  endfunction

  function automatic logic is_tag(input rank_prog_e prog);
    return (prog == RANK_START_TAG) || (prog == RANK_FINISH_TAG);
  endfunction

  // A tag as the window of the unit takes it against V
  function automatic logic [VALUE_W-1:0] window_of(input logic [VALUE_W-1:0] value,
                                                   input logic [VALUE_W-1:0] vt);
    logic [VALUE_W-1:0] lead;
    lead = value - vt;
    if (lead >= 32'h2000_0000 && lead < 32'h8000_0000) return vt + 32'h1FFF_FFFF;
    if (lead >= 32'h8000_0000 && lead < 32'hC000_0000) return vt - 32'h4000_0000;
    return value;
  endfunction

  // Classes with a held list, as the wrapper counts them
  function automatic logic [NUM_CLASS-1:0] held_classes(input logic [ENTRIES-1:0] lists);
    logic [NUM_CLASS-1:0] classes;
    classes = '0;
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      if (lists[index]) begin
        classes[index/2] = 1'b1;
      end
    end
    return classes;
  endfunction

  // A class may join the classes in use if it shares a program with every
  // class in use at its priority, and a tag program only a priority of its own
  function automatic logic fits_rule(input logic [CLASS_W-1:0] cls, input class_cfg_t cfg,
                                     input logic [NUM_CLASS-1:0] in_use);
    for (int unsigned other = 0; other < NUM_CLASS; other++) begin
      if (other != cls && in_use[other] && class_cfg[other].prio == cfg.prio
          && (class_cfg[other].prog != cfg.prog || is_tag(cfg.prog))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [NUM_CLASS-1:0] enabled_classes();
    logic [NUM_CLASS-1:0] classes;
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      classes[cls] = class_cfg[cls].enable;
    end
    return classes;
  endfunction

  task automatic next_push(output pifo_entry_t entry, output logic valid);
    int unsigned               start;
    logic        [CLASS_W-1:0] cls;
    entry = '0;
    valid = 1'b0;
    start = $urandom % ENTRIES;
    for (int unsigned step = 0; step < ENTRIES; step++) begin
      int unsigned index;
      index = (start + step) % ENTRIES;
      cls   = CLASS_W'(index / 2);
      if (!held[index] && fits_rule(
              cls, class_cfg[cls], enabled_classes() | held_classes(held)
          )) begin
        entry.list = list_of(index);
        entry.rank.prio_inv = ~class_cfg[cls].prio;
        if (is_time(cls)) begin
          if (since_reset > 16 && ($urandom % 8) == 0) begin
            entry.rank.value = now + 256 - (32'h4000_0000 + ($urandom % 32'h3fff_0000));
          end else begin
            entry.rank.value = now + 256 - ($urandom % 260);
          end
        end else if (is_tag(class_cfg[cls].prog)) begin
          // Any tag: far behind V, past the window ahead, or within it
          case ($urandom % 8)
            0, 1: entry.rank.value = u_fv.slot_vtime_r[cls] - 32'h4000_0000 - 1 - ($urandom % 32'h4000_0000);
            2: entry.rank.value = u_fv.slot_vtime_r[cls] + 32'h2000_0000 + ($urandom % 32'h6000_0000);
            3: entry.rank.value = $urandom;
            default: entry.rank.value = u_fv.slot_vtime_r[cls] - 32'h4000_0000 + ($urandom % 32'h6000_0000);
          endcase
        end else begin
          entry.rank.value = base[class_cfg[cls].prio] + ($urandom % 32'h0010_0000);
          base[class_cfg[cls].prio] = base[class_cfg[cls].prio] + ($urandom % 1024);
        end
        valid = 1'b1;
        return;
      end
    end
  endtask

  initial begin
    rank_prog_e prio_prog[1<<PRIO_W];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Classes that share a priority share a program
    for (int unsigned prio = 0; prio < (1 << PRIO_W); prio++) begin
      prio_prog[prio] = rank_prog_e'($urandom % 5);
      base[prio] = 32'hfff0_0000 + ($urandom % 32'h0008_0000);
    end
    class_cfg = '0;
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      class_cfg[cls].prio   = PRIO_W'($urandom % 5);
      class_cfg[cls].prog   = prio_prog[class_cfg[cls].prio];
      class_cfg[cls].enable = 1'b1;
    end
    // A tag program keeps its priority to itself, so a shared priority with
    // one is given CONSTANT
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      if (!fits_rule(cls, class_cfg[cls], enabled_classes())) begin
        prio_prog[class_cfg[cls].prio] = RANK_CONSTANT;
      end
    end
    for (int unsigned cls = 0; cls < NUM_CLASS; cls++) begin
      class_cfg[cls].prog = prio_prog[class_cfg[cls].prio];
    end
    // Class 0 starts on a tag program at a priority no change draws
    class_cfg[0].prio = 3'd7;
    class_cfg[0].prog = (seed % 2 == 0) ? RANK_START_TAG : RANK_FINISH_TAG;
    vtime = '0;

    now             = $urandom;
    rst_n           = 1'b0;
    push_valid      = 1'b0;
    push            = '0;
    pop_ready       = 1'b1;
    class_paused    = '0;
    class_over_max  = '0;
    class_under_min = '0;
    port_over_max   = 1'b0;
    class_max_short = '0;
    class_max_near  = '0;
    port_max_short  = 1'b0;
    port_max_near   = 1'b0;
    budget_ok       = 1'b1;
    budget_near     = 1'b0;
    held            = '0;
    since_reset     = 0;
    pops            = 0;
    pushes          = 0;
    changes         = 0;
    windowed        = 0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      logic                        next_rst_n;
      logic                        next_valid;
      pifo_entry_t                 next_push_entry;
      logic        [NUM_CLASS-1:0] held_before_classes;
      logic        [NUM_CLASS-1:0][VALUE_W-1:0] vtime_next;

      // Transfers of this cycle, taken at the coming edge
      @(negedge clk);
      held_before_classes = held_classes(held);
      next_class_cfg      = class_cfg;
      next_valid          = push_valid;
      next_push_entry     = push;
      if (rst_n) begin
        if (push_valid && push_ready) begin
          held[{push.list[6:5], push.list[0]}] = 1'b1;
          next_valid = 1'b0;
          pushes++;
        end
        if (pop_valid) begin
          held[{pop.list[6:5], pop.list[0]}] = 1'b0;
          pops++;
        end
      end

      // Reset at the start and once in mid-run
      next_rst_n = !(cycle < 3 || (cycle >= RESET_AT && cycle < RESET_AT + 2));
      if (!next_rst_n) begin
        next_valid  = 1'b0;
        held        = '0;
        since_reset = 0;
      end else begin
        since_reset++;
      end

      if (next_rst_n && !next_valid && ($urandom % 4) != 0) begin
        next_push(next_push_entry, next_valid);
      end

      // Class table change
      // Only a class that is busy neither in this cycle nor in the next may
      // change, and it keeps the program of any class in use at its new
      // priority.
      if (($urandom % 32) == 0) begin
        logic       [NUM_CLASS-1:0] busy;
        logic       [NUM_CLASS-1:0] in_use;
        logic       [  CLASS_W-1:0] cls;
        class_cfg_t                 cfg;
        busy = held_before_classes | held_classes(held);
        if (push_valid) begin
          busy[push.list[LIST_W-1-:CLASS_W]] = 1'b1;
        end
        if (next_valid) begin
          busy[next_push_entry.list[LIST_W-1-:CLASS_W]] = 1'b1;
        end
        cls = CLASS_W'($urandom % NUM_CLASS);
        if (!busy[cls]) begin
          in_use = enabled_classes() | busy;
          cfg = class_cfg[cls];
          cfg.enable = ($urandom % 4) != 0;
          cfg.prio = PRIO_W'($urandom % 5);
          cfg.prog = rank_prog_e'($urandom % 5);
          for (int unsigned other = 0; other < NUM_CLASS; other++) begin
            if (other != cls && in_use[other] && class_cfg[other].prio == cfg.prio) begin
              cfg.prog = class_cfg[other].prog;
            end
          end
          if (!cfg.enable || fits_rule(cls, cfg, in_use)) begin
            next_class_cfg[cls] = cfg;
            changes++;
          end
        end
      end

      vtime_next = next_vtime(rst_n && next_rst_n && !u_fv.phase_b_r);

      @(posedge clk);
      vtime      <= vtime_next;
      rst_n      <= next_rst_n;
      now        <= now + 1;
      push_valid <= next_valid;
      push       <= next_push_entry;
      class_cfg  <= next_class_cfg;
      if (($urandom % 16) == 0) begin
        class_paused    <= NUM_CLASS'($urandom) & NUM_CLASS'($urandom);
        class_over_max  <= NUM_CLASS'($urandom) & NUM_CLASS'($urandom) & NUM_CLASS'($urandom);
        class_under_min <= NUM_CLASS'($urandom) & NUM_CLASS'($urandom);
      end
      pop_ready       <= ($urandom % 10) != 0;
      budget_ok       <= ($urandom % 10) != 0;
      port_over_max   <= ($urandom % 20) == 0;
      class_max_short <= NUM_CLASS'($urandom) & NUM_CLASS'($urandom) & NUM_CLASS'($urandom);
      class_max_near  <= NUM_CLASS'($urandom) & NUM_CLASS'($urandom);
      port_max_short  <= ($urandom % 20) == 0;
      port_max_near   <= ($urandom % 4) == 0;
      budget_near     <= ($urandom % 8) == 0;
    end

    if (changes == 0) begin
      $fatal(1, "FAIL tb_pifo_fv seed %0d: no class table change", seed);
    end
    if (windowed == 0) begin
      $fatal(1, "FAIL tb_pifo_fv seed %0d: no tag taken by the window", seed);
    end
    $display("PASS tb_pifo_fv seed %0d: %0d pushes, %0d pops, %0d class changes, %0d windowed",
             seed, pushes, pops, changes, windowed);
    $finish;
  end

endmodule
