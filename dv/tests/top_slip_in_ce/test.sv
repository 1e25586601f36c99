// ============================================================================
// test.sv : one-sample slip inside the CE window
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                 [4];
      int                  offset;

      sc.n_data = 40;
      if (!sc.imp.randomize() with {
            snr_db == 40;
            n_echo <= 1;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      sf[0] = sc.add_sf(MOD_QAM256);
      sf[1] = sc.add_sf(MOD_QAM256, EXPECT_ANY);
      sf[2] = sc.add_sf(MOD_QAM256);
      sf[3] = sc.add_sf(MOD_QAM256);

      // The slip falls in the middle of the CE window of superframe 1, which
      // has no midamble, so the channel that its data symbols are equalized
      // with is taken half before and half after the slip
      offset = N_CP + 824 + int'(sc.rng.range(0, 400));
      sc.channel.slip_at = sf[1].sym[2].start + offset;
      sc.channel.slip_dir = sc.rng.range(0, 1) ? 1 : -1;
      sc.build();
      $display("test: slip of %0d at sample %0d of the CE slot", sc.channel.slip_dir, offset);

      env.start(sc);
      amr_tb_timing_log::keep_packets = 1;
      env.exact_drops = 0;
      env.holdover_max = 0;
      env.power_on_reset();
      env.configure();
      env.apb.write(SCN_REG_LIMITS, 32'h0000_1030);
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      // Whatever the design erases, what it delivers unerased must not
      // contradict the bits sent more often than its soft bits admit
      void'(amr_tb_scenario_checks::llr_calibration(env));
    endtask
  endclass
endpackage
