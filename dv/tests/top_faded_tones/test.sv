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
  localparam int DRAWS = 16;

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
      amr_tb_scenario sc;
      amr_tb_fade     fades = new(0);
      int             seed = $get_initial_random_seed();
      mod_e           mod = (seed % 2) ? MOD_BPSK : MOD_QPSK;
      bit             smooth = ((seed - 1) / 2) % 2 == 0;
      int             draw;

      // A draw that the scenario rules out is replaced by the next, so that
      // a simulator whose constraint solver draws otherwise still reaches
      // the checks
      for (draw = 0; draw < DRAWS; draw++) begin
        sc = draw_scenario(env.seed + draw, mod, smooth);
        if (fits(sc, fades)) break;
      end
      if (draw == DRAWS) $fatal(1, "none of %0d draws fits the scenario", DRAWS);

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc, 0);
      if (!smooth) env.apb.write(SCN_REG_EQ_LOOP, amr_tb_scenario_checks::EQ_LOOP_UNSMOOTHED);
      env.play();
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", 0, 0);
      void'(amr_tb_scenario_checks::llr_calibration(env, .confident_check(1)));
      fades.check_design(env);
    endtask

    static function amr_tb_scenario draw_scenario(longint unsigned seed, mod_e mod, bit smooth);
      amr_tb_scenario sc = new(seed);
      int             delays[$];
      cplx_r          gains [$];
      real            amplitude;
      real            angle;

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
      return sc;
    endfunction

    // The faded pilots spread the coarse slope, and a slope near the slip
    // bound would let design and model erase different symbols. The faded
    // tones must also carry confident wrong signs under the former metric,
    // or the run tests nothing.
    static function bit fits(amr_tb_scenario sc, amr_tb_fade fades);
      real steepest = 0.0;
      foreach (sc.rx.result[f])
        foreach (sc.rx.result[f].sym[j])
          if (r_abs(sc.rx.result[f].sym[j].slope) > steepest)
            steepest = r_abs(sc.rx.result[f].sym[j].slope);
      $display("test: steepest coarse pilot slope in the model %.0f", steepest);
      if (steepest > SLOPE_LIMIT) begin
        $display("test: a coarse pilot slope of %.0f in the model exceeds %.0f, drawing again",
                 steepest, SLOPE_LIMIT);
        return 0;
      end
      if (fades.former_metric(sc) == 0) begin
        $display("test: the faded tones carry no wrong sign at |LLR| %0d or more under the former metric, drawing again",
                 amr_tb_fade::CONFIDENT_LLR);
        return 0;
      end
      return 1;
    endfunction
  endclass
endpackage
