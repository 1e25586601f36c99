// ============================================================================
// test.sv : soft bits of tones in an exact channel null
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int SUPERFRAMES = 10;
  localparam int N_DATA = 6;

  // Two equal paths of opposite sign 64 samples apart null every tone that
  // is a multiple of 2,048 / 64. They tie for the strongest path, and the
  // model's coarse offset does not follow a sync peak that moves between
  // them, so the channel is that pair convolved with 1 + z^-64 / 2: paths
  // 1, -1/2 and -1/2 at 0, 64 and 128 samples, with the same exact nulls
  // and a strongest path 6 dB above the others.
  localparam int ECHO_DELAY = 64;
  localparam int NULL_PERIOD = N_FFT / ECHO_DELAY;

  class amr_test;
    // Smoothing is off, so every CE symbol draws the null tones' estimates
    // from its own noise. Odd seeds send 1024-QAM and even seeds 256-QAM.
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);
      amr_tb_fade nulls = new(NULL_PERIOD);
      int seed = $get_initial_random_seed();
      mod_e mod = (seed % 2) ? MOD_QAM1024 : MOD_QAM256;
      int delays[$] = '{0, ECHO_DELAY, 2 * ECHO_DELAY};
      cplx_r gains[$];

      sc.n_data = N_DATA;
      if (!sc.imp.randomize() with {
            snr_db inside {[26 : 30]};
            eps_milli == 0;
            n_echo == 0;
            irr_decidb >= 200;
            pn_linewidth_hz <= 100;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      gains.push_back(c_make(1.0, 0.0));
      gains.push_back(c_make(-0.5, 0.0));
      gains.push_back(c_make(-0.5, 0.0));
      sc.channel.set_taps(delays, gains);
      sc.rx_cfg.smooth_enable = 0;
      repeat (SUPERFRAMES) void'(sc.add_sf(mod));
      sc.build();
      $display("test: %s at %0d dB, nulls every %0d tones", mod.name(), sc.imp.snr_db, NULL_PERIOD);

      // The null tones must carry confident wrong signs under the former
      // metric, or the run tests nothing
      if (nulls.former_metric(sc) == 0)
        $fatal(
            1,
            "the null tones carry no wrong sign at |LLR| %0d or more under the former metric",
            amr_tb_fade::CONFIDENT_LLR
        );

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_unsmoothed(env, sc);
      env.play();
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
      void'(amr_tb_scenario_checks::llr_calibration(env, .confident_check(1)));
      nulls.check_design(env);
    endtask
  endclass
endpackage
