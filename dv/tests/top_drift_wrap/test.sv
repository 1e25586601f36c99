// ============================================================================
// test.sv : lane-wrapping window moves after CE and midamble pairs
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  // At +20 ppm a -1 move wraps the lane every eighth move, about every 174
  // slots. Against the 72-slot superframe of N_data 65 the wrap moves on by
  // about 30 slots each time, so some wraps land on the slot after a pair.
  localparam real PPM = 20.0;
  localparam int SUPERFRAMES = 30;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario     sc = new(env.seed);
      amr_tb_timing_check tc;

      sc.n_data = 65;
      if (!sc.imp.randomize() with {
            snr_db == 36;
            n_echo == 1;
            pn_linewidth_hz inside {[50 : 200]};
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      sc.channel.ppm = PPM;
      for (int i = 0; i < SUPERFRAMES; i++) void'(sc.add_sf(MOD_QAM64));
      sc.build();

      env.start(sc);
      env.holdover_max = 0;
      env.power_on_reset();
      env.configure();
      env.apb.write(SCN_REG_LIMITS, 32'h0000_1030);
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      // A wrap keeps the earlier window whole, so nothing is flagged or lost
      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", 0, 0);
      amr_tb_scenario_checks::expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_CH_REFRESH_SKIPPED, "CH_REFRESH_SKIPPED",
                                           0, 0);
      tc = amr_tb_scenario_checks::timing(env);
      if (tc.wraps_after_pair == 0)
        env.sb.fail("no lane-wrapping move fell on the slot after a pair");
    endtask
  endclass
endpackage
