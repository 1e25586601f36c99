// ============================================================================
// test.sv : back-to-back superframes of N_data 2 at -20 ppm
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam real PPM = -20.0;
  localparam int SUPERFRAMES = 44;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario     sc = new(env.seed);
      amr_tb_timing_check tc;

      sc.n_data = 2;
      if (!sc.imp.randomize() with {
            snr_db == 36;
            n_echo == 1;
            pn_linewidth_hz inside {[50 : 200]};
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      sc.channel.ppm = PPM;
      for (int i = 0; i < SUPERFRAMES; i++) void'(sc.add_sf(MOD_QAM256));
      sc.build();

      env.start(sc);
      env.holdover_max = 0;
      env.power_on_reset();
      env.configure();
      env.apb.write(SCN_REG_LIMITS, 32'h0000_1030);
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      // The lock is held throughout, with one sync found a superframe
      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", 0, 0);
      amr_tb_scenario_checks::expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_SYNC_FOUND, "SYNC_FOUND", SUPERFRAMES,
                                           SUPERFRAMES);
      tc = amr_tb_scenario_checks::timing(env);
    endtask
  endclass
endpackage
