// ============================================================================
// test.sv : hard decisions of 64-QAM over two paths 240 apart
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int SPREAD = N_CP - 16;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);

      // The channel of the two-path test, windows timed on the first path
      // and smoothing off. At 35 dB SNR every tone keeps at least 28 dB, so
      // every hard decision of 64-QAM must match the bit sent, as in the
      // smoke test.
      sc.n_data = 20;
      amr_tb_scenario_checks::two_path_stream(sc, SPREAD, 2, MOD_QAM64);
      sc.build();

      amr_tb_scenario_checks::start_unsmoothed(env, sc);
      env.sb.hard_check = 1;
      amr_tb_timing_log::keep_packets = 1;
      env.play();
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
      void'(amr_tb_scenario_checks::llr_calibration(env));
    endtask
  endclass
endpackage
