// =============================================================================
// agt_mac_model.svh : 100 GbE MAC sink with protocol checks
// =============================================================================

class agt_mac_model;
  virtual agt_mac_if vif;
  virtual agt_sys_if sys;
  agt_scoreboard     sb;
  agt_rng            rng;

  // Knobs
  int                backpressure_pct;
  int                stall_per_million;
  bit                line_rate;
  int                stall;

  // Stall of this many cycles from the next last beat, which then clears,
  // and the cycle of that last beat
  int                stall_at_last;
  longint            stall_began;

  // Credit in quarter bytes: 100 GbE at 400 MHz is 125 per cycle
  localparam int     CREDIT_PER_CYCLE = 125;
  localparam int     CREDIT_CAP       = 4 * 128;
  int                credit;
  bit                ready_r;

  // Frame being received
  logic [511:0]      data_q [$];
  logic [63:0]       keep_q [$];
  logic [4:0]        tuser_first;
  longint            t_first;

  // Previous cycle, for the stability check
  bit                prev_hold;
  logic              prev_last;
  logic [511:0]      prev_data;
  logic [63:0]       prev_keep;
  logic [4:0]        prev_user;

  // Pause budget
  logic [7:0]        pause_r;
  int                paused_beats   [NUM_CLASS];
  int                paused_max_pkt [NUM_CLASS];
  int                paused_next_pkt[NUM_CLASS];
  int                paused_worst   [NUM_CLASS];
  bit                inflight_exempt;
  int                pause_violations;

  // Throughput window
  longint            busy_cycles;
  longint            class_wire_bytes [NUM_CLASS];
  longint            frames;
  longint            aborts;

  function new(virtual agt_mac_if vif, virtual agt_sys_if sys, agt_scoreboard sb,
               longint unsigned seed);
    this.vif         = vif;
    this.sys         = sys;
    this.sb          = sb;
    rng              = new(seed);
    backpressure_pct = 0;
    stall_per_million = 0;
    stall            = 0;
    stall_at_last    = 0;
    stall_began      = -1;
    line_rate        = 1;
    credit           = 0;
    ready_r          = 0;
    pause_r          = '0;
    prev_hold        = 0;
    foreach (paused_worst[c]) paused_worst[c] = 0;
  endfunction

  function void set_pause(logic [7:0] mask);
    for (int c = 0; c < NUM_CLASS; c++)
      if (mask[c] && !pause_r[c]) begin
        paused_beats[c]   = 0;
        paused_max_pkt[c] = 0;
        paused_next_pkt[c] = 0;
      end
    // The frame on the wire when the pause rises is exempt
    if (data_q.size() > 0 && (mask & ~pause_r & (8'd1 << tuser_first[2:0])) != 0)
      inflight_exempt = 1;
    pause_r   = mask;
    vif.pause <= mask;
  endfunction

  // Beats of chosen work that a paused class may still start, beyond the
  // packet in flight and two more packets
  static function int pause_lead_beats();
    return agt_pkg::BUDGET_LEAD;
  endfunction

  function void frame_done(longint t1);
    int  n    = data_q.size();
    int  cls  = tuser_first[2:0];
    bit  good = 1;
    for (int b = 0; b < n - 1; b++)
      if (keep_q[b] !== '1) good = 0;
    if (keep_q[n-1] == 0 || (keep_q[n-1] & (keep_q[n-1] + 64'd1)) != 0) good = 0;
    tb_check(good, $sformatf("MAC: TKEEP breaks the length rule in a %0d-beat frame at cycle %0d", n, t1));
    if (tuser_first[4]) aborts++;
    frames++;
    class_wire_bytes[cls] += (n - 1) * BEAT_BYTES + $countones(keep_q[n-1]) + 20;

    // Pause bound: beats after the pause, less the two largest packets
    if (pause_r[cls] && !inflight_exempt) begin
      int over;
      paused_beats[cls] += n;
      if (n > paused_max_pkt[cls]) begin
        paused_next_pkt[cls] = paused_max_pkt[cls];
        paused_max_pkt[cls]  = n;
      end else if (n > paused_next_pkt[cls]) paused_next_pkt[cls] = n;
      over = paused_beats[cls] - paused_max_pkt[cls] - paused_next_pkt[cls];
      if (over > paused_worst[cls]) paused_worst[cls] = over;
      if (over > pause_lead_beats()) begin
        pause_violations++;
        tb_error($sformatf("MAC: class %0d sent %0d beats after its pause, largest packets %0d and %0d, lead %0d",
                           cls, paused_beats[cls], paused_max_pkt[cls], paused_next_pkt[cls],
                           pause_lead_beats()));
      end
    end
    inflight_exempt = 0;

    sb.on_egress(data_q, keep_q, tuser_first, t_first, t1);
    data_q.delete();
    keep_q.delete();
  endfunction

  task run();
    vif.tready <= 1'b0;
    vif.pause  <= pause_r;
    forever begin
      @(posedge sys.clk);

      if (!sys.rst_n) begin
        data_q.delete();
        keep_q.delete();
        prev_hold = 0;
        credit    = 0;
        ready_r   = 0;
        vif.tready <= 1'b0;
        continue;
      end

      // Payload held under backpressure
      if (prev_hold) begin
        tb_check(vif.tvalid === 1'b1, $sformatf("MAC: TVALID dropped before the handshake at cycle %0d", sys.cycle));
        tb_check(vif.tdata === prev_data && vif.tkeep === prev_keep && vif.tlast === prev_last &&
                 vif.tuser === prev_user,
                 $sformatf("MAC: payload changed under backpressure at cycle %0d", sys.cycle));
      end
      prev_hold = vif.tvalid && !ready_r;
      prev_data = vif.tdata;
      prev_keep = vif.tkeep;
      prev_last = vif.tlast;
      prev_user = vif.tuser;

      if (vif.tvalid) busy_cycles++;

      // Beat
      if (vif.tvalid === 1'b1 && ready_r) begin
        if (data_q.size() == 0) begin
          tuser_first = vif.tuser;
          t_first     = sys.cycle;
        end else
          tb_check(vif.tuser[3:0] === tuser_first[3:0],
                   $sformatf("MAC: TUSER changed inside a frame at cycle %0d", sys.cycle));

        // The abort bit ends the frame on the beat that carries it
        tb_check(vif.tlast === 1'b1 || vif.tuser[4] === 1'b0,
                 $sformatf("MAC: abort bit on a beat without TLAST at cycle %0d", sys.cycle));
        if (vif.tlast) tuser_first[4] = vif.tuser[4];
        data_q.push_back(vif.tdata);
        keep_q.push_back(vif.tkeep);
        credit -= 4 * $countones(vif.tkeep);
        if (vif.tlast) begin
          credit -= 4 * 20;
          frame_done(sys.cycle);
          if (stall_at_last > 0) begin
            stall         = stall_at_last;
            stall_at_last = 0;
            stall_began   = sys.cycle;
          end
        end
      end else if (vif.tvalid !== 1'b1 && vif.tvalid !== 1'b0)
        tb_error($sformatf("MAC: TVALID unknown at cycle %0d", sys.cycle));

      // Credit for the next cycle
      credit += CREDIT_PER_CYCLE;
      if (credit > CREDIT_CAP) credit = CREDIT_CAP;
      if (stall > 0) stall--;
      else if (stall_per_million > 0 && rng.range(0, 999999) < stall_per_million) stall = rng.range(100, 2000);
      ready_r = (!line_rate || credit > 0) && !rng.chance(backpressure_pct) && stall == 0;
      vif.tready <= ready_r;
    end
  endtask
endclass
