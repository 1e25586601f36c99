// ============================================================================
// test.sv : window moves falling due inside midamble pairs
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  // A move falls due every 22.5 slots. The 66-slot midamble period then
  // shifts the due point by 1.5 slots from one midamble to the next, so over
  // the 15 midambles of a superframe one move falls due within a pair.
  localparam real PPM = 1.0e6 / (22.5 * N_SLOT);

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario     sc = new(env.seed);
      amr_tb_timing_check tc;

      sc.n_data = 1024;
      if (!sc.imp.randomize() with {
            snr_db == 40;
            n_echo == 1;
            pn_linewidth_hz inside {[50 : 200]};
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      sc.channel.ppm = PPM;
      void'(sc.add_sf(MOD_QAM256));
      sc.build();

      amr_tb_scenario_checks::start_without_holdover(env, sc);
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      // No pair moves, no refresh is lost, nothing is erased
      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", 0, 0);
      amr_tb_scenario_checks::expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_CH_REFRESH_SKIPPED, "CH_REFRESH_SKIPPED",
                                           0, 0);
      tc = amr_tb_scenario_checks::timing(env);
      if (tc.deferred == 0) env.sb.fail("no window move fell due inside a pair");
    endtask
  endclass
endpackage
