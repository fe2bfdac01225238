// =============================================================================
// agt_sched_adapter.svh : scheduling scenarios on the top-level environment
// =============================================================================

// Runs the scheduling scenario called name. Sets found low when the name is
// not a scheduling scenario.
task automatic run_sched_test(string name, agt_env env, output bit found);
  found = 1'b0;
endtask
