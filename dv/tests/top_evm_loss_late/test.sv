// ============================================================================
// test.sv : EVM-loss verdict after the next sync
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int N_DATA = 40;
  localparam int LOSS_COUNT = 16;
  localparam real FADE_DB = -10.0;

  class amr_test;
    // A fade of 10 dB over the last data symbols of superframe 1 lifts
    // their pilot EVM to about 0.47, over the loss threshold of 0.25, and
    // seeds 1 to 6 reach the count on the last to the sixth-last of them. A
    // noise burst that lifts the EVM as far makes the coarse pilot slope
    // report false slips, and the slip erasure of the symbols after each
    // one stops the count, so the fade is used instead.
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                [4];
      int                  seed = $get_initial_random_seed();
      int                  last_counted = N_DATA - 1 - (seed - 1) % 6;
      int                  first_faded = last_counted - LOSS_COUNT + 1;
      amr_model_sf_result  faded;

      sc.n_data = N_DATA;
      sc.draw_impairments(38);
      foreach (sf[i]) sf[i] = sc.add_sf(MOD_QAM64);
      sc.channel.level_from = sf[1].data_symbol(first_faded).start;
      sc.channel.level_to   = sf[2].start;
      sc.channel.level_db   = FADE_DB;
      sc.build();
      $display("test: fade of %.0f dB over data symbols %0d to %0d of superframe 1", FADE_DB,
               first_faded, N_DATA - 1);

      // The model must lose the lock on the intended symbol and deliver
      // the next two superframes whole, or the run tests nothing
      faded = sc.rx.result[1];
      if (!faded.lock_lost || faded.lost_index != last_counted || sc.rx.lock_losses != 1)
        $fatal(
            1,
            "model loses lock %0d times, in superframe 1 at data symbol %0d, not at %0d",
            sc.rx.lock_losses,
            faded.lost_index,
            last_counted
        );
      if (sc.expect_sf[2] != EXPECT_ALL || sc.expect_sf[3] != EXPECT_ALL)
        $fatal(1, "model does not deliver superframes 2 and 3 whole");

      // The count reached on one of the last four data symbols completes
      // after the next sync was confirmed, and on the sixth from the end
      // before it. The fifth lies about 100 cycles after the report.
      $display("test: model's verdict %s the next sync's report",
               sc.rx.late_losses ? "after" : "before");
      if (last_counted >= N_DATA - 4 && sc.rx.late_losses != 1 ||
          last_counted == N_DATA - 6 && sc.rx.late_losses != 0)
        $fatal(1, "model's verdict on data symbol %0d on the wrong side of the next sync",
               last_counted);

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc);
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_SYNC_FOUND, "SYNC_FOUND", 4, 4);
      amr_tb_scenario_checks::framed_count(env);
      void'(amr_tb_scenario_checks::llr_calibration(env));
      verdict_late(env, sf[2], last_counted);
      pair_lock_first(env, sc.rx.result[2].lock_first);
    endtask

    // A late verdict keeps the slots of superframe 2, whose pair then
    // carries no lock_first, and an early one acquires it from SEARCH
    static function void pair_lock_first(amr_tb_env env, bit expected);
      int first_seq = -1;
      foreach (amr_tb_timing_log::marks[i]) begin
        amr_tb_slot_mark m = amr_tb_timing_log::marks[i];
        if (first_seq < 0) first_seq = m.sf_seq;
        if (((m.sf_seq - first_seq) & 8'hFF) != 2 || m.slot_type != SLOT_PAIR || m.midamble)
          continue;
        $display("test: pair of superframe 2 with lock_first %0d, model %0d", m.lock_first,
                 expected);
        if (m.lock_first != expected)
          env.sb.fail($sformatf("pair of superframe 2 with lock_first %0d, model %0d",
                                m.lock_first, expected));
        return;
      end
      env.sb.fail("no pair slot of superframe 2");
    endfunction

    // The result of the symbol that reaches the count must arrive after
    // the next superframe's sync slot began, or the case is not the late
    // verdict
    static function void verdict_late(amr_tb_env env, amr_model_superframe next, int last_counted);
      longint sync_cycle = env.driver.cycle_of(next.start);
      int     first_seq = -1;
      foreach (amr_tb_timing_log::eq[i]) begin
        amr_tb_eq_mark e = amr_tb_timing_log::eq[i];
        if (first_seq < 0) first_seq = e.sf_seq;
        if (((e.sf_seq - first_seq) & 8'hFF) != 1 || e.slot_type != SLOT_DATA ||
            e.data_index != last_counted)
          continue;
        $display(
            "test: EVM %.3f of data symbol %0d at cycle %0d, %0d cycles after the next sync slot began",
            e.evm / 65536.0, last_counted, e.cycle, e.cycle - sync_cycle);
        if (e.cycle <= sync_cycle)
          env.sb.fail($sformatf(
                      "data symbol %0d's EVM arrives before the next sync slot", last_counted));
        return;
      end
      env.sb.fail($sformatf("no EVM result of data symbol %0d of superframe 1", last_counted));
    endfunction
  endclass
endpackage
