// ============================================================================
// test.sv : two steps up between sync slots while locked
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc;
      amr_model_superframe sf              [$];
      int                  up;
      int                  down;
      int                  bound_sf;
      longint              sync_cycle;
      longint              next_sync_cycle;
      int                  landed;
      bit                  locked;

      sc = new(env.seed);
      sc.n_data = 24;
      amr_tb_gain_scenarios::own_impairments(sc, 40);
      for (int i = 0; i < 4; i++) sf.push_back(sc.add_sf(MOD_QAM16));
      sc.channel.level_from = sf[1].data_symbol(12).start + sc.rng.range(0, N_SLOT - 1);
      sc.channel.level_db   = -10.0;
      sc.model_after_play   = 1;
      sc.build();
      $display("test: level falls by 10 dB at sample %0d", sc.channel.level_from);

      // Run, with steps enabled once superframe 0 is locked
      env.start(sc);
      env.close_gain_loop();
      amr_tb_timing_log::keep_packets = 1;
      env.power_on_reset();
      env.configure();
      env.play_in_background();
      env.clock.wait_until(env.driver.cycle_of(sf[0].data_symbol(4).start));
      env.apb.write(REG_COND_GAIN, COND_GAIN_RESET | (32'd1 << COND_GAIN_STEP_ENABLE));
      wait (!env.driver.playing);
      env.drain();

      // Checks of the gain rules and the model
      amr_tb_gain_checks::all_rules(env);
      amr_tb_scenario_checks::framed_count(env);
      void'(amr_tb_scenario_checks::llr_calibration(env));
      amr_tb_gain_checks::step_counts(env, 0, sf.size() - 1, up, down);
      $display("gain steps inside the superframes: %0d up, %0d down", up, down);
      if (up != 2 || down != 0)
        env.sb.fail($sformatf(
                    "%0d steps up and %0d down inside the superframes, expected 2 and 0", up, down
                    ));

      // Both steps land between the sync slots of superframes 1 and 2, which
      // takes the compensation to its bound in lock
      bound_sf = 1;
      sync_cycle = env.driver.cycle_of(sf[bound_sf].start);
      next_sync_cycle = env.driver.cycle_of(sf[bound_sf+1].start);
      landed = 0;
      foreach (env.radio.step_cycle[k])
        if (!env.radio.step_down[k] && env.radio.step_cycle[k] >= sync_cycle &&
          env.radio.step_cycle[k] < next_sync_cycle)
          landed++;
      $display("steps up landing in superframe %0d while locked: %0d", bound_sf, landed);
      locked = amr_tb_gain_checks::locked_at_sync(env, bound_sf);
      if (landed != 2 || !locked)
        env.sb.fail($sformatf(
                    "%0d steps up landed in superframe %0d, locked %0d", landed, bound_sf, locked));
    endtask
  endclass
endpackage
