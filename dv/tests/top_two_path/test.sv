// ============================================================================
// test.sv : two paths 240 samples apart, the later 6 dB stronger
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  // The prefix of 256 samples less the back-off of 16 is the largest spread
  // that leaves every window free of the neighbouring symbols
  localparam int SPREAD = N_CP - 16;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);

      sc.n_data = 70;
      amr_tb_scenario_checks::two_path_stream(sc, SPREAD, 3, MOD_QAM64);
      sc.build();

      amr_tb_scenario_checks::start_unsmoothed(env, sc);
      env.play();
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
    endtask
  endclass
endpackage
