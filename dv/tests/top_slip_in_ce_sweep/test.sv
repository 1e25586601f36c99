// ============================================================================
// test.sv : one-sample slip swept across the CE window
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::slip_in_ce_sweep(env, .confident_check(1));
    endtask
  endclass
endpackage
