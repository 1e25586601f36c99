// ============================================================================
// test.sv : 1024-QAM over a full superframe at +1 ppm
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam real PPM = 1.0;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario     sc = new(env.seed);
      amr_tb_timing_check tc;
      amr_tb_evm_group    after_midamble;

      sc.n_data = 1024;
      if (!sc.imp.randomize() with {
            snr_db == 32;
            irr_decidb == 103;
            eps_milli inside {[1100 : 1450], [-3450 : -2100]};
            n_echo == 2;
            pn_linewidth_hz inside {[100 : 300]};
            dc_re inside {[10 : 40]};
            dc_im inside {[-40 : -10]};
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      sc.channel.ppm = PPM;
      void'(sc.add_sf(MOD_QAM1024));
      sc.build();

      env.start(sc);
      void'(env.evm.add_group("all data symbols", 0, 0, 0.5));
      after_midamble = env.evm.add_group("first ten data symbols after each midamble", 0, 0, 0.5);
      after_midamble.first_index = 0;
      after_midamble.last_index = 9;
      after_midamble.period = 64;

      // No holdover after the last superframe, which would take longer
      // than the run itself
      env.holdover_max = 0;
      env.power_on_reset();
      env.configure();
      env.apb.write(SCN_REG_LIMITS, 32'h0000_1030);
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      // Drift alone erases nothing and takes no slip
      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", 0, 0);
      amr_tb_scenario_checks::expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_CH_REFRESH_SKIPPED, "CH_REFRESH_SKIPPED",
                                           0, 0);
      tc = amr_tb_scenario_checks::timing(env);
      amr_tb_scenario_checks::pilot_evm(env);
    endtask
  endclass
endpackage
