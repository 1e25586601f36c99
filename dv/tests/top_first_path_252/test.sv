// ============================================================================
// test.sv : first path 252 samples ahead with no back-off
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  // Windows that follow the strongest path after a missed first path take
  // 252 samples of the first path's next prefix, which the soft bits must
  // show.
  localparam int SPREAD = 252;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::first_path_ahead(env, SPREAD, 1);
    endtask
  endclass
endpackage
