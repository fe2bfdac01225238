// =============================================================================
// agt_tests_hold.svh : lossless source hold with pools under one MTU packet
// =============================================================================

// -----------------------------------------------------------------------------
// hold_tiny_pools_<case>: every pool of a lossless class under one MTU packet
// -----------------------------------------------------------------------------
// Class 2 is lossless with a reserve, headroom and shared pool each below
// ceil(MTU/256) cells. Class 0 is lossy and its reserve takes every other
// cell, so SHARED_CELLS comes out at the shared pool of the case. Flow 60 + s
// carries class 2 from source s, flow 70 + s class 0.
//
// short: packets of 1 to 1,518 bytes of both classes on all four sources
// under MAC backpressure and lazy XOFF. The hold follows each packet's own
// cells, so every packet must be sent and no source may stall.
//
// mtu: a 9,216-byte packet of class 2, then a lossy one, on every source. No
// pool limit reaches the 36 cells of the packet, so every source is held
// with the pools empty. Raising MIN_CELLS to 36 lets the four packets through
// one at a time. Four more are held again, and lowering the MTU register
// below their length turns them into length errors.
class agt_test_hold_tiny_pools extends agt_test;
  localparam int LOSSLESS      = 2;
  localparam int LOSSY         = 0;
  localparam int LOSSLESS_FLOW = 60;
  localparam int LOSSY_FLOW    = 70;
  localparam int RESERVE       = 20;
  localparam int HEADROOM      = 24;
  localparam int SHARED        = 30;
  localparam int XON_OFFSET    = 2;
  localparam int STAGED_BEATS  = 8;
  localparam int STALL_CYCLES  = 20000;
  localparam int HOLD_CYCLES   = 5000;
  localparam int SHORT_PKTS    = 1200;

  bit             mtu_case;
  agt_model_admit pools;
  bit             stall_stop;
  longint         frames_before;

  function new(agt_env env, bit mtu_case);
    super.new(env);
    this.mtu_case = mtu_case;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  task configure();
    int lossy_reserve = env.cfg.cells - RESERVE - HEADROOM - SHARED;
    env.regs.agt_class(.inst(1), .cls(LOSSLESS), .prio(5), .lossless(1), .rank(START_TAG), .min_cells(RESERVE),
                       .hdrm_cells(HEADROOM), .alpha_shift(0), .xon_offset(XON_OFFSET), .update_shared(0));
    env.regs.agt_class(.inst(1), .cls(LOSSY), .prio(2), .rank(FINISH_TAG), .min_cells(lossy_reserve));
    tb_check(env.cfg.shared_cells == SHARED,
             $sformatf("stimulus: SHARED_CELLS %0d, expected %0d", env.cfg.shared_cells, SHARED));
    for (int s = 0; s < NUM_SRC; s++) begin
      env.regs.agt_flow(.inst(1), .flow(LOSSLESS_FLOW + s), .cls(LOSSLESS), .tier(s));
      env.regs.agt_flow(.inst(1), .flow(LOSSY_FLOW + s), .cls(LOSSY), .tier(s));
    end
    pools = new(env.cfg);
    env.sb.no_drop = 1;
    tb_info($sformatf("MTU %0d bytes (%0d cells): reserve %0d, headroom %0d, shared %0d cells", env.cfg.mtu,
                      cells_of(env.cfg.mtu), RESERVE, HEADROOM, SHARED));
  endtask

  // ---------------------------------------------------------------------------
  // Port observation
  // ---------------------------------------------------------------------------
  // The ninth beat of a packet is taken only once its first beat has left
  // the staging
  function bit merged(agt_pkt p);
    if (p.t_last >= 0) return 1;
    if (p.t_first < 0) return 0;
    return env.src[p.src].accepted_beats >= p.src_beat_first + STAGED_BEATS;
  endfunction

  // A source with packets to send must take a beat within STALL_CYCLES. A
  // stall ends the test, because nothing in it would release the source.
  task watch_stalls();
    longint last_beats [NUM_SRC];
    longint last_move  [NUM_SRC];
    for (int s = 0; s < NUM_SRC; s++) begin
      last_beats[s] = env.src[s].accepted_beats;
      last_move[s]  = env.sys.cycle;
    end
    while (!stall_stop) begin
      int stalled = 0;
      env.wait_cycles(100);
      for (int s = 0; s < NUM_SRC; s++) begin
        if (env.src[s].accepted_beats != last_beats[s] || env.src[s].idle()) begin
          last_beats[s] = env.src[s].accepted_beats;
          last_move[s]  = env.sys.cycle;
        end else if (env.sys.cycle - last_move[s] > STALL_CYCLES) begin
          tb_error($sformatf("source %0d took no beat for %0d cycles with %0d packets to send", s, STALL_CYCLES,
                             env.src[s].queue.size() + (env.src[s].cur != null)));
          stalled++;
        end
      end
      if (stalled > 0) begin
        check_pools_stalled();
        tb_abort($sformatf("%0d sources stalled", stalled));
      end
    end
  endtask

  task check_pools_stalled();
    logic [31:0] occ;
    logic [31:0] used;
    env.regs.read(CLASS_BASE + BLOCK_STRIDE * LOSSLESS + CLS_OCC_CELLS, occ);
    env.regs.read(REG_SHARED_USED, used);
    tb_info($sformatf("at the stall: class 2 OCC_CELLS %0d, SHARED_USED %0d, MAC frames %0d", occ, used,
                      env.mac.frames));
  endtask

  task check_idle_pools(string when);
    int unsigned base = CLASS_BASE + BLOCK_STRIDE * LOSSLESS;
    env.regs.check_reg(base + CLS_OCC_CELLS, 'h3FFF, 0, {"class 2 OCC_CELLS ", when});
    env.regs.check_reg(base + CLS_HDRM_USED, 'h3FFF, 0, {"class 2 HDRM_USED ", when});
    env.regs.check_reg(REG_SHARED_USED, 'h3FFF, 0, {"SHARED_USED ", when});
    for (int s = 0; s < NUM_SRC; s++)
      tb_check(env.src_vif[s].xoff[LOSSLESS] === 1'b0,
               $sformatf("XOFF of source %0d class 2 set %s with no packet admitted", s, when));
  endtask

  // ---------------------------------------------------------------------------
  // short: packets under every pool, all four sources
  // ---------------------------------------------------------------------------
  function int short_len();
    int r = env.rng.range(0, 99);
    if (r < 40) return env.rng.range(1, 256);
    if (r < 70) return env.rng.range(257, 768);
    return env.rng.range(769, 1518);
  endfunction

  task short_case();
    int lossless = 0;
    for (int s = 0; s < NUM_SRC; s++) begin
      env.src[s].lazy_xoff    = (s % 2 == 0);
      env.src[s].load_pct     = 70;
      env.src[s].beat_gap_pct = 3;
    end
    env.mac.backpressure_pct = 30;
    repeat (SHORT_PKTS) begin
      int s   = env.rng.range(0, NUM_SRC - 1);
      int len = short_len();
      if (env.rng.chance(80)) begin
        tb_check(!pools.held(LOSSLESS, len) && !pools.never_fits(LOSSLESS, len),
                 $sformatf("model: a %0d-byte packet held with the pools empty", len));
        void'(env.send(s, LOSSLESS_FLOW + s, LOSSLESS, len, 0));
        lossless++;
      end else
        void'(env.send(s, LOSSY_FLOW + s, LOSSY, len, env.rng.chance(50)));
    end
    tb_info($sformatf("%0d packets, %0d of class 2", SHORT_PKTS, lossless));
    stall_stop = 0;
    fork
      watch_stalls();
      begin
        env.wait_sources(2000000);
        stall_stop = 1;
      end
    join
    env.mac.backpressure_pct = 0;
    env.end_of_test();
    check_all_sent();
    tb_info($sformatf("class 2 XOFF rises at the ports: %0d", env.sb.xoff_rises[LOSSLESS]));
  endtask

  function void check_all_sent();
    int sent = 0;
    foreach (env.sb.all[i]) begin
      agt_pkt p = env.sb.all[i];
      if (p.exp_err != ERR_NONE) continue;
      tb_check(p.fate == FATE_SENT, $sformatf("packet not sent: %s, fate %s", p.image(), p.fate.name()));
      if (p.fate == FATE_SENT) sent++;
    end
    tb_info($sformatf("%0d packets sent, none dropped", sent));
  endfunction

  // ---------------------------------------------------------------------------
  // mtu: packets larger than every pool limit
  // ---------------------------------------------------------------------------
  // One MTU packet of class 2 and one lossy packet behind it on every source
  task send_round(ref agt_pkt held [$], ref agt_pkt behind [$]);
    held.delete();
    behind.delete();
    for (int s = 0; s < NUM_SRC; s++) begin
      held.push_back(env.send(s, LOSSLESS_FLOW + s, LOSSLESS, env.cfg.mtu, 0));
      behind.push_back(env.send(s, LOSSY_FLOW + s, LOSSY, 64, 0));
    end
  endtask

  // Every source shows its first beat and fills its staging, and no beat
  // past the staging is taken while the pools stay empty
  task check_held(agt_pkt held [$], agt_pkt behind [$], string when);
    int low [NUM_SRC];
    foreach (held[i])
      tb_check(pools.never_fits(LOSSLESS, held[i].len),
               $sformatf("model: %s fits a pool %s", held[i].image(), when));
    env.wait_cycles(HOLD_CYCLES);
    for (int s = 0; s < NUM_SRC; s++) low[s] = 0;
    repeat (500) begin
      @(posedge env.sys.clk);
      for (int s = 0; s < NUM_SRC; s++)
        if (env.src_vif[s].tvalid === 1'b1 && env.src_vif[s].tready === 1'b0) low[s]++;
    end
    foreach (held[i]) begin
      tb_check(held[i].t_first >= 0 && !merged(held[i]),
               $sformatf("%s %s: first beat %0s, %0d beats taken", held[i].image(), when,
                         (held[i].t_first >= 0) ? "taken" : "not shown",
                         env.src[i].accepted_beats - held[i].src_beat_first + 1));
      tb_check(low[i] == 500, $sformatf("source %0d not held %s: TREADY low in %0d of 500 cycles", i, when, low[i]));
      tb_check(behind[i].t_first < 0, $sformatf("%s taken behind a held packet %s", behind[i].image(), when));
    end
    tb_check(env.mac.frames == frames_before, $sformatf("MAC sent %0d frames %s", env.mac.frames - frames_before, when));
    check_idle_pools(when);
  endtask

  task wait_done(agt_pkt pkts [$], string when);
    longint start = env.sys.cycle;
    foreach (pkts[i])
      while (pkts[i].fate == FATE_PENDING || pkts[i].t_last < 0) begin
        @(posedge env.sys.clk);
        if (env.sys.cycle - start > 200000) begin
          tb_error($sformatf("%s not through 200,000 cycles %s", pkts[i].image(), when));
          return;
        end
      end
  endtask

  task mtu_case_body();
    agt_pkt      held [$];
    agt_pkt      behind [$];
    logic [31:0] data;
    int unsigned min_cells = CLASS_BASE + BLOCK_STRIDE * LOSSLESS + CLS_MIN_CELLS;
    int          n = cells_of(env.cfg.mtu);

    // Held with the pools empty
    frames_before = env.mac.frames;
    send_round(held, behind);
    check_held(held, behind, "with every pool limit under the packet");

    // MIN_CELLS raised to the packet's cells: the four go through one at a
    // time, each waiting for the release of the one before
    env.regs.write(min_cells, n);
    env.cfg.min_cells[LOSSLESS] = n;
    tb_check(!pools.never_fits(LOSSLESS, env.cfg.mtu) && !pools.held(LOSSLESS, env.cfg.mtu),
             "model: an MTU packet still held with MIN_CELLS at its cells");
    wait_done(held, "after MIN_CELLS was raised");
    wait_done(behind, "after MIN_CELLS was raised");
    foreach (held[i])
      tb_check(held[i].fate == FATE_SENT, $sformatf("%s not sent after MIN_CELLS was raised", held[i].image()));
    env.wait_cycles(500);
    check_idle_pools("after the held packets were sent");

    // Held again, then the MTU register lowered below their length. Each
    // held beat is merged under the new MTU and dropped with code 6.
    env.regs.write(min_cells, RESERVE);
    env.cfg.min_cells[LOSSLESS] = RESERVE;
    frames_before = env.mac.frames;
    send_round(held, behind);
    check_held(held, behind, "with the limits lowered again");
    env.regs.set_mtu(env.cfg.mtu - 256);
    foreach (held[i]) held[i].exp_err = env.cfg.check_descriptor(held[i].flow, held[i].cls, held[i].len);
    foreach (held[i])
      tb_check(held[i].exp_err == ERR_LENGTH, $sformatf("model: %s not a length error under MTU %0d",
                                                         held[i].image(), env.cfg.mtu));
    wait_done(behind, "after the MTU was lowered");
    foreach (held[i])
      tb_check(held[i].t_last >= 0 && held[i].fate == FATE_ERROR,
               $sformatf("%s not dropped with code 6 after the MTU was lowered: fate %s", held[i].image(),
                         held[i].fate.name()));
    env.regs.set_mtu(MTU_RESET);
    env.end_of_test();
    env.regs.read(REG_ERR_COUNT + 4 * ERR_LENGTH, data);
    tb_check(data == NUM_SRC, $sformatf("ERR_COUNT[6] %0d, expected %0d", data, NUM_SRC));
  endtask

  task body();
    env.power_on();
    configure();
    if (mtu_case) mtu_case_body();
    else short_case();
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_hold_test(string name, agt_env env, output bit found);
  agt_test_hold_tiny_pools test;
  found = 1'b1;
  case (name)
    "hold_tiny_pools_short": test = new(env, 0);
    "hold_tiny_pools_mtu":   test = new(env, 1);
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test.body();
endtask
