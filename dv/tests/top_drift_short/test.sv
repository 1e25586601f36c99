// ============================================================================
// test.sv : back-to-back superframes of N_data 1 at 20 ppm
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;


  localparam int SUPERFRAMES = 48;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::back_to_back_drift(env, 20.0, 1, SUPERFRAMES, MOD_QAM256);
      amr_tb_scenario_checks::lock_held(env, SUPERFRAMES);
    endtask
  endclass
endpackage
