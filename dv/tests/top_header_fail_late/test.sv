// ============================================================================
// test.sv : header-failure verdict after the next sync
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static longint lost_cycle = -1;

    // Superframe 0 locks, the next HDR_FAIL_MAX carry a header with a wrong
    // CRC, and two intact ones follow. Seeds 1 to 4 take N_data 2 to 5
    // with HDR_FAIL_MAX 3, seeds 5 to 8 the same with 2 and seeds 9 to 12
    // with 1. With N_data 5 or less the verdict of the last failed header
    // comes after the next superframe's sync slot has ended, so that
    // superframe must be acquired on the slots already created for it.
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                                  [$];
      int                  seed = $get_initial_random_seed();
      int                  n_data = 2 + (seed - 1) % 4;
      int                  fail_max = 3 - ((seed - 1) / 4) % 3;
      int                  next;

      sc.n_data = n_data;
      sc.rx_cfg.hdr_fail_max = fail_max;
      sc.draw_impairments(38);
      sf.push_back(sc.add_sf(MOD_QAM64));
      repeat (fail_max) sf.push_back(sc.add_sf(MOD_QAM64, EXPECT_NONE, 1));
      next = sf.size();
      sf.push_back(sc.add_sf(MOD_QAM64));
      sf.push_back(sc.add_sf(MOD_QAM64));
      sc.build();
      $display("test: N_data %0d, HDR_FAIL_MAX %0d, failed headers in superframes 1 to %0d",
               n_data, fail_max, fail_max);

      // The model must lose the lock on the last failed header after the
      // next sync's report and deliver the two intact superframes whole
      if (sc.rx.lock_losses != 1 || !sc.rx.result[next-1].lock_lost || sc.rx.late_losses != 1)
        $fatal(
            1,
            "model loses lock %0d times, %0d of them late, superframe %0d lost %0d",
            sc.rx.lock_losses,
            sc.rx.late_losses,
            next - 1,
            sc.rx.result[next-1].lock_lost
        );
      if (sc.expect_sf[next] != EXPECT_ALL || sc.expect_sf[next+1] != EXPECT_ALL)
        $fatal(1, "model does not deliver superframes %0d and %0d whole", next, next + 1);

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc);
      env.write_limits(32'h0000_1000 | (32'(fail_max) << 4));
      fork
        watch_lock_lost(env, sf[next-1].sym[3].start, sf[next].sym[4].start);
      join_none
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_HDR_FAIL, "HDR_FAIL", fail_max, fail_max);
      amr_tb_scenario_checks::expect_count(env, EVENT_HDR_OK, "HDR_OK", 3, 3);
      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_SYNC_FOUND, "SYNC_FOUND", fail_max + 3,
                                           fail_max + 3);
      amr_tb_scenario_checks::framed_count(env);
      void'(amr_tb_scenario_checks::llr_calibration(env));
      verdict_late(env, sf[next]);
      pair_lock_first(env, next, sc.rx.result[next].lock_first);
    endtask

    // LOCK_LOST read every few cycles from the last failed header's slot
    // until the next superframe's header slot
    static task watch_lock_lost(amr_tb_env env, longint from, longint to);
      longint      last = env.driver.cycle_of(to);
      int unsigned lost;
      env.clock.wait_until(env.driver.cycle_of(from));
      while (env.clock.cycle < last) begin
        amr_tb_scenario_checks::count(env, EVENT_LOCK_LOST, lost);
        if (lost != 0) begin
          lost_cycle = env.clock.cycle;
          return;
        end
        env.clock.wait_cycles(1);
      end
    endtask

    // The lock must be lost after the next superframe's sync slot has
    // ended at the input, or the case is not the late verdict
    static function void verdict_late(amr_tb_env env, amr_model_superframe next);
      longint sync_end = env.driver.cycle_of(next.sym[1].start);
      if (lost_cycle < 0) begin
        env.sb.fail("LOCK_LOST not counted between the last failed header and the next header");
        return;
      end
      $display("test: LOCK_LOST counted at cycle %0d, %0d cycles after the next sync slot ended",
               lost_cycle, lost_cycle - sync_end);
      if (lost_cycle <= sync_end)
        env.sb.fail(
            $sformatf(
            "LOCK_LOST counted %0d cycles before the next sync slot ended", sync_end - lost_cycle));
    endfunction

    // A late verdict keeps the slots of the next superframe, whose pair
    // then carries no lock_first
    static function void pair_lock_first(amr_tb_env env, int index, bit expected);
      int first_seq = -1;
      foreach (amr_tb_timing_log::marks[i]) begin
        amr_tb_slot_mark m = amr_tb_timing_log::marks[i];
        if (first_seq < 0) first_seq = m.sf_seq;
        if (((m.sf_seq - first_seq) & 8'hFF) != index || m.slot_type != SLOT_PAIR || m.midamble)
          continue;
        $display("test: pair of superframe %0d with lock_first %0d, model %0d", index,
                 m.lock_first, expected);
        if (m.lock_first != expected)
          env.sb.fail(
              $sformatf(
              "pair of superframe %0d with lock_first %0d, model %0d", index, m.lock_first, expected
              ));
        return;
      end
      env.sb.fail($sformatf("no pair slot of superframe %0d", index));
    endfunction
  endclass
endpackage
