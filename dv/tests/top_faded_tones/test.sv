// ============================================================================
// test.sv : sign bits of deeply faded tones at low SNR
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int SUPERFRAMES = 3;
  localparam int N_DATA = 16;
  localparam int SNR_DB = 14;

  // Largest coarse pilot slope that the run admits, 40 units inside the
  // slip bound of 320, so that design and model cannot take a false slip
  // apart
  localparam real SLOPE_LIMIT = 280.0;

  class amr_test;
    // Two paths, the later at 0.90 to 0.95 of the first's amplitude and 30
    // to 60 samples behind it, at 14 dB SNR. Odd seeds send BPSK and even
    // seeds QPSK, and seeds 1 and 2 modulo 4 smooth the channel while 3
    // and 0 do not. The pilot-EVM erasure and the EVM loss of lock are off
    // in design and model, because the faded pilots lift the EVM near both
    // thresholds.
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);
      amr_tb_fade     fades = new(0);
      int             seed = $get_initial_random_seed();
      mod_e           mod = (seed % 2) ? MOD_BPSK : MOD_QPSK;
      bit             smooth = ((seed - 1) / 2) % 2 == 0;
      int             delays                                 [$];
      cplx_r          gains                                  [$];
      real            amplitude;
      real            angle;
      real            steepest = 0.0;

      sc.n_data = N_DATA;
      if (!sc.imp.randomize() with {
            n_echo == 0;
            irr_decidb >= 200;
            pn_linewidth_hz <= 100;
          })
        $fatal(1, "impairment constraints failed");

      // The SNR lies below the drawn range
      sc.imp.snr_db = SNR_DB;
      sc.imp.apply(sc.channel);
      delays = '{0, int'(sc.rng.range(30, 60))};
      amplitude = sc.rng.range(90, 95) / 100.0;
      angle = 2.0 * PI * sc.rng.range(0, 359) / 360.0;
      gains.push_back(c_make(1.0, 0.0));
      gains.push_back(c_scale(c_expj(angle), amplitude));
      sc.channel.set_taps(delays, gains);
      sc.rx_cfg.smooth_enable = smooth;
      sc.rx_cfg.choice_band = 0.02;
      sc.rx_cfg.evm_erase = 65535.0 / 65536.0;
      sc.rx_cfg.evm_loss_count = 0;
      repeat (SUPERFRAMES) void'(sc.add_sf(mod));
      sc.build();
      $display("test: %s at %0d dB, second path %.2f at %0d samples, smoothing %s", mod.name(),
               SNR_DB, amplitude, delays[1], smooth ? "on" : "off");

      // The faded pilots spread the coarse slope. A slope near the slip
      // bound would let design and model erase different symbols.
      foreach (sc.rx.result[f])
        foreach (sc.rx.result[f].sym[j])
          if (r_abs(sc.rx.result[f].sym[j].slope) > steepest)
            steepest = r_abs(sc.rx.result[f].sym[j].slope);
      $display("test: steepest coarse pilot slope in the model %.0f", steepest);
      if (steepest > SLOPE_LIMIT)
        $fatal(1, "a coarse pilot slope of %.0f in the model lies near the slip bound", steepest);

      // The faded tones must carry confident wrong signs under the former
      // metric, or the run tests nothing
      if (fades.former_metric(sc) == 0)
        $fatal(
            1,
            "the faded tones carry no wrong sign at |LLR| %0d or more under the former metric",
            amr_tb_fade::CONFIDENT_LLR
        );

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc, 0);
      if (!smooth) env.apb.write(SCN_REG_EQ_LOOP, amr_tb_scenario_checks::EQ_LOOP_UNSMOOTHED);
      env.play();
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", 0, 0);
      void'(amr_tb_scenario_checks::llr_calibration(env, .confident_check(1)));
      fades.check_design(env);
    endtask
  endclass
endpackage
