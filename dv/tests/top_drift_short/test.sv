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
      amr_tb_timing_check tc;

      amr_tb_scenario_checks::back_to_back_drift(env, 20.0, 1, SUPERFRAMES, MOD_QAM256);

      // The lock is held throughout, with one sync found a superframe
      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_SYNC_FOUND, "SYNC_FOUND", SUPERFRAMES,
                                           SUPERFRAMES);
      tc = amr_tb_scenario_checks::timing(env);
    endtask
  endclass
endpackage
