// =============================================================================
// agt_window.svh : random traffic under a cell window
// =============================================================================

// A packet is handed to its source only when the source is about to start it,
// and only while the cells of the packets handed out and not yet sent, its
// own included, fit the window of its class and the total window. The charge
// of a packet is released when it leaves the buffer, before its last MAC
// beat, so the window bounds the cells charged to every pool. A sent packet
// still counts for RELEASE_CYCLES after its last beat, to keep the bound
// whatever the delay of the release.
class agt_window;
  agt_env           env;

  // Knobs, zero for no limit
  int               class_cells [NUM_CLASS];
  int               total_cells;

  // Classes the traffic may draw from, changed by the test while it runs
  bit               active [NUM_CLASS];
  bit               had_traffic [NUM_CLASS];

  localparam int    RELEASE_CYCLES = 32;
  localparam int    STALL_CYCLES   = 400000;

  typedef struct {
    bit valid;
    int flow;
    int len;
    bit ecn;
  } agt_draw_t;

  agt_pkt           out [$];
  int               out_class [NUM_CLASS];
  int               out_total;
  int               peak_class [NUM_CLASS];
  int               peak_total;
  longint           window_waits;
  bit               done;

  function new(agt_env env);
    this.env = env;
    total_cells = 0;
    for (int c = 0; c < NUM_CLASS; c++) begin
      class_cells[c] = 0;
      active[c]      = 1;
      had_traffic[c] = 0;
      out_class[c]   = 0;
      peak_class[c]  = 0;
    end
    out_total    = 0;
    peak_total   = 0;
    window_waits = 0;
    done         = 0;
  endfunction

  // Total window that keeps every lossy class admitted with ALPHA_SHIFT 0.
  // A drop needs the reserve and the threshold both failed:
  //   reserve_occ[c] + n > MIN_CELLS[c] and shared_occ[c] + n > SHARED_CELLS - SHARED_USED.
  // The left sides add up to at most twice the cells charged before the
  // packet plus 2n, which the window keeps within 2W, so W at most
  // (MIN_CELLS[c] + SHARED_CELLS) / 2 admits every packet.
  function int threshold_window(agt_model_cfg cfg);
    int least = -1;
    for (int c = 0; c < NUM_CLASS; c++)
      if (!cfg.lossless[c] && cfg.cls_enable[c] && (least < 0 || cfg.min_cells[c] < least))
        least = cfg.min_cells[c];
    if (least < 0) least = 0;
    return (least + cfg.shared_cells) / 2;
  endfunction

  function bit finished(agt_pkt p);
    if (p.fate == FATE_PENDING) return 0;
    if (p.fate inside {FATE_SENT, FATE_ABORTED}) return env.sys.cycle - p.t_out_last > RELEASE_CYCLES;
    return 1;
  endfunction

  function void retire_sent();
    for (int i = out.size() - 1; i >= 0; i--)
      if (finished(out[i])) begin
        int n = cells_of(out[i].len);
        out_class[out[i].cls] -= n;
        out_total -= n;
        out.delete(i);
      end
  endfunction

  function bit fits(int cls, int n);
    if (class_cells[cls] > 0 && out_class[cls] + n > class_cells[cls]) return 0;
    if (total_cells > 0 && out_total + n > total_cells) return 0;
    return 1;
  endfunction

  // A flow of an active class, or -1 when no class is active
  function int draw_flow(int flows [$]);
    int usable [$];
    foreach (flows[i]) if (active[env.cfg.flow_cls[flows[i]]]) usable.push_back(flows[i]);
    if (usable.size() == 0) return -1;
    return usable[env.rng.range(0, usable.size() - 1)];
  endfunction

  function bit src_ready(int s);
    agt_src_driver d = env.src[s];
    return d.queue.size() == 0 && d.cur == null && d.gap <= 1;
  endfunction

  // Hands out npkts packets over the sources of src_mask
  task run(int npkts, int flows [$], int src_mask = 'hF, agt_len_profile_e profile = LEN_MIXED,
           int ecn_pct = 0);
    agt_draw_t next [NUM_SRC];
    int        left = npkts;
    longint    last_handout = env.sys.cycle;
    for (int s = 0; s < NUM_SRC; s++) next[s].valid = 0;
    done = 0;

    while (left > 0 || next[0].valid || next[1].valid || next[2].valid || next[3].valid) begin
      @(posedge env.sys.clk);
      retire_sent();

      for (int s = 0; s < NUM_SRC; s++) begin
        int cls;
        int n;
        if (!src_mask[s]) continue;

        // a draw of a class that was taken out of the traffic is drawn again
        if (next[s].valid && !active[env.cfg.flow_cls[next[s].flow]]) begin
          next[s].valid = 0;
          left++;
        end
        if (!next[s].valid && left > 0) begin
          int f = draw_flow(flows);
          if (f >= 0) begin
            next[s].valid = 1;
            next[s].flow  = f;
            next[s].len   = env.pick_len(profile);
            next[s].ecn   = env.rng.chance(ecn_pct);
            left--;
          end
        end
        if (!next[s].valid || !src_ready(s)) continue;

        cls = env.cfg.flow_cls[next[s].flow];
        n   = cells_of(next[s].len);
        if (!fits(cls, n)) begin
          window_waits++;
          continue;
        end
        begin
          agt_pkt p = env.send(s, next[s].flow, cls, next[s].len, next[s].ecn);
          out.push_back(p);
          out_class[cls] += n;
          out_total += n;
          if (out_class[cls] > peak_class[cls]) peak_class[cls] = out_class[cls];
          if (out_total > peak_total) peak_total = out_total;
          had_traffic[cls] = 1;
          next[s].valid = 0;
          last_handout = env.sys.cycle;
        end
      end

      if (env.sys.cycle - last_handout > STALL_CYCLES) begin
        tb_error($sformatf("window: no packet handed out for %0d cycles, %0d cells out", STALL_CYCLES, out_total));
        break;
      end
    end
    done = 1;
  endtask

  // Packets of class cls handed out and not yet accepted whole at their source
  function int in_sources(int cls);
    int n = 0;
    foreach (out[i]) if (out[i].cls == cls && out[i].t_last < 0) n++;
    return n;
  endfunction
endclass
