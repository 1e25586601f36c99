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
      longint unsigned     base_seed;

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
      sc.stream.add_gap(sc.tail);
      sc.stream.render();

      // Superframes 2 to 5 pass the channel again, each at its own offset and
      // noise stream. The offset steps at each superframe start, where the
      // receiver takes a new estimate anyway.
      base_seed = sc.channel.seed;
      for (int i = 2; i < 6; i++) begin
        longint first = sf[i].start;
        longint last = (i < 5) ? sf[i+1].start : sc.stream.length;
        cplx_r  tx  [];
        int     adc_i[], adc_q[];
        bit     ovr  [];
        tx = new[last - first];
        foreach (tx[n]) tx[n] = sc.stream.tx[first+n];
        sc.channel.eps  = part_eps[i];
        sc.channel.seed = base_seed + 64'(i);
        sc.channel.apply(tx, adc_i, adc_q, ovr);
        foreach (tx[n]) begin
          sc.stream.adc_i[first+n] = adc_i[n];
          sc.stream.adc_q[first+n] = adc_q[n];
          sc.stream.ovr[first+n]   = ovr[n];
        end
      end
      sc.channel.eps = part_eps[0];

      // Model over the final stream
      sc.rx = new(sc.stream, sc.rx_cfg);
      sc.rx.run();
      foreach (sc.rx.result[i])
      if (!sc.rx.result[i].acquired || !sc.rx.result[i].header_ok) sc.expect_sf[i] = EXPECT_NONE;
      foreach (part_eps[i]) $display("test: superframe %0d at offset %.3f", i, part_eps[i]);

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
