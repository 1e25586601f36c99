// ============================================================================
// test.sv : sync report shortly after a soft reset
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  `include "amr_tb_sync_count.svh"

  localparam int RESET_AFTER_PAIR = 49;
  localparam int RESET_CYCLES = 978;
  localparam int SYNC_AFTER_RELEASE = 1277;

  class amr_test;
    static longint set_cycle;
    static longint release_cycle;

    // Six 64-QAM superframes of N_data 6 at 40 dB, offset -1.85, with a
    // converter offset of -7.4 codes on I. CTRL.SOFT_RST is set 49 cycles
    // after the pair of superframe 2 has ended at the input and held for
    // 978 cycles, so that the sync of superframe 3 arrives 1,277 cycles
    // after the release. That sync must be reported and its superframe
    // delivered whole.
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                 [6];

      sc.n_data = 6;
      if (!sc.imp.randomize() with {
            snr_db == 40;
            n_echo == 0;
            irr_decidb >= 200;
            pn_linewidth_hz <= 100;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      sc.channel.eps = -1.85;
      sc.channel.dc  = c_make(-7.4, 0.0);
      foreach (sf[i]) sf[i] = sc.add_sf(MOD_QAM64, (i == 1 || i == 2) ? EXPECT_ANY : EXPECT_ALL);
      sc.rx_cfg.fresh_sf  = '{3};
      sc.model_after_play = 1;
      sc.build();

      // The reset cuts the last data symbols of superframe 1 in the data
      // path and all of superframe 2
      amr_tb_timing_log::keep_packets = 1;
      env.start(sc);
      env.allow_cut_superframe();
      env.power_on_reset();
      env.configure();
      fork
        amr_tb_sync_count::watch(env);
      join_none
      env.play_in_background();
      soft_reset(env, sf[2], sf[3]);
      wait (!env.driver.playing);
      env.drain();

      $display("test: SOFT_RST set at cycle %0d, released at %0d, sync of superframe 3 at %0d",
               set_cycle, release_cycle, env.driver.cycle_of(sf[3].start));
      for (int i = 0; i < amr_tb_sync_count::preambles(); i++) begin
        $display("test: %0d sync reports from superframe %0d", amr_tb_sync_count::reports(i), i);
        if (amr_tb_sync_count::reports(i) != 1)
          env.sb.fail(
              $sformatf(
              "%0d sync reports from superframe %0d, one expected", amr_tb_sync_count::reports(i), i
              ));
      end
      if (amr_tb_sync_count::preambles() != 6)
        env.sb.fail("SYNC_FOUND not read around every superframe");
      void'(amr_tb_scenario_checks::llr_calibration(env));
    endtask

    // The model restarts its DC removal where the data path leaves reset,
    // so that cycle is what it is given
    static task soft_reset(amr_tb_env env, amr_model_superframe cut, amr_model_superframe next);
      longint pair_end = env.driver.cycle_of(cut.sym[2].start);
      longint sync = env.driver.cycle_of(next.start);
      env.clock.wait_until(pair_end + RESET_AFTER_PAIR - 2);
      env.sb.truncate_from = env.clock.cycle;
      env.apb.write(REG_CTRL, (32'd1 << CTRL_ENABLE) | (32'd1 << CTRL_SOFT_RST));
      set_cycle = env.clock.cycle;
      env.sb.note_reset(set_cycle);
      env.clock.wait_until(sync - SYNC_AFTER_RELEASE - 2);
      env.apb.write(REG_CTRL, 32'd1 << CTRL_ENABLE);
      release_cycle = env.clock.cycle;
      env.reset_cycles.push_back(release_cycle);
      env.sb.truncate_to = release_cycle + 2 * SYM_BEATS_MAX + 64;
      if (release_cycle - set_cycle != RESET_CYCLES)
        $fatal(
            1, "soft reset held for %0d cycles, not %0d", release_cycle - set_cycle, RESET_CYCLES
        );
    endtask
  endclass
endpackage
