// ============================================================================
// test.sv : one-sample slip inside the CE window
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::slip_in_ce(env, 1'b0, 1'b1);
    endtask
  endclass
endpackage
