// ============================================================================
// test.sv : CE-window slip of seed 35, lock kept
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;

  // Seed 35 of the sweep puts the slip 1,088 samples into the CE window. The
  // header window lies wholly after the slip and shows it in its own
  // pilots, and the slipped superframe's data are erased. The lock must be
  // kept unless the model loses it by the EVM-loss rule.
  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::slip_in_ce_sweep(env);
    endtask
  endclass
endpackage
