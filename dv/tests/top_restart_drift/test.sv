// ============================================================================
// test.sv : far-end restart after a long lock at 20 ppm
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int N_DATA = 200;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_tb_timing_check  tc;
      amr_model_superframe sf                 [6];
      int                  net;

      sc.n_data = N_DATA;
      sc.draw_impairments(36);
      sc.channel.ppm = 20.0;

      // Three superframes take the timing accumulator about 30 samples
      // from the grid of the acquisition. The far end then restarts part
      // way through the fourth, and the reports of the old superframe's
      // last data symbols arrive after the new acquisition.
      sf[0] = sc.add_sf(MOD_QAM64);
      sf[1] = sc.add_sf(MOD_QAM64);
      sf[2] = sc.add_sf(MOD_QAM64);
      sf[3] = sc.add_sf(MOD_QAM64, EXPECT_ANY, 0, 100);
      sf[4] = sc.add_sf(MOD_QAM64);
      sf[5] = sc.add_sf(MOD_QAM64);
      sc.build();

      amr_tb_scenario_checks::start_without_holdover(env, sc);
      env.allow_cut_superframe();
      amr_tb_scenario_checks::play_counting_losses(env, 1);
      env.drain();

      // The restart is a far-off sync, which moves the grid like a re-time.
      // Counters and packets are checked by the environment, and the
      // windows of the new lock must follow the drift alone.
      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", 0, 0);
      tc = new(sc);
      tc.run();
      $display("%s", tc.summary());
      foreach (tc.failures[i])
        if (tc.failures[i].substr(0, 12) != "slot start of") env.sb.fail(tc.failures[i]);
      if (tc.retimes != 1) env.sb.fail($sformatf("timing: %0d re-times, expected 1", tc.retimes));
      if (tc.moves_up > 0)
        env.sb.fail($sformatf("timing: %0d moves against the drift", tc.moves_up));
      net = tc.moves_up - tc.moves_down;
      if (r_abs(net - tc.true_shift()) > 1.5)
        env.sb.fail(
            $sformatf(
            "timing: net window moves %0d for a true drift of %.2f samples", net, tc.true_shift()));
    endtask
  endclass
endpackage
