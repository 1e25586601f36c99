// ============================================================================
// test.sv : coarse offset taken a whole branch off
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::branch_off(env);
    endtask
  endclass
endpackage
