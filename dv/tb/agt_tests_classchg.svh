// =============================================================================
// agt_tests_classchg.svh : CLASS_CFG writes under traffic
// =============================================================================

// Classes 0 to 4 carry traffic, class 5 is enabled without it, and classes 6
// and 7 start disabled without it. Each CLASS_CFG write is predicted from what
// the ports show as refused, accepted or either.
class agt_test_class_cfg_traffic extends agt_test;
  localparam int TRAFFIC_CLASSES = 5;
  localparam int FLOWS_PER_CLASS [TRAFFIC_CLASSES] = '{14, 9, 6, 4, 3};
  localparam int FIRST_FLOW      = 200;
  localparam int PAUSE_MARGIN    = 1000;
  localparam int QUEUED_CYCLES   = 200;
  localparam int DRAIN_CYCLES    = 400000;
  localparam int QUIET_WRITES    = 64;
  localparam int ARRIVAL_CYCLES  = 20000;

  typedef enum int {
    LEVEL_NO,
    LEVEL_MAYBE,
    LEVEL_SURE
  } agt_level_e;

  agt_window window;
  int        packets;
  logic [7:0] pause_mask;
  longint    pause_start [NUM_CLASS];
  bit        drained [NUM_CLASS];
  bit        all_quiet;

  // Outcome counts
  int        writes;
  int        sure_refused;
  int        sure_accepted;
  int        either_refused;
  int        either_accepted;
  int        busy_refusals;
  int        moves_accepted;
  int        arrival_writes;

  function new(agt_env env, int packets);
    super.new(env);
    this.packets = packets;
    window       = new(env);
    pause_mask   = '0;
    all_quiet    = 0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      pause_start[c] = 0;
      drained[c]     = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // What the ports show of each class
  // ---------------------------------------------------------------------------
  function bit is_tag(int rank);
    return rank == START_TAG || rank == FINISH_TAG;
  endfunction

  // No list of the class can hold a flow
  function bit quiet(int c);
    return all_quiet || !window.had_traffic[c] || drained[c];
  endfunction

  // A paused class holds a packet that arrived after the chosen work of the
  // class was sent, so the packet cannot have been chosen and its flow is in
  // a list
  function bit sure_busy(int c);
    if (!pause_mask[c]) return 0;
    foreach (window.out[i]) begin
      agt_pkt p = window.out[i];
      if (p.cls == c && p.fate == FATE_PENDING && p.exp_err == ERR_NONE && p.t_last >= 0 &&
          p.t_first >= pause_start[c] + PAUSE_MARGIN && env.sys.cycle - p.t_last >= QUEUED_CYCLES)
        return 1;
    end
    return 0;
  endfunction

  function agt_level_e busy_level(int c);
    if (quiet(c)) return LEVEL_NO;
    if (sure_busy(c)) return LEVEL_SURE;
    return LEVEL_MAYBE;
  endfunction

  // In use: enabled or busy
  function agt_level_e in_use(int c);
    if (env.cfg.cls_enable[c]) return LEVEL_SURE;
    return busy_level(c);
  endfunction

  function agt_level_e lesser(agt_level_e a, agt_level_e b);
    return (a < b) ? a : b;
  endfunction

  // Refusal of a CLASS_CFG write, with the reason of the strongest rule
  function agt_level_e refusal(int w, bit enable, int prio, int rank, bit lossless, output string why);
    agt_level_e level = LEVEL_NO;
    agt_level_e self;
    int         n = cells_of(env.cfg.mtu);
    why = "";
    if (rank > CONSTANT) begin
      why = "program above 4";
      return LEVEL_SURE;
    end
    if (enable && lossless && env.cfg.min_cells[w] < n && env.cfg.hdrm_cells[w] < n &&
        env.cfg.shared_cells < n) begin
      why = "no pool for an MTU packet";
      return LEVEL_SURE;
    end

    // sharing rules among the classes in use after the write
    self = enable ? LEVEL_SURE : busy_level(w);
    for (int c = 0; c < NUM_CLASS; c++) begin
      agt_level_e l;
      if (c == w || env.cfg.prio[c] != prio) continue;
      if (env.cfg.rank[c] == rank && !is_tag(rank)) continue;
      l = lesser(self, in_use(c));
      if (l > level) begin
        level = l;
        why   = $sformatf("priority %0d shared with class %0d (program %0d)", prio, c, env.cfg.rank[c]);
      end
    end

    // PRIO or RANK of a busy class
    if (prio != env.cfg.prio[w] || rank != env.cfg.rank[w]) begin
      agt_level_e l = busy_level(w);
      if (l > level) begin
        level = l;
        why   = "PRIO or RANK of a busy class";
      end
    end
    return level;
  endfunction

  // ---------------------------------------------------------------------------
  // One CLASS_CFG write and its read-back
  // ---------------------------------------------------------------------------
  task class_write(int w, bit enable, int prio, int rank, bit lossless, int alpha,
                   output bit accepted);
    int unsigned base = CLASS_BASE + BLOCK_STRIDE * w;
    logic [31:0] wdata = {20'h0, 4'(alpha), 3'(rank), lossless, 3'(prio), enable};
    logic [31:0] old = {20'h0, 4'(env.cfg.alpha[w]), 3'(env.cfg.rank[w]), env.cfg.lossless[w],
                        3'(env.cfg.prio[w]), env.cfg.cls_enable[w]};
    logic [31:0] rdata;
    logic [31:0] readback;
    bit          slverr;
    string       why;
    string       verdict;
    agt_level_e  level = refusal(w, enable, prio, rank, lossless, why);
    agt_level_e  busy  = busy_level(w);
    longint      start = env.sys.cycle;
    bit          moves = (prio != env.cfg.prio[w] || rank != env.cfg.rank[w]);

    env.apb.access(1, base + CLS_CFG, wdata, 4'hF, rdata, slverr);
    writes++;
    accepted = !slverr;
    case (level)
      LEVEL_SURE: begin
        tb_check(slverr, $sformatf("CLASS_CFG[%0d] = 0x%03h at cycle %0d accepted, must be refused: %s",
                                   w, wdata, start, why));
        sure_refused += slverr;
      end
      LEVEL_NO: begin
        tb_check(!slverr, $sformatf("CLASS_CFG[%0d] = 0x%03h at cycle %0d refused, old 0x%03h, must be accepted",
                                    w, wdata, start, old));
        sure_accepted += !slverr;
      end
      default: begin
        if (slverr) either_refused++;
        else either_accepted++;
      end
    endcase

    // read-back: the new fields when accepted, the old ones when refused
    env.regs.read(base + CLS_CFG, readback);
    tb_check(readback[11:0] == (slverr ? old[11:0] : wdata[11:0]),
             $sformatf("CLASS_CFG[%0d] reads 0x%03h after a write of 0x%03h with PSLVERR %0b, old 0x%03h",
                       w, readback[11:0], wdata[11:0], slverr, old[11:0]));
    tb_check(readback[15:12] == 0 && readback[31:17] == 0,
             $sformatf("CLASS_CFG[%0d] unused bits read 0x%08h", w, readback));
    if (busy == LEVEL_SURE && busy_level(w) == LEVEL_SURE)
      tb_check(readback[16], $sformatf("CLASS_CFG[%0d].BUSY clear with a packet queued behind a pause", w));
    if (busy == LEVEL_NO)
      tb_check(!readback[16], $sformatf("CLASS_CFG[%0d].BUSY set on a class without traffic", w));
    if (slverr && busy == LEVEL_SURE && moves) busy_refusals++;

    if (!slverr) begin
      env.cfg.cls_enable[w] = enable;
      env.cfg.prio[w]       = prio;
      env.cfg.rank[w]       = rank;
      env.cfg.lossless[w]   = lossless;
      env.cfg.alpha[w]      = alpha;
      if (moves && window.had_traffic[w] && !quiet(w)) moves_accepted++;
    end

    verdict = (level == LEVEL_SURE) ? "refuse" : (level == LEVEL_NO) ? "accept" : "either";
    if (moves || level != LEVEL_NO)
      tb_info($sformatf("cycle %0d CLASS_CFG[%0d] 0x%03h -> 0x%03h prio %0d rank %0d: %s, expected %s%s%s",
                        start, w, old[11:0], wdata[11:0], prio, rank, slverr ? "refused" : "accepted",
                        verdict, (why != "") ? ", " : "", why));
  endtask

  // ---------------------------------------------------------------------------
  // Random writes
  // ---------------------------------------------------------------------------
  // A priority that no class in use or maybe in use holds
  function int free_prio(int w);
    int options [$];
    for (int p = 0; p < 8; p++) begin
      bit taken = 0;
      for (int c = 0; c < NUM_CLASS; c++)
        if (c != w && env.cfg.prio[c] == p && in_use(c) != LEVEL_NO) taken = 1;
      if (!taken) options.push_back(p);
    end
    if (options.size() == 0) return env.rng.range(0, 7);
    return options[env.rng.range(0, options.size() - 1)];
  endfunction

  // A priority and program that an enabled class w can take without sharing
  // a priority against the rules with a class that is or may be in use
  function void pick_move(int w, output int prio, output int rank);
    for (int i = 0; i < 64; i++) begin
      bit clash = 0;
      prio = env.rng.range(0, 7);
      rank = env.rng.range(START_TAG, CONSTANT);
      for (int c = 0; c < NUM_CLASS; c++)
        if (c != w && env.cfg.prio[c] == prio && in_use(c) != LEVEL_NO &&
            (env.cfg.rank[c] != rank || is_tag(rank)))
          clash = 1;
      if (!clash) return;
    end
    prio = env.cfg.prio[w];
    rank = env.cfg.rank[w];
  endfunction

  task random_write(int w = -1);
    agt_rng rng = env.rng;
    bit     enable;
    bit     lossless;
    int     prio;
    int     rank;
    int     r;
    bit     accepted;
    if (w < 0) w = rng.chance(70) ? rng.range(0, TRAFFIC_CLASSES - 1) : rng.range(TRAFFIC_CLASSES, NUM_CLASS - 1);

    // ENABLE and LOSSLESS of a class with traffic are kept: a cleared ENABLE
    // would drop packets at a merge time the ports do not show
    if (w < TRAFFIC_CLASSES && !all_quiet) begin
      enable   = env.cfg.cls_enable[w];
      lossless = env.cfg.lossless[w];
    end else begin
      enable   = rng.chance(60);
      lossless = (w < TRAFFIC_CLASSES) ? 0 : rng.chance(30);
    end

    prio = env.cfg.prio[w];
    rank = env.cfg.rank[w];
    r = rng.range(0, 99);
    if (r < 25) begin
      // fields other than PRIO and RANK
    end else if (r < 45) begin
      // onto the priority of another enabled class with another program
      int others [$];
      for (int c = 0; c < NUM_CLASS; c++) if (c != w && env.cfg.cls_enable[c]) others.push_back(c);
      if (others.size() > 0) begin
        int c = others[rng.range(0, others.size() - 1)];
        prio = env.cfg.prio[c];
        if (is_tag(env.cfg.rank[c])) rank = rng.range(START_TAG, CONSTANT);
        else begin
          rank = rng.range(START_TAG, CONSTANT - 1);
          if (rank >= env.cfg.rank[c]) rank++;
        end
      end
    end else if (r < 50) begin
      rank = rng.range(CONSTANT + 1, 7);
    end else if (r < 85) begin
      prio = free_prio(w);
      rank = rng.range(START_TAG, CONSTANT);
    end else begin
      prio = rng.range(0, 7);
      rank = rng.range(START_TAG, CONSTANT);
    end
    class_write(w, enable, prio, rank, lossless, rng.range(0, 15), accepted);
  endtask

  // ---------------------------------------------------------------------------
  // Steps under traffic
  // ---------------------------------------------------------------------------
  function int pick_active();
    int options [$];
    for (int c = 0; c < TRAFFIC_CLASSES; c++) if (window.active[c] && !pause_mask[c]) options.push_back(c);
    if (options.size() == 0) return -1;
    return options[env.rng.range(0, options.size() - 1)];
  endfunction

  // A class whose only packet in the block has just been accepted whole at
  // its source, or -1
  function int lone_arrival();
    int arrived [NUM_CLASS];
    int options [$];
    for (int c = 0; c < NUM_CLASS; c++) arrived[c] = 0;
    foreach (window.out[i]) begin
      agt_pkt p = window.out[i];
      if (p.t_first < 0 || p.fate != FATE_PENDING) continue;
      if (p.t_last >= env.sys.cycle - 1 && arrived[p.cls] == 0) arrived[p.cls] = 1;
      else arrived[p.cls] = -1;
    end
    for (int c = 0; c < TRAFFIC_CLASSES; c++)
      if (arrived[c] == 1 && window.active[c] && !pause_mask[c]) options.push_back(c);
    if (options.size() == 0) return -1;
    return options[env.rng.range(0, options.size() - 1)];
  endfunction

  // A new PRIO or RANK for a class a few cycles after a packet arrives at it
  // while it is idle, when the flow is being ranked and appended
  task arrival_step();
    longint start = env.sys.cycle;
    int     c;
    int     prio;
    int     rank;
    bit     accepted;
    do begin
      @(posedge env.sys.clk);
      if (env.sys.cycle - start > ARRIVAL_CYCLES || window.done) return;
      c = lone_arrival();
    end while (c < 0);
    env.wait_cycles(env.rng.range(0, 60));
    pick_move(c, prio, rank);
    class_write(c, env.cfg.cls_enable[c], prio, rank, env.cfg.lossless[c], env.cfg.alpha[c], accepted);
    arrival_writes++;
    if (accepted && env.rng.chance(50)) begin
      env.wait_cycles(env.rng.range(0, 30));
      pick_move(c, prio, rank);
      class_write(c, env.cfg.cls_enable[c], prio, rank, env.cfg.lossless[c], env.cfg.alpha[c], accepted);
      arrival_writes++;
    end
  endtask

  // Pause a class, write it while packets queue behind the pause, release it
  task pause_step();
    int c = pick_active();
    if (c < 0) return;
    pause_mask[c]  = 1;
    pause_start[c] = env.sys.cycle;
    env.mac.set_pause(pause_mask);
    env.wait_cycles(env.rng.range(1500, 4000));
    repeat (env.rng.range(1, 3)) begin
      random_write(c);
      env.wait_cycles(env.rng.range(5, 100));
    end
    if (env.rng.chance(50)) random_write();
    pause_mask[c] = 0;
    env.mac.set_pause(pause_mask);
  endtask

  // The firmware sequence for a new PRIO or RANK: take the class out of the
  // traffic, clear ENABLE, wait for OCC_CELLS and BUSY at zero, then write
  // the new PRIO and RANK with ENABLE set
  task move_step();
    int          c = pick_active();
    int unsigned base;
    logic [31:0] occ;
    logic [31:0] cfg_word;
    longint      start;
    bit          accepted;
    int          prio;
    int          rank;
    if (c < 0) return;
    base = CLASS_BASE + BLOCK_STRIDE * c;
    window.active[c] = 0;
    start = env.sys.cycle;
    while (window.in_sources(c) > 0 && env.sys.cycle - start < DRAIN_CYCLES) env.wait_cycles(16);
    env.wait_cycles(300);
    class_write(c, 0, env.cfg.prio[c], env.cfg.rank[c], env.cfg.lossless[c], env.cfg.alpha[c], accepted);
    tb_check(accepted, $sformatf("class %0d: ENABLE not cleared", c));

    start = env.sys.cycle;
    forever begin
      env.regs.read(base + CLS_OCC_CELLS, occ);
      env.regs.read(base + CLS_CFG, cfg_word);
      if (occ[13:0] == 0 && !cfg_word[16]) break;
      if (env.sys.cycle - start > DRAIN_CYCLES) begin
        tb_error($sformatf("class %0d: OCC_CELLS %0d and BUSY %0b after %0d cycles without traffic", c,
                           occ[13:0], cfg_word[16], DRAIN_CYCLES));
        break;
      end
      env.wait_cycles(env.rng.range(50, 400));
      if (env.rng.chance(40)) random_write();
    end
    drained[c] = 1;

    pick_move(c, prio, rank);
    class_write(c, 1, prio, rank, env.cfg.lossless[c], env.rng.range(0, 15), accepted);
    tb_check(accepted, $sformatf("class %0d: not enabled again after its drain", c));
    drained[c] = 0;
    window.active[c] = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Body
  // ---------------------------------------------------------------------------
  task setup();
    agt_rng rng = env.rng;
    int     flow = FIRST_FLOW;
    int     flows [$];
    int     reserve = env.cfg.cells / 8;

    // random priorities and programs that keep the sharing rules
    for (int c = 0; c < NUM_CLASS; c++) begin
      bit enable = (c <= TRAFFIC_CLASSES);
      int prio;
      int rank;
      do begin
        prio = rng.range(0, 7);
        rank = rng.range(START_TAG, CONSTANT);
      end while (env.cfg.class_cfg_refused(c, enable, prio, rank));
      env.regs.agt_class(.inst(1), .cls(c), .prio(prio), .lossless(0), .rank(agt_rank_e'(rank)),
                         .min_cells((c < TRAFFIC_CLASSES) ? reserve : 0), .hdrm_cells(0),
                         .alpha_shift(rng.range(0, 15)), .const_value(rng.next() & 'h7FFF_FFFF),
                         .enable(enable));
      if (c < TRAFFIC_CLASSES) window.class_cells[c] = reserve;
      else window.active[c] = 0;
    end
    for (int c = 0; c < TRAFFIC_CLASSES; c++)
      for (int t = 0; t < 4; t++)
        env.regs.agt_tier(.inst(1), .cls(c), .tier(t), .inv_weight(rng.range(1, 4000)));
    for (int c = 0; c < TRAFFIC_CLASSES; c++)
      repeat (FLOWS_PER_CLASS[c]) begin
        env.regs.agt_flow(.inst(1), .flow(flow), .cls(c), .tier(rng.range(0, 3)), .pace_mbps(0));
        flows.push_back(flow);
        flow++;
      end

    env.mac.backpressure_pct  = rng.range(0, 25);
    env.mac.stall_per_million = rng.range(0, 50);
    for (int s = 0; s < NUM_SRC; s++) begin
      env.src[s].load_pct     = rng.range(8, 16);
      env.src[s].beat_gap_pct = rng.range(0, 10);
    end
    for (int c = 0; c < NUM_CLASS; c++)
      tb_info($sformatf("class %0d: ENABLE %0b PRIO %0d RANK %0d, window %0d cells", c,
                        env.cfg.cls_enable[c], env.cfg.prio[c], env.cfg.rank[c], window.class_cells[c]));
    fork
      window.run(packets, flows, 'hF, LEN_MIXED, 30);
    join_none
  endtask

  task body();
    longint start;
    env.power_on();
    env.sb.no_drop = 1;
    setup();

    while (!window.done) begin
      int r = env.rng.range(0, 99);
      env.wait_cycles(env.rng.range(10, 200));
      if (r < 8) pause_step();
      else if (r < 10) move_step();
      else if (r < 40) arrival_step();
      else random_write();
    end

    // Drained: every class is idle, so every outcome is known
    pause_mask = '0;
    env.mac.set_pause(pause_mask);
    env.wait_sources();
    start = env.sys.cycle;
    while (env.sb.pending() > 0 && env.sys.cycle - start < DRAIN_CYCLES) env.wait_cycles(64);
    env.wait_cycles(1000);
    all_quiet = 1;
    repeat (QUIET_WRITES) random_write();

    tb_info($sformatf("CLASS_CFG writes %0d: %0d refused and %0d accepted as predicted, %0d refused and %0d accepted where busy decides",
                      writes, sure_refused, sure_accepted, either_refused, either_accepted));
    tb_info($sformatf("PRIO or RANK changes of a class with traffic accepted %0d, refused while known busy %0d, %0d written just after an arrival",
                      moves_accepted, busy_refusals, arrival_writes));
    tb_check(either_accepted > 0 && either_refused > 0 && busy_refusals > 0 && moves_accepted > 0,
             "stimulus: a kind of CLASS_CFG outcome was never reached");
    env.end_of_test();
  endtask
endclass

task automatic run_classchg_test(string name, agt_env env, output bit found);
  agt_test_class_cfg_traffic test;
  found = 1'b1;
  case (name)
    "class_cfg_traffic": test = new(env, 6000);
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test.body();
endtask
