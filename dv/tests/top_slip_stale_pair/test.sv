// ============================================================================
// test.sv : slip in the last midamble, reported after its superframe
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::stale_slip(env, 1, 0, 1);
    endtask
  endclass
endpackage
