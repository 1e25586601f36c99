// ============================================================================
// test.sv : one-sample slip mid-superframe at +20 ppm
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_tb_timing_check  tc;
      amr_model_superframe sf;

      sc.n_data = 130;
      if (!sc.imp.randomize() with {
            snr_db == 38;
            n_echo == 1;
            pn_linewidth_hz inside {[50 : 200]};
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      sc.channel.ppm = 20.0;
      sf = sc.add_sf(MOD_QAM256);
      void'(sc.add_sf(MOD_QAM256));
      sc.channel.slip_at = sc.stream.rx_pos(sf.data_symbol(40).start + 1000);
      sc.build();

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc);
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      // Found once, the symbols up to the move erased, nothing wrong untagged
      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", 1, 1);
      amr_tb_scenario_checks::expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 1, 12);
      amr_tb_scenario_checks::no_untagged_errors(env);
      tc = amr_tb_scenario_checks::timing(env);
    endtask
  endclass
endpackage
