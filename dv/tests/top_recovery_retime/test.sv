// ============================================================================
// test.sv : recovery faults with a sample saturated by DC removal
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc;
      amr_model_superframe sf [12];

      // The stimulus seed is fixed here, because with it the DC removal
      // pushes one converter sample of superframe 7 data symbol 4 past full
      // scale (code 2032 less a DC estimate of -39.6 codes)
      env.seed = 64'd17315545913994921040;
      sc = new(env.seed);

      sc.n_data = 8;
      if (!sc.imp.randomize() with {
            irr_decidb == 60;
            snr_db == 35;
            n_echo == 0;
            eps_milli == -1355;
            psi_percent == -81;
            dc_re == -39;
            dc_im == 24;
            pn_linewidth_hz == 145;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);

      // 0: reference, 1: saturated T1, 2: intact
      sf[0] = sc.add_sf(MOD_QAM16);
      sf[1] = sc.add_sf(MOD_QAM16);
      sf[2] = sc.add_sf(MOD_QAM16);

      // 3: corrupted header, 4: intact
      sf[3] = sc.add_sf(MOD_QAM16, EXPECT_NONE, 1);
      sf[4] = sc.add_sf(MOD_QAM16);

      // 5: saturated CE, 6: intact
      sf[5] = sc.add_sf(MOD_QAM16);
      sf[6] = sc.add_sf(MOD_QAM16);

      // 7: arrives 100 samples late, as after a change of multipath timing
      sc.add_gap(100);
      sf[7] = sc.add_sf(MOD_QAM16);

      // 8: far end restarts after three data symbols, 9: its new preamble
      sf[8] = sc.add_sf(MOD_QAM16, EXPECT_ANY, 0, 3);
      sf[9] = sc.add_sf(MOD_QAM16);

      // 10: one-sample slip at data symbol 3, 11: intact
      sf[10] = sc.add_sf(MOD_QAM16);
      sf[11] = sc.add_sf(MOD_QAM16);

      // Faults at fixed positions
      sc.channel.burst_start = sf[1].sym[1].window_nominal(0) + 300;
      sc.channel.burst_len = 400;
      sc.channel.burst_gain = 8.0;
      sc.saturate(sf[5].sym[2].window_nominal(0) + 500, 64);
      sc.channel.slip_at = sf[10].data_symbol(3).start + 1000;
      sc.build();

      env.start(sc);
      env.exact_drops   = 0;

      // The far-end restart loses lock part way through superframe 8, whose
      // later data slots are never framed
      env.exact_headers = 0;
      env.sb.seq_strict = 0;
      env.power_on_reset();
      env.configure();
      env.play();
      env.drain();
    endtask
  endclass
endpackage
