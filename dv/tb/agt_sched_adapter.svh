// =============================================================================
// agt_sched_adapter.svh : scheduling scenarios on the top-level environment
// =============================================================================

// -----------------------------------------------------------------------------
// Environment handle of the scheduling models
// -----------------------------------------------------------------------------
// Each packet goes to source flow % 4, so the packets of a flow are merged in
// the order they were sent.
class agt_tb_sched_env extends agt_sched_pkg::agt_sched_env;
  agt_env tb;
  agt_pkt packet_q[$];

  // Pool settings. A lossless class holds a 4,096-cell preload in its
  // reserve and its half of the shared pool without raising XOFF.
  localparam int LOSSLESS_MIN_CELLS  = 2048;
  localparam int LOSSLESS_HDRM_CELLS = 4 * 77;
  localparam int LOSSLESS_XON_OFFSET = 8;
  localparam int LOSSY_MIN_CELLS     = 128;
  localparam int LOSSY_ALPHA_SHIFT   = 1;
  localparam int MIN_BURST_BYTES     = 16384;

  function new(agt_env tb);
    this.tb = tb;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  virtual task set_class(int cls, bit enable, int prio, bit lossless, int rank,
                         longint const_value, int min_rate, int max_rate, int max_burst,
                         output bit pslverr);
    int unsigned base;
    int          min_cells, hdrm_cells, xon_offset, alpha_shift;
    logic [31:0] rdata;
    bit          refused;

    base        = CLASS_BASE + BLOCK_STRIDE * cls;
    min_cells   = !enable ? 0 : lossless ? LOSSLESS_MIN_CELLS : LOSSY_MIN_CELLS;
    hdrm_cells  = (enable && lossless) ? LOSSLESS_HDRM_CELLS : 0;
    xon_offset  = (enable && lossless) ? LOSSLESS_XON_OFFSET : 0;
    alpha_shift = (enable && !lossless) ? LOSSY_ALPHA_SHIFT : 0;

    tb.regs.write(base + CLS_MIN_CELLS,   min_cells);
    tb.regs.write(base + CLS_HDRM_CELLS,  hdrm_cells);
    tb.regs.write(base + CLS_ECN_CELLS,   ECN_RESET);
    tb.regs.write(base + CLS_XON_OFFSET,  xon_offset);
    tb.regs.const_value_write(cls, const_value[31:0]);
    tb.regs.write(base + CLS_MIN_RATE,    min_rate);
    tb.regs.write(base + CLS_MIN_BURST,   (min_rate != 0) ? MIN_BURST_BYTES : 0);
    tb.regs.write(base + CLS_MAX_RATE,    max_rate);
    tb.regs.write(base + CLS_MAX_BURST,   max_burst);
    tb.cfg.min_cells[cls]  = min_cells;
    tb.cfg.hdrm_cells[cls] = hdrm_cells;
    tb.cfg.ecn_cells[cls]  = ECN_RESET;
    tb.cfg.xon_offset[cls] = xon_offset;

    refused = tb.cfg.class_cfg_refused(cls, enable, prio, rank);
    tb.apb.access(1, base + CLS_CFG, {20'h0, 4'(alpha_shift), 3'(rank), lossless, 3'(prio), enable},
                  4'hF, rdata, pslverr);
    tb_check(pslverr == refused, $sformatf("CLASS_CFG of class %0d: PSLVERR %0b, register model %0b",
                                           cls, pslverr, refused));
    if (!pslverr) begin
      tb.cfg.cls_enable[cls] = enable;
      tb.cfg.prio[cls]       = prio;
      tb.cfg.lossless[cls]   = lossless;
      tb.cfg.rank[cls]       = rank;
      tb.cfg.alpha[cls]      = alpha_shift;
    end
    tb.cfg.shared_cells = tb.cfg.shared_formula();
    tb.regs.write(REG_SHARED_CELLS, tb.cfg.shared_cells);
  endtask

  virtual task set_tier(int cls, int tier, int inv_weight);
    tb.regs.agt_tier(.inst(1), .cls(cls), .tier(tier), .inv_weight(inv_weight));
  endtask

  virtual task set_flow(int flow, int cls, int tier, int pace_interval);
    tb.regs.write(FLOW_BASE + 8 * flow + 4, pace_interval);
    tb.regs.write(FLOW_BASE + 8 * flow, {22'h0, 1'b0, 5'(tier), 3'(cls), 1'b1});
    tb.cfg.flow_valid[flow] = 1;
    tb.cfg.flow_cls[flow]   = cls;
    tb.cfg.flow_tier[flow]  = tier;
  endtask

  // Raw writes keep the register mirror up to date, so that the scoreboard
  // checks later descriptors against the classes in force.
  virtual task apb_write(int address, int data, output bit pslverr);
    logic [31:0] rdata;
    int          cls;
    tb.apb.access(1, address, data, 4'hF, rdata, pslverr);
    if (pslverr || address < CLASS_BASE || address >= CLASS_BASE + BLOCK_STRIDE * NUM_CLASS)
      return;
    cls = (address - CLASS_BASE) / BLOCK_STRIDE;
    if ((address - CLASS_BASE) % BLOCK_STRIDE == CLS_CONST_VALUE) tb.cfg.const_value[cls] = data;
    if ((address - CLASS_BASE) % BLOCK_STRIDE != CLS_CFG) return;
    tb.cfg.cls_enable[cls] = data[0];
    tb.cfg.prio[cls]       = data[3:1];
    tb.cfg.lossless[cls]   = data[4];
    tb.cfg.rank[cls]       = data[7:5];
    tb.cfg.alpha[cls]      = data[11:8];
  endtask

  virtual task apb_read(int address, output int data, output bit pslverr);
    logic [31:0] rdata;
    tb.apb.access(0, address, 0, 4'h0, rdata, pslverr);
    data = rdata;
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  virtual task send(int flow, int cls, int length, output int id);
    agt_pkt packet;
    packet = tb.send(flow % NUM_SRC, flow, cls, length, 0);
    packet_q.push_back(packet);
    id = packet.uid;
  endtask

  virtual task set_pause(bit [7:0] mask);
    tb.mac.set_pause(mask);
  endtask

  virtual task set_mac_full_rate(bit full);
    tb.mac.line_rate = !full;
  endtask

  virtual task wait_cycles(int cycles);
    tb.wait_cycles(cycles);
  endtask

  virtual function longint now();
    return tb.sys.cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // Record
  // ---------------------------------------------------------------------------
  virtual function void record(ref agt_sched_pkg::agt_sched_packet_t packets[$]);
    agt_sched_pkg::agt_sched_packet_t entry;
    packets.delete();
    foreach (packet_q[i]) begin
      agt_pkt packet = packet_q[i];
      bit     sent   = packet.fate == FATE_SENT;
      entry.id         = packet.uid;
      entry.flow       = packet.flow;
      entry.cls        = packet.cls;
      entry.length     = packet.len;
      entry.arrival    = packet.t_last;
      entry.first_beat = sent ? packet.t_out_first : -1;
      entry.last_beat  = sent ? packet.t_out_last : -1;
      packets.push_back(entry);
    end
  endfunction

  virtual function void clear_record();
    packet_q.delete();
  endfunction

  // Record in order of the first beat, for +sched_dump
  function void dump();
    agt_sched_pkg::agt_sched_packet_t packets[$];
    record(packets);
    packets.sort() with (item.first_beat);
    foreach (packets[i])
      $display("[sched] record %5d: id %0d flow %0d class %0d length %0d arrival %0d first %0d last %0d", i,
               packets[i].id, packets[i].flow, packets[i].cls, packets[i].length, packets[i].arrival,
               packets[i].first_beat, packets[i].last_beat);
  endfunction
endclass

`include "agt_sched_cases.svh"
`include "agt_sched_bursty.svh"
`include "agt_tests_flush_chain.svh"

// -----------------------------------------------------------------------------
// Scenario selection
// -----------------------------------------------------------------------------
// Every scenario starts from reset, and the packet path checks of the
// environment run once it has drained.
task automatic run_sched_test(string name, agt_env env, output bit found);
  string                             shapes[6] = '{"uniform", "triangle", "increasing",
                                                   "decreasing", "unimodal", "bimodal"};
  string                             suffixes[4] = '{"", "_onoff", "_64", "_onoff_64"};
  string                             bursty[2]   = '{"_bursty", "_bursty_64"};
  agt_tb_sched_env                   handle;
  agt_sched_pkg::agt_sched_scenario  scenario;

  handle = new(env);
  found  = 1'b1;
  case (name)
    "sched_rate_64_one": begin agt_sched_pkg::agt_sched_rate_test t = new(name, handle, 64, 1, env.seed); scenario = t; end
    "sched_rate_64_two": begin agt_sched_pkg::agt_sched_rate_test t = new(name, handle, 64, 2, env.seed); scenario = t; end
    "sched_rate_65_one": begin agt_sched_pkg::agt_sched_rate_test t = new(name, handle, 65, 1, env.seed); scenario = t; end
    "sched_rate_65_two": begin agt_sched_pkg::agt_sched_rate_test t = new(name, handle, 65, 2, env.seed); scenario = t; end
    "sched_late_flow":   begin agt_sched_pkg::agt_sched_late_flow_test t = new(name, handle, env.seed); scenario = t; end
    "sched_wrap":        begin agt_sched_pkg::agt_sched_wrap_test      t = new(name, handle, env.seed); scenario = t; end
    "sched_pause":       begin agt_sched_pkg::agt_sched_pause_test     t = new(name, handle, env.seed); scenario = t; end
    "sched_pacing":      begin agt_sched_pkg::agt_sched_pacing_test    t = new(name, handle, env.seed); scenario = t; end
    "sched_pacing_mixed": begin agt_sched_pkg::agt_sched_pacing_mixed_test t = new(name, handle, 0, env.seed); scenario = t; end
    "sched_pacing_overload": begin agt_sched_pkg::agt_sched_pacing_mixed_test t = new(name, handle, 1, env.seed); scenario = t; end
    "sched_horizon":     begin agt_sched_pkg::agt_sched_horizon_test   t = new(name, handle, env.seed); scenario = t; end
    "sched_refusal":     begin agt_sched_pkg::agt_sched_refusal_test   t = new(name, handle, env.seed); scenario = t; end
    "sched_tie_start":   begin agt_sched_pkg::agt_sched_tie_test t = new(name, handle, agt_sched_pkg::RANK_START_TAG, env.seed); scenario = t; end
    "sched_tie_finish":  begin agt_sched_pkg::agt_sched_tie_test t = new(name, handle, agt_sched_pkg::RANK_FINISH_TAG, env.seed); scenario = t; end
    "sched_tie_constant": begin agt_sched_pkg::agt_sched_tie_test t = new(name, handle, agt_sched_pkg::RANK_CONSTANT, env.seed); scenario = t; end
    "case_1":            begin agt_case_flush_budget   t = new(name, handle, env.seed); scenario = t; end
    "case_2":            begin agt_case_flush_reassign t = new(name, handle, env.seed); scenario = t; end
    "case_3":            begin agt_case_virtual_time   t = new(name, handle, env.seed); scenario = t; end
    "case_4":            begin agt_case_min_rate       t = new(name, handle, env.seed); scenario = t; end
    "sched_flush_chain": begin agt_case_flush_chain    t = new(name, handle, env.seed); scenario = t; end
    default: begin
      found = 1'b0;
      foreach (shapes[s]) begin
        foreach (suffixes[x]) begin
          if (name == {"sched_fairness_", shapes[s], suffixes[x]}) begin
            agt_sched_pkg::agt_sched_fairness_test t;
            t = new(name, handle, agt_sched_pkg::agt_sched_dist_e'(s), x % 2 == 1, env.seed);
            if (x >= 2) t.length = 64;
            scenario = t;
            found    = 1'b1;
          end
        end
        foreach (bursty[x]) begin
          if (name == {"sched_fairness_", shapes[s], bursty[x]}) begin
            agt_sched_bursty_test t;
            t = new(name, handle, agt_sched_pkg::agt_sched_dist_e'(s), 0, (x == 0) ? 1024 : 64, env.seed);
            scenario = t;
            found    = 1'b1;
          end
        end
      end
      if (name == "sched_fairness_narrow_bursty") begin
        agt_sched_bursty_test t;
        t = new(name, handle, agt_sched_pkg::DIST_UNIFORM, 1, 1024, env.seed);
        scenario = t;
        found    = 1'b1;
      end
    end
  endcase
  if (!found) return;

  env.power_on();
  scenario.run();
  scenario.summary();
  if ($test$plusargs("sched_dump")) handle.dump();
  tb_check(scenario.passed(), $sformatf("scheduling scenario %s: %0d of %0d checks failed: %s", name,
                                        scenario.failures, scenario.checks, scenario.failed_text()));
  env.end_of_test();
endtask
