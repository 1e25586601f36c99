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
      amr_model_superframe sf                 [$];

      // 1 restarts after 20 data symbols, and its successor arrives 1,000
      // samples off the old grid, well beyond a prefix
      sc.n_data = 40;
      sc.draw_impairments(35);
      sc.add_restart(MOD_QAM64, 20, 1000);
      sc.build();
      sf = sc.stream.sf;

      env.start(sc);

      // The far-off sync drops the lock after about 22 of the cut
      // superframe's data slots, and a slot that the schedule never created
      // is not framed (specification section 8)
      env.allow_cut_superframe();
      env.monitor.mode = READY_RANDOM;
      env.monitor.ready_percent = 95;
      env.power_on_reset();
      env.configure();
      env.play_in_background();

      // TREADY low for six slots from about the output of data symbol 15 of
      // superframe 1, across the restart
      env.monitor.stall(env.driver.cycle_of(sf[1].data_symbol(15).start) + 1700, 6 * SLOT_CYCLES);

      // One loss of lock, at the far-off sync
      env.clock.wait_until(env.driver.cycle_of(sf[3].start + sf[3].samples()));
      amr_tb_scenario_checks::expect_count(env, EVENT_LOCK_LOST, "LOCK_LOST", 1, 1);
      wait (!env.driver.playing);
      env.drain();

      amr_tb_scenario_checks::framed_count(env);
    endtask
  endclass
endpackage
