// =============================================================================
// agt_tb_pkg.sv : top-level testbench classes
// =============================================================================
package agt_tb_pkg;
  import agt_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Check accounting
  // ---------------------------------------------------------------------------
  int     tb_errors = 0;
  int     tb_checks = 0;
  string  tb_test   = "";

  // A run stops after ERROR_LIMIT errors
  localparam int ERROR_LIMIT = 100;

  function automatic void tb_error(string msg);
    tb_errors++;
    $display("ERROR [%s] %s", tb_test, msg);
    if (tb_errors >= ERROR_LIMIT) begin
      $display("FAIL %s: stopped after %0d errors", tb_test, tb_errors);
      $fatal(1, "error limit");
    end
  endfunction

  function automatic void tb_abort(string msg);
    tb_error(msg);
    $display("FAIL %s: %s", tb_test, msg);
    $fatal(1, "test cannot go on");
  endfunction

  function automatic void tb_check(bit ok, string msg);
    tb_checks++;
    if (!ok) tb_error(msg);
  endfunction

  function automatic void tb_info(string msg);
    $display("INFO  [%s] %s", tb_test, msg);
  endfunction

  typedef enum int {
    LEN_64,
    LEN_65,
    LEN_129,
    LEN_256,
    LEN_1518,
    LEN_9216,
    LEN_MIXED,
    LEN_SMALL,
    LEN_ANY
  } agt_len_profile_e;

  typedef struct {
    longint pkts_in;
    longint bytes_in;
    longint pkts_out;
    longint bytes_out;
    longint drops;
    longint ce_marks;
    longint xoff_events;
  } agt_class_stats_t;

  typedef struct {
    longint pkts_in;
    longint bytes_in;
    longint drops;
    longint err_drops;
  } agt_source_stats_t;

  `include "agt_scoreboard.svh"
  `include "agt_src_driver.svh"
  `include "agt_mac_model.svh"
  `include "agt_apb_agent.svh"
  `include "agt_env.svh"
  `include "agt_window.svh"
  `include "agt_sched_adapter.svh"
  `include "agt_tests.svh"
  `include "agt_tests_ras.svh"
  `include "agt_tests_cover.svh"
  `include "agt_tests_pools.svh"
  `include "agt_tests_xon.svh"
  `include "agt_tests_regs.svh"
  `include "agt_tests_hold.svh"
  `include "agt_tests_classchg.svh"
  `include "agt_tests_sched2.svh"
  `include "agt_tests_sched3.svh"
  `include "agt_tests_prog.svh"
  `include "agt_tests_backlog.svh"
  `include "agt_tests_holdrel.svh"
  `include "agt_tests_spread.svh"
  `include "agt_tests_macgap.svh"

endpackage
