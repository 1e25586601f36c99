// ============================================================================
// test.sv : one-sample slip in the last data slot before a midamble
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;


  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::slip_before_midamble(env, SLIP_LAST_DATA);
    endtask
  endclass
endpackage
