// ============================================================================
// test.sv : far end one sample later, then one sample earlier again
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int SUPERFRAMES = 18;
  localparam int STEP_UP_AT = 3;
  localparam int STEP_DOWN_AT = 8;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_tb_timing_check  tc;
      amr_model_superframe sf                 [$];

      sc.n_data = 8;
      sc.draw_impairments(36);

      // One sample of gap delays the far end from superframe 3 on, and a
      // slip of -1 in the last samples before superframe 8 takes it back.
      // The move back runs against the latest move and needs the wider
      // bound, so it comes several superframes after the step.
      for (int i = 0; i < SUPERFRAMES; i++) begin
        if (i == STEP_UP_AT) sc.add_gap(1);
        sf.push_back(sc.add_sf(MOD_QAM64));
      end
      sc.channel.slip_at   = sf[STEP_DOWN_AT].start - 8;
      sc.channel.slip_dir  = -1;
      sc.rx_cfg.slip_guard = 0;
      sc.build();

      amr_tb_scenario_checks::start_without_holdover(env, sc);
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", 0, 0);
      amr_tb_scenario_checks::expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_SYNC_FOUND, "SYNC_FOUND", SUPERFRAMES,
                                           SUPERFRAMES);
      // The move back may fall up to one superframe from the model's
      void'(amr_tb_scenario_checks::placement(env, 13));

      // One move up and one back, never more
      tc = new(sc);
      tc.error_limit = 2.25;
      tc.run();
      $display("%s", tc.summary());
      foreach (tc.failures[i]) env.sb.fail(tc.failures[i]);
      if (tc.moves_up != 1 || tc.moves_down != 1)
        env.sb.fail(
            $sformatf(
            "timing: %0d moves up and %0d down, expected one each", tc.moves_up, tc.moves_down));
    endtask
  endclass
endpackage
