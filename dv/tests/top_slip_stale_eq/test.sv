// ============================================================================
// test.sv : slip found by the equalizer after its superframe
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::stale_slip(env, 0, 3, 1);
    endtask
  endclass
endpackage
