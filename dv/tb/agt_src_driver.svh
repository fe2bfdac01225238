// =============================================================================
// agt_src_driver.svh : AXI4-Stream source driver with XOFF
// =============================================================================

class agt_src_driver;
  virtual agt_src_if vif;
  virtual agt_sys_if sys;
  agt_scoreboard     sb;
  agt_rng            rng;
  int                id;

  agt_pkt            queue [$];

  // Knobs
  int                load_pct;
  int                beat_gap_pct;
  bit                lazy_xoff;
  bit                enabled;

  // State
  agt_pkt            cur;
  int                beat;
  bit                valid_r;
  int                gap;
  bit                xoff_r   [NUM_CLASS];
  longint            xoff_rise [NUM_CLASS];
  longint            accepted_beats;
  longint            first_accept;
  agt_pkt            force_pkt;
  longint            force_cycle;

  function new(int id, virtual agt_src_if vif, virtual agt_sys_if sys, agt_scoreboard sb,
               longint unsigned seed);
    this.id       = id;
    this.vif      = vif;
    this.sys      = sys;
    this.sb       = sb;
    rng           = new(seed);
    load_pct      = 100;
    beat_gap_pct  = 0;
    lazy_xoff     = 0;
    enabled       = 1;
    first_accept  = -1;
    abort_all();
  endfunction

  function void abort_all();
    cur     = null;
    beat    = 0;
    valid_r = 0;
    gap     = 0;
    queue.delete();
    for (int c = 0; c < NUM_CLASS; c++) begin
      xoff_r[c]    = 0;
      xoff_rise[c] = 0;
    end
  endfunction

  function bit idle();
    return cur == null && queue.size() == 0;
  endfunction

  // A packet of class c may start while XOFF is low, or in lazy mode within
  // 32 cycles of its rise, which is never later than 32 beats.
  function bit may_start(agt_pkt p);
    int c = p.cls;
    if (!xoff_r[c]) return 1;
    return lazy_xoff && (sys.cycle - xoff_rise[c] < 32);
  endfunction

  function agt_pkt pick();
    foreach (queue[i])
      if (may_start(queue[i])) begin
        agt_pkt p = queue[i];
        queue.delete(i);
        return p;
      end
    return null;
  endfunction

  function void drive_beat();
    logic [511:0] data = beat_data(cur.uid, beat);
    logic [63:0]  keep = cur.wire_keep(beat);
    for (int i = 0; i < BEAT_BYTES; i++)
      if (!keep[i]) data[i*8 +: 8] = 8'(rng.next());
    vif.tdata  <= data;
    vif.tkeep  <= keep;
    vif.tlast  <= (beat == cur.beats - 1);
    // The beat after a missing TLAST carries a descriptor, as the next
    // packet's first beat would
    if (beat == 0 || (cur.fault == ERR_OVERLENGTH && beat == beats_of(cur.len)))
      vif.tuser <= cur.tuser;
    else
      vif.tuser <= 32'(rng.next());
    vif.tvalid <= 1'b1;
    valid_r    = 1;
  endfunction

  function void drive_idle();
    vif.tvalid <= 1'b0;
    vif.tdata  <= {8{rng.next()}};
    vif.tkeep  <= 64'(rng.next());
    vif.tlast  <= 1'(rng.next());
    vif.tuser  <= 32'(rng.next());
    valid_r    = 0;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge sys.clk);

      // XOFF edges
      for (int c = 0; c < NUM_CLASS; c++) begin
        if (vif.xoff[c] && !xoff_r[c]) xoff_rise[c] = sys.cycle;
        xoff_r[c] = vif.xoff[c];
      end

      // Reset drops the packet on the wire and the queue. A forced packet
      // is shown in the first cycle after the release.
      if (!sys.rst_n) begin
        if (cur != null) cur.fate = FATE_RESET;
        cur  = null;
        beat = 0;
        gap  = 0;
        queue.delete();
        first_accept = -1;
        if (force_pkt != null && sys.cycle == force_cycle) begin
          cur       = force_pkt;
          force_pkt = null;
          drive_beat();
        end else
          drive_idle();
        continue;
      end

      // Handshake of the beat shown in the cycle just ended
      if (valid_r && vif.tready) begin
        accepted_beats++;
        if (first_accept < 0) first_accept = sys.cycle;
        if (beat == 0) begin
          cur.src_beat_first = accepted_beats;
          sb.on_first(cur, sys.cycle);
        end
        if (beat == cur.beats - 1) begin
          cur.src_beat_last = accepted_beats;
          sb.on_last(cur, sys.cycle);
          if (load_pct < 100) gap = rng.range(0, 2 * cur.beats * (100 - load_pct) / load_pct);
          cur = null;
        end
        beat++;
        valid_r = 0;
      end

      // Next beat, unless the current one is still waiting
      if (valid_r) continue;
      if (cur == null && enabled) begin
        if (gap > 0) gap--;
        else begin
          cur = pick();
          beat = 0;
        end
      end
      if (cur != null && !(beat > 0 && rng.chance(beat_gap_pct))) drive_beat();
      else drive_idle();
    end
  endtask
endclass
