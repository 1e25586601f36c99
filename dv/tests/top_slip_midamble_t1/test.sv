// ============================================================================
// test.sv : one-sample slip inside a midamble's T1 window
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::slip_before_midamble(env, SLIP_PAIR_T1);
    endtask
  endclass
endpackage
