// ============================================================================
// test.sv : slip report during the next superframe's sync slot
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int REPORT_LATEST = 39;

  class amr_test;
    // Four 64-QAM superframes at 36 dB. Superframe 1 takes a slip of +1
    // whose first report arrives while superframe 2's sync slot is being
    // created. On seeds 1 to 4 (N_data 8 to 30) the slip falls in the
    // prefix of data symbol N_data - 6, which reports it. On seeds 5 and 6
    // (N_data 70) it falls in T2 of the midamble pair, so T1 still
    // refreshes and data symbol 64, the first of the six after the pair,
    // reports it. The report is not taken as a slip, but its timing, which
    // holds the slip, moves the window of superframe 2 at its header slot.
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                                [4];
      amr_model_symbol     pair;
      int                  seed = $get_initial_random_seed();
      bit                  at_pair = seed >= 5;
      int                  slips;

      sc.n_data = at_pair ? 70 : sc.rng.range(8, 30);
      sc.draw_impairments(36);
      foreach (sf[i]) sf[i] = sc.add_sf(MOD_QAM64);
      if (at_pair) begin
        pair = sf[1].sym[4+64];
        if (pair.kind != KIND_PAIR || !pair.midamble)
          $fatal(1, "symbol 68 is not the midamble pair");
        sc.channel.slip_at = pair.start + 2 * N_CP + N_FFT + N_FFT / 2;
      end else sc.channel.slip_at = sf[1].data_symbol(sc.n_data - 6).start + 100;
      sc.channel.slip_dir  = 1;
      sc.rx_cfg.slip_guard = 2;
      sc.build();
      $display("test: N_data %0d, slip of +1 at sample %0d of superframe 1", sc.n_data,
               sc.channel.slip_at - sf[1].start);
      model_report_in_sync_slot(sc, sf[2]);
      if (sc.expect_sf[2] != EXPECT_ALL || sc.expect_sf[3] != EXPECT_ALL)
        $fatal(1, "model does not deliver superframes 2 and 3 whole");

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc);
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      slips = model_slips(sc);
      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", slips, slips);
      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_SYNC_FOUND, "SYNC_FOUND", 4, 4);
      amr_tb_scenario_checks::framed_count(env);
      amr_tb_scenario_checks::no_untagged_errors(env);
      void'(amr_tb_scenario_checks::llr_calibration(env));
      void'(amr_tb_scenario_checks::placement(env));
      report_in_sync_slot(env, sf[2]);
      none_erased(env, 2);
    endtask

    // The model's first slip report of superframe 1 must take effect after
    // superframe 2's sync slot is created and before its pair is
    static function void model_report_in_sync_slot(amr_tb_scenario sc, amr_model_superframe next);
      longint sync_cycle = amr_model_rx::cycle_of(sc.rx.place[next.sym[0]].start);
      longint pair_cycle = amr_model_rx::cycle_of(sc.rx.place[next.sym[1]].start);
      foreach (sc.rx.published[i]) begin
        amr_model_timing u = sc.rx.published[i];
        if (u.slip == 0 || u.sf_index != 1) continue;
        $display("test: model's slip report %0d cycles after the sync slot of superframe 2",
                 u.at + 4 - sync_cycle);
        if (u.at + 4 <= sync_cycle || u.at + 4 > pair_cycle)
          $fatal(1, "model's slip report outside the sync slot of superframe 2");
        return;
      end
      $fatal(1, "model reports no slip in superframe 1");
    endfunction

    // Slip moves of the model's schedule, the epoch of its last slot
    static function int model_slips(amr_tb_scenario sc);
      amr_model_superframe last = sc.stream.sf[sc.stream.sf.size()-1];
      return sc.rx.place[last.sym[last.sym.size()-1]].epoch;
    endfunction

    // The design's first slip report of superframe 1 must reach the frame
    // controller inside superframe 2's sync slot, before its report
    static function void report_in_sync_slot(amr_tb_env env, amr_model_superframe next);
      longint sync_cycle = env.driver.cycle_of(next.start);
      int     first_seq = -1;
      foreach (amr_tb_timing_log::eq[i]) begin
        amr_tb_eq_mark e = amr_tb_timing_log::eq[i];
        if (first_seq < 0) first_seq = e.sf_seq;
        if (((e.sf_seq - first_seq) & 8'hFF) != 1 || e.slip == 0) continue;
        $display("test: slip of %s %0d reported at cycle %0d, %0d cycles into the next sync slot",
                 e.slot_type.name(), e.data_index, e.cycle, e.cycle - sync_cycle);
        if (e.cycle < sync_cycle || e.cycle > sync_cycle + SLOT_CYCLES + REPORT_LATEST)
          env.sb.fail("the slip of superframe 1 is not reported inside the next sync slot");
        return;
      end
      env.sb.fail("no slip reported in superframe 1");
    endfunction

    // Every packet of a superframe leaves unerased
    static function void none_erased(amr_tb_env env, int index);
      int first_seq = -1, erased = 0, seen = 0;
      foreach (amr_tb_timing_log::packets[i]) begin
        amr_tb_llr_packet p = amr_tb_timing_log::packets[i];
        if (first_seq < 0) first_seq = p.sf_seq;
        if (((p.sf_seq - first_seq) & 8'hFF) != index) continue;
        seen++;
        erased += p.sym_erased;
      end
      $display("test: superframe %0d, %0d packets, %0d erased", index, seen, erased);
      if (erased != 0)
        env.sb.fail($sformatf("superframe %0d: %0d of %0d packets erased", index, erased, seen));
    endfunction
  endclass
endpackage
