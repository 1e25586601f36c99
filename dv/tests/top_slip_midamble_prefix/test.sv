// ============================================================================
// test.sv : one-sample slip in a midamble's prefix
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;


  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::slip_before_midamble(env, SLIP_PAIR_PREFIX);
    endtask
  endclass
endpackage
