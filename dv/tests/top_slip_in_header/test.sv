// ============================================================================
// test.sv : one-sample slip between the CE and header windows
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int N_DATA = 100;

  // Data symbols that the slip may cost, those before the window moves
  localparam int LOSS_ALLOWED = 10;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                 [4];
      int unsigned         failed_headers;
      int unsigned         dropped;

      sc.n_data = N_DATA;
      sc.draw_impairments(38);
      sf[0] = sc.add_sf(MOD_QAM256);
      sf[1] = sc.add_sf(MOD_QAM256, EXPECT_ANY);
      sf[2] = sc.add_sf(MOD_QAM256);
      sf[3] = sc.add_sf(MOD_QAM256);

      // The slip falls in the prefix of the header slot of superframe 1, so
      // the CE window holds the old timing and the header window the new
      sc.channel.slip_at = sf[1].sym[3].start + 100;
      sc.channel.slip_dir = sc.rng.range(0, 1) ? 1 : -1;
      sc.rx_cfg.slip_guard = 2;
      sc.build();
      $display("test: slip of %0d in the header slot", sc.channel.slip_dir);

      amr_tb_timing_log::keep_packets = 1;
      env.exact_drops = 0;
      amr_tb_scenario_checks::start_without_holdover(env, sc);
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      // The header's tones can be turned back by the moved timing and its
      // CRC protects it, so the slip must not cost the whole superframe
      amr_tb_scenario_checks::count(env, EVENT_HDR_FAIL, failed_headers);
      amr_tb_scenario_checks::count(env, EVENT_SYM_DROPPED, dropped);
      $display("failed headers %0d, dropped symbols %0d", failed_headers, dropped);
      if (failed_headers != 0 || dropped > LOSS_ALLOWED)
        env.sb.fail($sformatf(
                    "a slip before the header window cost %0d failed headers and %0d dropped symbols",
                    failed_headers,
                    dropped
                    ));
      void'(amr_tb_scenario_checks::llr_calibration(env));
    endtask
  endclass
endpackage
