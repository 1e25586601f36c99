// ============================================================================
// test.sv : CE-window slip after which the EVM-loss rule drops lock
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;

  // Seed 35 of the sweep puts the slip 1,088 samples into the CE window. Both
  // sides fail the header, and the design then returns to search by the
  // EVM-loss rule over the dropped superframe's data symbols, which the
  // model does not follow.
  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::slip_in_ce_sweep(env);
    endtask
  endclass
endpackage
