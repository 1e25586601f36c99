// ============================================================================
// test.sv : far end one prefix later from one sync on
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::sync_step(env, 256);
    endtask
  endclass
endpackage
