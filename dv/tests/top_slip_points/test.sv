// ============================================================================
// test.sv : one-sample slip at a seed-chosen point, EVM erasure off
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf;
      int                  points             [] = '{5, 21, 47, 70};
      int                  point;

      sc.n_data = 80;
      if (!sc.imp.randomize() with {
            snr_db == 40;
            n_echo <= 1;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);

      // The pilot-EVM erasure never fires, so only the slip handling can
      // keep a shifted symbol from leaving untagged
      sc.rx_cfg.evm_erase = 65535.0 / 65536.0;
      sf = sc.add_sf(MOD_QAM1024);
      void'(sc.add_sf(MOD_QAM1024));
      point = points[sc.rng.range(0, points.size()-1)];
      sc.channel.slip_at = sf.data_symbol(point).start + 600 + sc.rng.range(0, 1000);
      $display("test: slip in data symbol %0d at sample %0d", point, sc.channel.slip_at);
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

      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", 1, 1);
      amr_tb_scenario_checks::no_untagged_errors(env);
    endtask
  endclass
endpackage
