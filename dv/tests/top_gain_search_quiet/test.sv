// ============================================================================
// test.sv : gain steps while searching on a lead-in without offset
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_gain_scenarios::level_change_search(env, -10.0, 2);
    endtask
  endclass
endpackage
