// ============================================================================
// test.sv : far end that returns long after the lock was lost
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int GAP_MIN = 40000;
  localparam int GAP_MAX = 56000;
  localparam int DISABLE_AFTER = 1000;
  localparam int DISABLED_CYCLES = 2000;

  class amr_test;
    // Two 64-QAM superframes of N_data 4 at 36 dB lock, then the far end
    // stops and returns with four more, the first sync 40,000 to 56,000
    // cycles after the end of the second superframe. On seeds 1 to 3 the
    // lock runs out through HOLDOVER and LOST, and on seeds 4 to 6
    // CTRL.ENABLE is cleared 1,000 cycles after the end and set again
    // 2,000 cycles later. Either way the receiver searches for more than
    // 2^15 cycles before the far end returns, and every superframe after
    // the gap must be acquired and delivered whole.
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                                [6];
      int                  seed = $get_initial_random_seed();
      bit                  by_disable = seed >= 4;
      int                  gap;
      longint              stop;

      sc.n_data = 4;
      sc.draw_impairments(36);
      gap   = sc.rng.range(GAP_MIN, GAP_MAX);
      sf[0] = sc.add_sf(MOD_QAM64);
      sf[1] = sc.add_sf(MOD_QAM64);
      sc.add_gap(longint'(gap) * LANES);
      for (int i = 2; i < 6; i++) sf[i] = sc.add_sf(MOD_QAM64);
      stop = sf[1].start + sf[1].samples();
      if (by_disable) begin
        sc.rx_cfg.disabled_from.push_back(stop + longint'(DISABLE_AFTER) * LANES);
        sc.rx_cfg.disabled_to.push_back(stop + longint'(DISABLE_AFTER + DISABLED_CYCLES) * LANES);
      end
      sc.build();
      $display("test: far end returns %0d cycles after the end of superframe 1, lock %s", gap,
               by_disable ? "given up by CTRL.ENABLE" : "lost through holdover");
      for (int i = 2; i < 6; i++)
        if (sc.expect_sf[i] != EXPECT_ALL)
          $fatal(1, "model does not deliver superframe %0d whole", i);

      // The model must lose the lock in the gap as the design is meant to
      if (by_disable ? sc.rx.disable_losses != 1 :
          sc.rx.holdover_losses != 1 || sc.rx.held.size() != sc.rx_cfg.holdover_max)
        $fatal(1, "model carries %0d superframes in holdover and loses lock %0d times at an unconfirmed prediction, %0d at a disable",
               sc.rx.held.size(), sc.rx.holdover_losses, sc.rx.disable_losses);

      // The schedule carries superframes forward in holdover, which take
      // superframe numbers and frame data slots of their own
      amr_tb_timing_log::keep_packets = 1;
      env.start(sc);
      env.allow_cut_superframe();
      env.power_on_reset();
      env.configure();
      env.play_in_background();
      if (by_disable) disable_in_gap(env, sc);
      searching(env, sf[2]);
      wait (!env.driver.playing);
      env.drain();

      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_SYNC_FOUND, "SYNC_FOUND", 6, 6);
      void'(amr_tb_scenario_checks::llr_calibration(env));
    endtask

    // CTRL.ENABLE low and high again, both inside the gap, where the model
    // takes them
    static task disable_in_gap(amr_tb_env env, amr_tb_scenario sc);
      env.clock.wait_until(env.driver.cycle_of(sc.rx_cfg.disabled_from[0]));
      env.apb.write(REG_CTRL, 32'd0);
      env.clock.wait_until(env.driver.cycle_of(sc.rx_cfg.disabled_to[0]));
      env.apb.write(REG_CTRL, 32'd1 << CTRL_ENABLE);
    endtask

    // The receiver must be back in SEARCH 2^15 cycles before the far end
    // returns, or the case is not a long search
    static task searching(amr_tb_env env, amr_model_superframe next);
      longint        back = env.driver.cycle_of(next.start);
      logic   [31:0] status;
      env.clock.wait_until(back - (1 << 15));
      env.apb.read(REG_STATUS, status);
      $display("test: state %0d at cycle %0d, %0d cycles before the far end returns", status[2:0],
               env.clock.cycle, back - env.clock.cycle);
      if (status[2:0] != ST_SEARCH)
        env.sb.fail("receiver not in SEARCH 2^15 cycles before the far end returns");
    endtask
  endclass
endpackage
