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
      amr_tb_scenario sc = new(env.seed);

      sc.n_data = 20;
      amr_tb_scenario_checks::two_path_stream(sc, SPREAD, 3, MOD_QPSK);
      sc.rx_cfg.backoff = 0;

      // Smoothing stays off here, so that one top-level run keeps
      // SMOOTH_ENABLE clear
      sc.rx_cfg.smooth_enable = 0;
      sc.build();

      amr_tb_scenario_checks::start_unsmoothed(env, sc);
      env.play();
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
    endtask
  endclass
endpackage
