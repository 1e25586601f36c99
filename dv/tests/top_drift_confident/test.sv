// ============================================================================
// test.sv : +20 ppm superframe with no confident wrong sign
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::full_superframe_drift(env, 20.0, 1'b1);
    endtask
  endclass
endpackage
