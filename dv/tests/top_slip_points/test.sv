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
      sc.draw_impairments(40);

      // The pilot-EVM erasure never fires, so only the slip handling can
      // keep a shifted symbol from leaving untagged
      sc.rx_cfg.evm_erase = 65535.0 / 65536.0;
      sc.rx_cfg.evm_loss_count = 0;
      sf = sc.add_sf(MOD_QAM1024);
      void'(sc.add_sf(MOD_QAM1024));
      point = points[sc.rng.range(0, points.size()-1)];
      sc.channel.slip_at = sf.data_symbol(point).start + 600 + sc.rng.range(0, 1000);
      $display("test: slip in data symbol %0d at sample %0d", point, sc.channel.slip_at);
      sc.build();

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc, 0);
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", 1, 1);
      amr_tb_scenario_checks::no_untagged_errors(env);
    endtask
  endclass
endpackage
