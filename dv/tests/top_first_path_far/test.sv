// ============================================================================
// test.sv : first path 248 samples ahead with no back-off
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  // The strongest path lies 248 samples after a first path 6 dB below it.
  // Its report comes about 70 cycles after the first path's sync end, a few
  // cycles before the pair's capture must start at the estimator. With no
  // back-off both paths stay inside the prefix.
  localparam int SPREAD = 248;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::first_path_ahead(env, SPREAD);
    endtask
  endclass
endpackage
