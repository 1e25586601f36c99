// ============================================================================
// test.sv : two paths 240 samples apart, the later 6 dB stronger
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::two_path(env, 70, 3, MOD_QAM64);
    endtask
  endclass
endpackage
