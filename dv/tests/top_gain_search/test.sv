// ============================================================================
// test.sv : level change and gain steps while searching
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_gain_scenarios::level_change_search(env, -10.0);
    endtask
  endclass
endpackage
