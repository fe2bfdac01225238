// =============================================================================
// agt_tests_cover.svh : lossless hold and reset during a flush
// =============================================================================

// -----------------------------------------------------------------------------
// hold_no_shared: lossless sources held while lossy traffic takes the last
// shared cell
// -----------------------------------------------------------------------------
class agt_test_hold_no_shared extends agt_test;
  localparam int SHARED       = 200;
  localparam int LOSSLESS     = 2;
  localparam int LOSSY_SOURCE = 3;
  localparam int HELD_CYCLES  = 2000;

  int             lossy_classes [$] = '{1, 3, 4, 5, 6};
  int             lossy_flows   [$] = '{80, 81, 82, 83, 84};
  agt_model_admit pools;

  function new(agt_env env);
    super.new(env);
  endfunction

  task read_cells(int unsigned addr, output int cells);
    logic [31:0] data;
    env.regs.read(addr, data);
    cells = int'(data & 'h3FFF);
  endtask

  // Nothing of the lossless class admitted while its sources are held
  task check_class_empty(string when);
    int unsigned base = CLASS_BASE + BLOCK_STRIDE * LOSSLESS;
    env.regs.check_reg(base + CLS_OCC_CELLS, 'h3FFF, 0, {"class 2 OCC_CELLS ", when});
    env.regs.check_reg(base + CLS_HDRM_USED, 'h3FFF, 0, {"class 2 HDRM_USED ", when});
  endtask

  // Every lossless source shows a first beat with TREADY low for a while
  task check_held(int cycles, string when);
    int low [NUM_SRC];
    for (int s = 0; s < LOSSY_SOURCE; s++) low[s] = 0;
    repeat (cycles) begin
      @(posedge env.sys.clk);
      for (int s = 0; s < LOSSY_SOURCE; s++)
        if (env.src_vif[s].tvalid === 1'b1 && env.src_vif[s].tready === 1'b0) low[s]++;
    end
    for (int s = 0; s < LOSSY_SOURCE; s++)
      tb_check(low[s] == cycles,
               $sformatf("source %0d not held %s: TREADY low in %0d of %0d cycles", s, when, low[s], cycles));
  endtask

  // Lossy packets of the classes given, on the fourth source, until `left`
  // shared cells are free or no class can take more. A class is admitted to
  // the shared pool while its occupancy plus the packet is at most the free
  // count (ALPHA_SHIFT 0), so each packet is sized to fit.
  task fill_shared(int left, int classes [$], int class_flows [$], output int filled);
    int mtu_cells = (env.cfg.mtu + 255) / 256;
    filled = 0;
    for (int step = 0; step < 40; step++) begin
      int best = -1;
      int best_occ = 0;
      int best_flow = 0;
      int cells;
      int used;
      int free;
      agt_pkt p;
      read_cells(REG_SHARED_USED, used);
      free = SHARED - used;
      if (free <= left) break;
      foreach (classes[i]) begin
        int occ;
        read_cells(CLASS_BASE + BLOCK_STRIDE * classes[i] + CLS_OCC_CELLS, occ);
        if (free - occ > 0 && (best < 0 || occ < best_occ)) begin
          best      = classes[i];
          best_occ  = occ;
          best_flow = class_flows[i];
        end
      end
      if (best < 0) break;
      cells = free - best_occ;
      if (cells > free - left) cells = free - left;
      if (cells > mtu_cells) cells = mtu_cells;
      p = env.send(LOSSY_SOURCE, best_flow, best, 256 * cells - env.rng.range(0, 255), 0);
      wait_accepted(p);
      env.wait_cycles(100);
      filled += cells;
    end
  endtask

  task body();
    agt_pkt lossless [$];
    agt_pkt late;
    int     mtu_cells;
    int     used;
    int     filled;
    int     reserve;
    int     room;

    env.power_on();
    mtu_cells = (env.cfg.mtu + 255) / 256;

    // Pools: a small shared pool, the rest reserved for class 0, which sends
    // nothing
    reserve = env.cfg.cells - SHARED - 32;
    env.regs.agt_class(.inst(1), .cls(LOSSLESS), .prio(5), .lossless(1), .rank(START_TAG), .min_cells(16),
                       .hdrm_cells(16), .alpha_shift(0), .xon_offset(4));
    foreach (lossy_classes[i])
      env.regs.agt_class(.inst(1), .cls(lossy_classes[i]), .prio(i == 0 ? 6 : i), .rank(FINISH_TAG),
                         .min_cells(0), .alpha_shift(0));
    env.regs.agt_class(.inst(1), .cls(0), .prio(0), .rank(START_TAG), .min_cells(reserve));
    env.regs.agt_class(.inst(1), .cls(7), .prio(7), .rank(START_TAG), .min_cells(0), .alpha_shift(0));
    tb_check(env.cfg.shared_cells == SHARED,
             $sformatf("stimulus: SHARED_CELLS %0d, expected %0d", env.cfg.shared_cells, SHARED));
    for (int s = 0; s < LOSSY_SOURCE; s++)
      env.regs.agt_flow(.inst(1), .flow(70 + s), .cls(LOSSLESS), .tier(s));
    foreach (lossy_classes[i]) env.regs.agt_flow(.inst(1), .flow(80 + i), .cls(lossy_classes[i]), .tier(0));
    env.regs.agt_flow(.inst(1), .flow(87), .cls(7), .tier(0));

    // Nothing leaves, so no charge is released
    env.mac.stall = 1 << 30;

    // Lossy packets on the fourth source leave fewer free shared cells than
    // an MTU packet needs, and the reserve and headroom of the lossless class
    // are smaller than that too. Class 7 is kept empty for the last cells.
    fill_shared(mtu_cells / 2, lossy_classes, lossy_flows, filled);
    read_cells(REG_SHARED_USED, used);
    tb_info($sformatf("lossy packets took %0d cells, shared pool at %0d of %0d", filled, used, SHARED));
    tb_check(SHARED - used > 0 && SHARED - used < mtu_cells,
             $sformatf("stimulus: %0d free shared cells, expected 1 to %0d", SHARED - used, mtu_cells - 1));

    // Lossless sources held while shared cells are still free. The hold
    // follows each packet's own cells, so every packet is longer than the
    // free cells of each pool of its class.
    pools = new(env.cfg);
    pools.shared_used = used;
    check_class_empty("before the lossless packets");
    room = SHARED - used;
    if (env.cfg.min_cells[LOSSLESS] > room) room = env.cfg.min_cells[LOSSLESS];
    if (env.cfg.hdrm_cells[LOSSLESS] > room) room = env.cfg.hdrm_cells[LOSSLESS];
    for (int k = 0; k < 30; k++)
      for (int s = 0; s < LOSSY_SOURCE; s++) begin
        int len = env.rng.range(256 * room + 1, env.cfg.mtu);
        tb_check(pools.held(LOSSLESS, len) && !pools.never_fits(LOSSLESS, len),
                 $sformatf("model: a %0d-byte packet of class %0d not held with %0d shared cells free", len,
                           LOSSLESS, SHARED - used));
        lossless.push_back(env.send(s, 70 + s, LOSSLESS, len, 0));
      end
    env.wait_cycles(HELD_CYCLES);
    check_held(200, "with shared cells free");
    check_class_empty("with shared cells free");
    read_cells(REG_SHARED_USED, used);
    tb_info($sformatf("lossless sources held at %0d of %0d shared cells", used, SHARED));
    tb_check(used < SHARED, $sformatf("stimulus: shared pool used up (%0d cells) before the hold", used));

    // The lossy source takes what is left while they are held
    fill_shared(0, '{7}, '{87}, filled);
    read_cells(REG_SHARED_USED, used);
    tb_info($sformatf("lossy packets took %0d more cells, shared pool at %0d of %0d", filled, used, SHARED));
    tb_check(used == SHARED, $sformatf("stimulus: shared pool at %0d of %0d cells", used, SHARED));

    // Held with no shared cell free, and a lossy packet is now dropped
    pools.shared_used = used;
    foreach (lossless[i])
      tb_check(pools.held(LOSSLESS, lossless[i].len),
               $sformatf("model: %s not held with no shared cell free", lossless[i].image()));
    check_held(200, "with no shared cell free");
    check_class_empty("with no shared cell free");
    late = env.send(LOSSY_SOURCE, lossy_flows[0], lossy_classes[0], 64, 0);
    wait_accepted(late);
    env.wait_cycles(200);
    read_cells(REG_SHARED_USED, used);
    tb_check(used == SHARED, $sformatf("SHARED_USED %0d after a packet with no free cell", used));

    env.mac.stall = 0;
    env.end_of_test();
    tb_check(late.fate == FATE_DROPPED, $sformatf("packet with no free shared cell not dropped: %s", late.image()));
    foreach (lossless[i])
      tb_check(lossless[i].fate == FATE_SENT, $sformatf("lossless packet not sent: %s", lossless[i].image()));
  endtask
endclass

// -----------------------------------------------------------------------------
// reset_in_flush: reset while a flush still holds queued packets
// -----------------------------------------------------------------------------
class agt_test_reset_in_flush extends agt_test;
  localparam int FLOW    = 20;
  localparam int OTHER   = 21;
  localparam int PACKETS = 40;

  function new(agt_env env);
    super.new(env);
  endfunction

  task setup();
    env.regs.agt_class(.inst(1), .cls(1), .prio(1), .rank(START_TAG), .min_cells(1024));
    env.regs.agt_class(.inst(1), .cls(3), .prio(3), .rank(FINISH_TAG), .min_cells(512));
    env.regs.agt_flow(.inst(1), .flow(FLOW), .cls(1), .tier(0));
    env.regs.agt_flow(.inst(1), .flow(OTHER), .cls(3), .tier(1));
  endtask

  // One round: DRAIN with the MAC holding TREADY low, or DISCARD with the
  // class paused. Neither flush can finish before the reset.
  task round(agt_flush_e mode);
    agt_pkt      stored [$];
    agt_pkt      renewed [$];
    agt_pkt      invalid;
    logic [31:0] data;
    longint      t0;
    longint      frames;
    bit          paused = (mode == DISCARD);

    setup();
    if (paused) env.mac.set_pause(8'h02);
    else env.mac.stall = 1 << 30;
    env.wait_cycles(50);
    for (int k = 0; k < PACKETS; k++) begin
      stored.push_back(env.send(k % NUM_SRC, FLOW, 1, env.pick_len(LEN_MIXED), 0));
      if (k % 2 == 0) stored.push_back(env.send(k % NUM_SRC, OTHER, 3, env.pick_len(LEN_MIXED), 0));
    end
    env.wait_sources();
    env.wait_cycles(200);
    if (!paused) tb_check(env.sb.sent_pkts == 0, "stimulus: a packet left while the MAC held TREADY low");

    // Flush, a refused second flush, and the reset while the first is busy
    env.regs.agt_flush(.inst(1), .flow(FLOW), .mode(mode), .wait_done(0), .paused(paused));
    env.wait_cycles(env.rng.range(0, 200));
    env.regs.check_reg(REG_STATUS, 'hC, 1 << STATUS_FLUSH_BUSY, $sformatf("STATUS of a %s flush before reset", mode.name()));
    env.regs.write(REG_FLUSH_CTRL, OTHER, 1);
    if (!paused) begin
      env.regs.read(CLASS_BASE + BLOCK_STRIDE * 1 + CLS_OCC_CELLS, data);
      tb_check((data & 'h3FFF) != 0, "stimulus: no cell of the draining flow left before reset");
    end
    env.reset_dut(.cycles(env.rng.range(1, 20)));
    frames = env.mac.frames;

    // STATUS in the first cycle after reset shows no flush
    t0 = env.sys.cycle;
    env.regs.read(REG_STATUS, data, 0, 1);
    tb_check(env.sys.cycle - t0 <= 8, $sformatf("STATUS read after reset took %0d cycles", env.sys.cycle - t0));
    tb_check(data[3:0] == 4'h0, $sformatf("STATUS 0x%01h in the first cycle after a reset during a flush", data[3:0]));
    env.mac.stall = 0;
    env.mac.set_pause(8'h00);

    // The flushed flow is invalid, and its read waits for initialization
    t0 = env.sys.cycle;
    env.regs.read(FLOW_BASE + 8 * FLOW, data);
    tb_check(env.sys.cycle - t0 > 1000, "FLOW_CFG read completed long before initialization could end");
    tb_check(data[0] == 0, "flushed flow valid after reset");
    env.wait_init();
    env.regs.check_reg(REG_STATUS, 'hF, 'h1, "STATUS after a reset during a flush");
    env.regs.check_reg(REG_IRQ_STATUS, '1, 0, "IRQ_STATUS after a reset during a flush");
    env.check_empty();

    // No stored packet leaves
    env.wait_cycles(5000);
    tb_check(env.mac.frames == frames,
             $sformatf("%0d frames left after the reset with none sent", env.mac.frames - frames));
    foreach (stored[i])
      if (stored[i].flow == FLOW)
        tb_check(stored[i].fate == FATE_RESET, $sformatf("packet of the flushed flow not lost to reset: %s",
                                                         stored[i].image()));

    // A packet of the unconfigured flow is dropped as invalid, not flushing.
    // Configured again, the flow carries packets and takes a new flush.
    invalid = env.send(0, FLOW, 1, 200, 0);
    wait_accepted(invalid);
    env.wait_cycles(100);
    setup();
    for (int k = 0; k < 12; k++) renewed.push_back(env.send(k % NUM_SRC, FLOW, 1, env.pick_len(LEN_MIXED), 0));
    env.wait_sources();
    env.regs.agt_flush(.inst(1), .flow(FLOW), .mode(mode), .wait_done(1));
    env.regs.check_reg(REG_STATUS, 'hC, 1 << STATUS_FLUSH_DONE, "STATUS after a flush that follows the reset");
    env.end_of_test();
    tb_check(invalid.fate == FATE_ERROR && invalid.exp_err == ERR_FLOW_INVALID,
             $sformatf("packet of a flow invalid after reset: %s", invalid.image()));
    if (mode == DRAIN)
      foreach (renewed[i])
        tb_check(renewed[i].fate == FATE_SENT, $sformatf("packet after the reset not sent: %s", renewed[i].image()));
  endtask

  task body();
    env.power_on();
    round(DRAIN);
    round(DISCARD);
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_cover_test(string name, agt_env env, output bit found);
  agt_test test;
  found = 1'b1;
  case (name)
    "hold_no_shared": begin agt_test_hold_no_shared t = new(env); test = t; end
    "reset_in_flush": begin agt_test_reset_in_flush t = new(env); test = t; end
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test.body();
endtask
