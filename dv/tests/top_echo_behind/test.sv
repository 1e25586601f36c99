// ============================================================================
// test.sv : strong echo behind the strongest path at 30 dB SNR
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int SUPERFRAMES = 16;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);
      int             delays[$];
      cplx_r          gains [$];
      int             delay;
      real            down_db;

      // One echo 1 to 3 dB down, 20 to 200 samples behind, and the image
      // rejection over its whole range, because the image's pair correlation
      // can add to the echo's
      sc.n_data = 8;
      sc.imp.c_mild.constraint_mode(0);
      if (!sc.imp.randomize() with {
            snr_db == 30;
            n_echo == 0;
            pn_linewidth_hz <= 100;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      delay   = sc.rng.range(20, 200);
      down_db = 1.0 + 2.0 * sc.rng.uniform();
      delays  = '{0, delay};
      gains.push_back(c_make(1.0, 0.0));
      gains.push_back(c_scale(c_expj(2.0 * PI * sc.rng.uniform()), $pow(10.0, -down_db / 20.0)));
      sc.channel.set_taps(delays, gains);
      $display("test: echo %0d samples behind the strongest path, %.2f dB down", delay, down_db);

      // Smoothing is off, as the specification requires for an echo this
      // far behind the path that the windows follow
      repeat (SUPERFRAMES) void'(sc.add_sf(MOD_QAM16));
      sc.rx_cfg.smooth_enable = 0;
      sc.build();

      amr_tb_scenario_checks::start_unsmoothed(env, sc);
      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      // Every sync is taken on the strongest path, so the windows keep the
      // model's schedule and the grid never moves. At the low end of the
      // image rejection the corrector can clip and flag a window, which the
      // scoreboard matches against the model's erasures.
      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_SYNC_FOUND, "SYNC_FOUND", SUPERFRAMES,
                                           SUPERFRAMES);
      void'(amr_tb_scenario_checks::placement(env));
      void'(amr_tb_scenario_checks::timing(env, 1));
      amr_tb_scenario_checks::framed_count(env);
      void'(amr_tb_scenario_checks::llr_calibration(env));
    endtask
  endclass
endpackage
