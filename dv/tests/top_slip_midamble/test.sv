// ============================================================================
// test.sv : one-sample slip in the last data slot before a midamble
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf;

      sc.n_data = 130;
      if (!sc.imp.randomize() with {
            snr_db == 40;
            n_echo <= 1;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      sc.rx_cfg.evm_erase = 65535.0 / 65536.0;
      sf = sc.add_sf(MOD_QAM256);
      void'(sc.add_sf(MOD_QAM256));
      if (sf.sym[68].kind != KIND_PAIR) $fatal(1, "slot 68 is not the first midamble");

      // Slip in the last data slot before the first midamble
      sc.channel.slip_at = sf.data_symbol(63).start + 1200;
      sc.build();

      env.start(sc);
      amr_tb_timing_log::keep_packets = 1;
      env.holdover_max = 0;
      env.power_on_reset();
      env.configure();
      env.apb.write(SCN_REG_EQ_EVM, 32'hFFFF_FFFF);
      env.apb.write(SCN_REG_LIMITS, 32'h0000_0030);
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      // The pair in the slip interval refreshes nothing
      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", 1, 1);
      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_CH_REFRESH_SKIPPED, "CH_REFRESH_SKIPPED",
                                           1, 1);
      amr_tb_scenario_checks::no_untagged_errors(env);
    endtask
  endclass
endpackage
