// ============================================================================
// test.sv : far-off sync mid-superframe during a downstream stall
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                 [4];

      sc.n_data = 40;
      if (!sc.imp.randomize() with {
            snr_db == 35;
            n_echo <= 1;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);

      // 1 restarts after 20 data symbols, and its successor arrives 1,000
      // samples off the old grid, well beyond a prefix
      sf[0] = sc.add_sf(MOD_QAM64);
      sf[1] = sc.add_sf(MOD_QAM64, EXPECT_ANY, 0, 20);
      sc.add_gap(1000);
      sf[2] = sc.add_sf(MOD_QAM64);
      sf[3] = sc.add_sf(MOD_QAM64);
      sc.build();

      env.start(sc);
      env.exact_drops = 0;

      // The cut superframe passes its header, but the far-off sync drops the
      // lock after about 22 of its data slots, and a slot that the
      // schedule never created is not framed (specification section 8), so
      // the framed count is not N_data for every header
      env.exact_headers = 0;
      env.sb.seq_strict = 0;
      env.monitor.mode = READY_RANDOM;
      env.monitor.ready_percent = 95;
      env.power_on_reset();
      env.configure();
      fork
        env.play();
      join_none
      wait (env.driver.start_cycle >= 0);

      // TREADY low for six slots from about the output of data symbol 15 of
      // superframe 1, across the restart
      env.monitor.stall_from.push_back(env.driver.cycle_of(sf[1].data_symbol(15).start) + 1700);
      env.monitor.stall_len.push_back(6 * SLOT_CYCLES);

      // One loss of lock, at the far-off sync
      env.clock.wait_until(env.driver.cycle_of(sf[3].start + sf[3].samples()));
      amr_tb_scenario_checks::expect_count(env, EVENT_LOCK_LOST, "LOCK_LOST", 1, 1);
      wait (!env.driver.playing);
      env.drain();

      amr_tb_scenario_checks::framed_count(env);
    endtask
  endclass
endpackage
