// ============================================================================
// test.sv : 1024-QAM over a full superframe at +20 ppm
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::full_superframe_drift(env, 20.0, 1'b1);
    endtask
  endclass
endpackage
