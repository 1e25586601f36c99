// ============================================================================
// test.sv : equalized 1024-QAM EVM at 32 dB SNR against the model
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    // Offsets at which the sync-slot DC mean leaks most of the sync itself
    static real dc_worst_eps[4] = '{0.57, 1.71, 2.86, 4.0};

    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                 [6];
      real                 part_eps           [6];
      real                 eps_sf             [$];

      // Image, whole plus fractional offset, echoes within the prefix, phase
      // noise and DC, all at once
      sc.n_data = 32;
      if (!sc.imp.randomize() with {
            irr_decidb inside {[60 : 150]};
            eps_milli inside {[-4450 : -1050], [1050 : 4450]};
            eps_milli % 1000 inside {[-450 : -50], [50 : 450]};
            n_echo inside {[2 : 3]};
            foreach (echo_milli_re[i]) echo_milli_re[i] inside {[-200 : 200]};
            foreach (echo_milli_im[i]) echo_milli_im[i] inside {[-200 : 200]};
            dc_re inside {[-40 : -15], [15 : 40]};
            dc_im inside {[-40 : -15], [15 : 40]};
            snr_db == 32;
            pn_linewidth_hz inside {[50 : 500]};
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);

      // Superframes 0 and 1 at the drawn offset, 2 to 5 at the DC estimate's
      // worst offsets with a drawn sign
      foreach (sf[i]) sf[i] = sc.add_sf(MOD_QAM1024);
      foreach (part_eps[i])
      part_eps[i] = (i < 2) ? sc.channel.eps :
          (sc.rng.range(0, 1) ? -1.0 : 1.0) * dc_worst_eps[i-2];
      foreach (part_eps[i]) eps_sf.push_back(part_eps[i]);
      amr_tb_dc::offsets_by_superframe(sc, eps_sf);

      // EVM within 0.5 dB of the model for each case
      env.start(sc);
      env.evm.add_group("drawn offset", 0, 1, 0.5);
      env.evm.add_group("DC worst offsets", 2, 5, 0.5);
      foreach (part_eps[i])
      if (i >= 2) env.evm.add_group($sformatf("offset %.2f", part_eps[i]), i, i);
      amr_tb_timing_log::keep_packets = 1;
      env.power_on_reset();
      env.configure();
      env.play();
      env.drain();

      void'(amr_tb_scenario_checks::llr_calibration(env));
    endtask
  endclass
endpackage
