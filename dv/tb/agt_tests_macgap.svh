// =============================================================================
// agt_tests_macgap.svh : MAC frames under competing charge releases
// =============================================================================

// -----------------------------------------------------------------------------
// mac_gap: no idle cycle inside a MAC frame while releases compete
// -----------------------------------------------------------------------------
// Charges come back to admission at one release port that takes one charge
// per cycle, shared in turn by sent packets, flush discards and packets
// dropped after admission (errors 7 to 9). The test loads all three at once.
// Each round queues a backlog of short packets of class 0 on many flows of
// one list behind a pause, and one flow of class 1 with one-cell packets
// behind a pause of its own. Class 0 is then released with i_mac_tready high
// in every cycle, a DISCARD flush of the class 1 flow is started while class
// 1 stays paused, and the four sources send packets of class 2 with errors 7
// to 9 for as long as the backlog lasts.
//
// In every cycle from a frame's first beat to its last, o_mac_tvalid must be
// high. The scoreboard checks every frame and the per-flow order as usual.
//
// Sent packets bring one release per decision slot at most, which the port
// can give them while it takes turns with one other source. They outrun it
// only in a burst of one-beat frames sent back to back, one per cycle, from
// the chosen work that builds up to the lead behind a long frame. Round 2
// shapes the backlog for this. While another source requests in every
// cycle, a burst of BURST_FRAMES gains the 8 entries of the egress queue.
//
// The competing releases are counted within the run, between register reads
// that both lie inside it: the error drops from ERR_COUNT[7] to ERR_COUNT[9],
// and the flush discards from OCC_CELLS of class 1, which only they lower.
// Over the windows there must be at least one competing release for every
// two packets sent, so that another source can take every other turn of a
// burst, and at least min_bursts bursts. A run below either fails as a
// stimulus error.
class agt_test_mac_gap extends agt_test;
  localparam int SHORT_CLASS   = 0;
  localparam int FLUSH_CLASS   = 1;
  localparam int ERROR_CLASS   = 2;
  localparam int SHORT_FLOW    = 200;
  localparam int FLUSH_FLOW    = 100;
  localparam int ERROR_FLOW    = 120;
  localparam int ONE_BEAT_PCT  = 70;
  localparam int BURST_PKTS    = 20;
  localparam int BURST_FRAMES  = 16;
  localparam int ERROR_CELLS   = 128;
  localparam int CELL_MARGIN   = 32;
  localparam int QUEUED_ERRORS = 2;

  // The last reads of a window start while this many packets of the backlog
  // are left, about 100 cycles of work, so that they end inside the run
  localparam int END_MARGIN    = 48;
  localparam int RUN_LIMIT     = 400000;
  localparam int SHOWN_GAPS    = 6;

  int          rounds;
  int          short_count;
  int          short_cells;
  int          flush_count;
  int          short_flows;
  int          min_bursts;

  // Port watch
  bit          watching;
  longint      gap_cycles [$];
  longint      gap_count;
  longint      not_ready;
  longint      burst_ends [$];
  int          burst_frames [$];
  int          longest_burst;

  // Error stimulus
  bit          feeding;
  int          error_sent [3];

  function new(agt_env env, bit reduced);
    super.new(env);
    rounds      = 3;
    short_count = reduced ? 400 : 2400;
    short_cells = reduced ? 600 : 4000;
    flush_count = reduced ? 160 : 1200;
    short_flows = reduced ? 32 : 64;
    min_bursts  = reduced ? 5 : 20;
  endfunction

  // ---------------------------------------------------------------------------
  // Port watch
  // ---------------------------------------------------------------------------
  // A burst is a run of cycles that each carry a whole one-beat frame
  task watch_port();
    bit in_frame = 0;
    int run = 0;
    forever begin
      bit beat;
      bit single;
      @(posedge env.sys.clk);
      if (!env.sys.rst_n) begin
        in_frame = 0;
        run = 0;
        continue;
      end
      if (watching && env.mac_vif.tready !== 1'b1) not_ready++;
      if (in_frame && env.mac_vif.tvalid !== 1'b1) begin
        gap_count++;
        if (gap_cycles.size() < 1000) gap_cycles.push_back(env.sys.cycle);
      end
      beat   = env.mac_vif.tvalid === 1'b1 && env.mac_vif.tready === 1'b1;
      single = beat && !in_frame && env.mac_vif.tlast === 1'b1;
      if (single) run++;
      else begin
        if (run >= BURST_FRAMES) begin
          burst_ends.push_back(env.sys.cycle - 1);
          burst_frames.push_back(run);
        end
        if (run > longest_burst) longest_burst = run;
        run = 0;
      end
      if (beat) in_frame = !env.mac_vif.tlast;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Error stimulus
  // ---------------------------------------------------------------------------
  // Early last and keep errors take one beat, overlength two
  function void send_error(int s);
    int     pick = env.rng.range(0, 9);
    agt_pkt p;
    if (pick < 4) begin
      p = env.send(s, ERROR_FLOW + s, ERROR_CLASS, env.rng.range(65, 256), 0);
      p.inject(ERR_EARLY_LAST, 0);
      error_sent[1]++;
    end else if (pick < 8) begin
      p = env.send(s, ERROR_FLOW + s, ERROR_CLASS, env.rng.range(1, 64), 0);
      p.inject(ERR_KEEP, 0);
      error_sent[2]++;
    end else begin
      p = env.send(s, ERROR_FLOW + s, ERROR_CLASS, env.rng.range(1, 64), 0);
      p.inject(ERR_OVERLENGTH, 0);
      error_sent[0]++;
    end
  endfunction

  task feed_errors();
    while (feeding) begin
      for (int s = 0; s < NUM_SRC; s++)
        while (env.src[s].queue.size() < QUEUED_ERRORS) send_error(s);
      @(posedge env.sys.clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Backlog lengths
  // ---------------------------------------------------------------------------
  // The flows share one list, so packets leave in the order they are queued.
  // Round 0 mixes the lengths at random. Round 1 alternates blocks of one
  // turn of the flows, three and four beats, then one beat, with a few of two
  // beats in each. The long blocks keep the chosen work at the lead, which
  // leaves dequeue slots to the flush, and the short blocks follow them at
  // one packet per decision. Round 2 repeats a frame of 20 to 32 beats,
  // BURST_PKTS one-beat packets and one of two to four beats. Decisions stop
  // during the long frame until its last beats are within the lead, and the
  // one-beat packets chosen meanwhile then leave back to back.
  function int short_length(int round, int n);
    bit long_block = (n / short_flows) % 2 == 0;
    int step = n % (BURST_PKTS + 2);
    case (round)
      0: return env.rng.chance(ONE_BEAT_PCT) ? env.rng.range(4, 64) : env.rng.range(65, 256);
      1: begin
        if (env.rng.chance(10)) return env.rng.range(65, 128);
        return long_block ? env.rng.range(129, 256) : env.rng.range(4, 64);
      end
      default: begin
        if (step == 0) return env.rng.range(1280, 2048);
        if (step <= BURST_PKTS) return env.rng.range(4, 64);
        return env.rng.range(65, 256);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Release counts
  // ---------------------------------------------------------------------------
  task read_releases(output longint errors, output longint flush_cells);
    logic [31:0] data;
    errors = 0;
    for (int e = ERR_OVERLENGTH; e <= ERR_KEEP; e++) begin
      env.regs.read(REG_ERR_COUNT + 4 * e, data);
      errors += data;
    end
    env.regs.read(CLASS_BASE + BLOCK_STRIDE * FLUSH_CLASS + CLS_OCC_CELLS, data);
    flush_cells = data[13:0];
  endtask

  task wait_flush_cells(int cells, int timeout = 200000);
    logic [31:0] data;
    longint      start = env.sys.cycle;
    forever begin
      env.regs.read(CLASS_BASE + BLOCK_STRIDE * FLUSH_CLASS + CLS_OCC_CELLS, data);
      if (data[13:0] == cells) return;
      if (env.sys.cycle - start > timeout) begin
        tb_error($sformatf("class %0d OCC_CELLS %0d, expected %0d within %0d cycles", FLUSH_CLASS,
                           data[13:0], cells, timeout));
        return;
      end
      env.wait_cycles(100);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------
  task configure();
    env.mac.line_rate         = 0;
    env.mac.backpressure_pct  = 0;
    env.mac.stall_per_million = 0;
    env.regs.agt_class(.inst(1), .cls(SHORT_CLASS), .prio(2), .rank(START_TAG),
                       .min_cells(short_cells + CELL_MARGIN));
    env.regs.agt_class(.inst(1), .cls(FLUSH_CLASS), .prio(1), .rank(START_TAG),
                       .min_cells(flush_count + CELL_MARGIN));
    env.regs.agt_class(.inst(1), .cls(ERROR_CLASS), .prio(0), .rank(START_TAG), .min_cells(ERROR_CELLS));
    for (int i = 0; i < short_flows; i++)
      env.regs.agt_flow(.inst(1), .flow(SHORT_FLOW + i), .cls(SHORT_CLASS), .tier(0));
    for (int r = 0; r < rounds; r++)
      env.regs.agt_flow(.inst(1), .flow(FLUSH_FLOW + r), .cls(FLUSH_CLASS), .tier(0));
    for (int s = 0; s < NUM_SRC; s++)
      env.regs.agt_flow(.inst(1), .flow(ERROR_FLOW + s), .cls(ERROR_CLASS), .tier(0));
  endtask

  // ---------------------------------------------------------------------------
  // One round
  // ---------------------------------------------------------------------------
  task run_round(int round, ref longint total_window, ref longint total_sent,
                 ref longint total_errors, ref longint total_discards, ref int total_bursts);
    agt_pkt short_pkts [$];
    agt_pkt flush_pkts [$];
    int     flush_flow = FLUSH_FLOW + round;
    int     multi = 0;
    int     sent_in_window = 0;
    int     gaps_in_window = 0;
    int     bursts_in_window = 0;
    int     bursts_before = burst_ends.size();
    int     cells = 0;
    int     gaps_before = gap_cycles.size();
    longint frames0;
    longint released;
    longint t_start;
    longint t_end;
    longint run_first = -1;
    longint run_last = -1;
    longint errors0, errors1;
    longint cells0, cells1;
    longint window;

    // Backlogs behind the pauses
    env.mac.set_pause(8'((1 << SHORT_CLASS) | (1 << FLUSH_CLASS)));
    env.wait_cycles(200);
    for (int n = 0; n < short_count; n++) begin
      int f   = SHORT_FLOW + n % short_flows;
      int len = short_length(round, n);
      if (len > 64 && len <= 256) multi++;
      cells += cells_of(len);
      short_pkts.push_back(env.send(n % NUM_SRC, f, SHORT_CLASS, len, 0));
    end
    tb_check(cells <= short_cells, $sformatf("stimulus: round %0d queues %0d cells of class %0d, reserve %0d",
                                             round, cells, SHORT_CLASS, short_cells));
    for (int n = 0; n < flush_count; n++)
      flush_pkts.push_back(env.send(n % NUM_SRC, flush_flow, FLUSH_CLASS, env.rng.range(4, 256), 0));
    foreach (short_pkts[i]) wait_accepted(short_pkts[i]);
    foreach (flush_pkts[i]) wait_accepted(flush_pkts[i]);
    env.wait_cycles(500);
    wait_flush_cells(flush_count, 1000);

    // Release, then the flush and the errors once the port runs
    frames0  = env.mac.frames;
    released = env.sys.cycle;
    watching = 1;
    env.mac.set_pause(8'(1 << FLUSH_CLASS));
    env.wait_cycles(64);
    feeding = 1;
    fork feed_errors(); join_none
    env.regs.agt_flush(.inst(1), .flow(flush_flow), .mode(DISCARD), .wait_done(0), .paused(1));

    // Window of the release counts
    t_start = env.sys.cycle;
    read_releases(errors0, cells0);
    while (short_count - int'(env.mac.frames - frames0) > END_MARGIN) begin
      @(posedge env.sys.clk);
      if (env.sys.cycle - released > RUN_LIMIT) begin
        tb_error($sformatf("round %0d: %0d packets of the backlog left %0d cycles after the release", round,
                           short_count - int'(env.mac.frames - frames0), RUN_LIMIT));
        break;
      end
    end
    read_releases(errors1, cells1);
    t_end = env.sys.cycle;
    feeding = 0;

    // Rest of the backlog, the errors already queued, then the discards
    while (int'(env.mac.frames - frames0) < short_count && env.sys.cycle - released <= RUN_LIMIT)
      @(posedge env.sys.clk);
    env.wait_sources();
    watching = 0;
    wait_flush_cells(0);
    env.mac.set_pause(8'h00);
    env.regs.flush_wait(flush_flow);

    // Figures of the round
    foreach (short_pkts[i]) begin
      agt_pkt p = short_pkts[i];
      if (p.fate != FATE_SENT) continue;
      if (run_first < 0 || p.t_out_first < run_first) run_first = p.t_out_first;
      if (p.t_out_last > run_last) run_last = p.t_out_last;
      if (p.t_out_first >= t_start && p.t_out_first <= t_end) sent_in_window++;
    end
    for (int i = gaps_before; i < gap_cycles.size(); i++)
      if (gap_cycles[i] >= t_start && gap_cycles[i] <= t_end) gaps_in_window++;
    for (int i = bursts_before; i < burst_ends.size(); i++)
      if (burst_ends[i] - burst_frames[i] + 1 >= t_start && burst_ends[i] <= t_end) bursts_in_window++;
    window    = t_end - t_start + 1;
    tb_info($sformatf("round %0d: %0d packets of class %0d on %0d flows (%0d of 2 to 4 beats, %0d cells), first beat %0d cycles after the release, last beat %0d cycles later",
                      round, short_count, SHORT_CLASS, short_flows, multi, cells, run_first - released,
                      run_last - run_first));
    tb_info($sformatf("round %0d: window of %0d cycles, %0d packets sent, %0d error drops and %0d flush discards, %0d bursts of %0d or more one-beat frames, %0d gaps inside a packet",
                      round, window, sent_in_window, errors1 - errors0, cells0 - cells1, bursts_in_window,
                      BURST_FRAMES, gaps_in_window));
    total_window   += window;
    total_sent     += sent_in_window;
    total_errors   += errors1 - errors0;
    total_discards += cells0 - cells1;
    total_bursts   += bursts_in_window;
  endtask

  // ---------------------------------------------------------------------------
  // Gaps named by their frames
  // ---------------------------------------------------------------------------
  function string gap_text(longint cycle);
    foreach (env.sb.all[i]) begin
      agt_pkt p = env.sb.all[i];
      if (p.fate == FATE_SENT && p.t_out_first < cycle && p.t_out_last > cycle)
        return $sformatf("cycle %0d, after beat %0d of a %0d-beat frame (%s)", cycle,
                         cycle - p.t_out_first, beats_of(p.len), p.image());
    end
    return $sformatf("cycle %0d", cycle);
  endfunction

  task body();
    longint total_window = 0;
    longint total_sent = 0;
    longint total_errors = 0;
    longint total_discards = 0;
    int     total_bursts = 0;

    env.power_on();
    env.sb.no_drop = 1;
    configure();
    fork watch_port(); join_none

    for (int r = 0; r < rounds; r++)
      run_round(r, total_window, total_sent, total_errors, total_discards, total_bursts);

    tb_info($sformatf("%0d rounds: windows of %0d cycles, %0d packets sent, %0d error drops (%0d early last, %0d keep, %0d overlength sent) and %0d flush discards",
                      rounds, total_window, total_sent, total_errors, error_sent[1], error_sent[2],
                      error_sent[0], total_discards));
    tb_info($sformatf("%0d bursts of %0d or more one-beat frames in the windows, the longest %0d frames",
                      total_bursts, BURST_FRAMES, longest_burst));
    tb_check(2 * (total_errors + total_discards) >= total_sent && total_bursts >= min_bursts,
             $sformatf("stimulus: %0d competing releases for %0d packets sent, at least %0d needed, and %0d bursts, at least %0d needed: release-load",
                       total_errors + total_discards, total_sent, (total_sent + 1) / 2, total_bursts, min_bursts));
    for (int i = 0; i < gap_cycles.size() && i < SHOWN_GAPS; i++)
      tb_info($sformatf("gap inside a packet at %s", gap_text(gap_cycles[i])));
    tb_check(not_ready == 0, $sformatf("i_mac_tready low in %0d cycles of the runs", not_ready));
    tb_check(gap_count == 0,
             $sformatf("o_mac_tvalid low inside a packet in %0d cycles, the first at cycle %0d: tvalid-gap",
                       gap_count, (gap_count > 0) ? gap_cycles[0] : -1));
    env.end_of_test();
  endtask
endclass

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------
task automatic run_macgap_test(string name, agt_env env, output bit found);
  agt_test test;
  found = 1'b1;
  case (name)
    "mac_gap":         begin agt_test_mac_gap t = new(env, 0); test = t; end
    "mac_gap_reduced": begin agt_test_mac_gap t = new(env, 1); test = t; end
    default: begin
      found = 1'b0;
      return;
    end
  endcase
  test.body();
endtask
