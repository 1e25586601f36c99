// ============================================================================
// test.sv : slip in one lock, then a new lock from SEARCH
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int N_DATA = 48;
  localparam int SUPERFRAMES = 4;
  localparam int SLIPPED_SYMBOL = 38;
  localparam int FAILED = 1;
  localparam int ACQUIRED = 2;

  // Longest pause of the far end before superframe 2. At 20 ppm it moves
  // the new lock's start by up to 0.64 sample against the true arrival.
  localparam int PAUSE_CYCLES_MAX = 4000;

  // Distance allowed between a window of the new lock and the position
  // that its CE window and the drift since give it, in samples
  localparam real NEW_LOCK_LIMIT = 1.25;

  // LIMITS with HOLDOVER_MAX 0, HDR_FAIL_MAX 1 and EVM_LOSS_COUNT 16
  localparam logic [31:0] LIMITS_ONE_FAILURE = 32'h0000_1010;

  class amr_test;
    // 64-QAM at 36 dB with the far-end clock 20 ppm fast on odd seeds and
    // slow on even ones. A slip of +1 on seeds 1 and 2, and of -1 on seeds
    // 3 and 4, in the prefix of data symbol 38 of superframe 0 moves the
    // window at slot 49 of the first lock. Superframe 1 carries a header
    // with a wrong CRC, which with HDR_FAIL_MAX 1 gives up the lock 14 slots
    // after the move. The far end pauses for up to 4,000 cycles, and
    // superframe 2 is acquired from SEARCH, where the slot count restarts
    // at 0. The timing reports of the new lock must reach the accumulator
    // from its first slots on, so that its windows follow the drift, and
    // superframes 2 and 3 must leave whole.
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                                  [SUPERFRAMES];
      amr_tb_timing_check  tc;
      int                  seed = $get_initial_random_seed();
      real                 ppm = (seed % 2) ? 20.0 : -20.0;
      int                  dir = ((seed - 1) / 2 % 2) ? -1 : 1;
      longint              pause;

      sc.n_data = N_DATA;
      sc.draw_impairments(36);
      sc.channel.ppm = ppm;
      sc.rx_cfg.hdr_fail_max = 1;
      sf[0] = sc.add_sf(MOD_QAM64);
      sf[FAILED] = sc.add_sf(MOD_QAM64, EXPECT_NONE, 1);
      pause = LANES * sc.rng.range(0, PAUSE_CYCLES_MAX);
      sc.add_gap(pause);
      sf[ACQUIRED] = sc.add_sf(MOD_QAM64);
      sf[3] = sc.add_sf(MOD_QAM64);
      sc.channel.slip_at = sc.stream.rx_pos(sf[0].data_symbol(SLIPPED_SYMBOL).start + 100);
      sc.channel.slip_dir = dir;
      sc.build();
      $display("test: %.0f ppm, slip of %0d at sample %0d, far end paused %0d samples", ppm, dir,
               sc.channel.slip_at, pause);
      model_checks(sc, sf);

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc);
      env.write_limits(LIMITS_ONE_FAILURE);
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", 1, 1);
      amr_tb_scenario_checks::expect_count(env, EVENT_HDR_FAIL, "HDR_FAIL", 1, 1);
      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_SYNC_FOUND, "SYNC_FOUND", SUPERFRAMES,
                                           SUPERFRAMES);
      amr_tb_scenario_checks::framed_count(env);
      amr_tb_scenario_checks::no_untagged_errors(env);
      void'(amr_tb_scenario_checks::llr_calibration(env));
      acquired_pair(env);

      tc = new(sc);
      tc.error_limit += 1.0;
      tc.run();
      $display("%s", tc.summary());
      foreach (tc.failures[i]) env.sb.fail(tc.failures[i]);
      window_errors(env, tc);
      window_moves(env);
    endtask

    // The model must move the window in superframe 0, lose the lock at the
    // failed header and acquire superframe 2 from SEARCH
    static function void model_checks(amr_tb_scenario sc, amr_model_superframe sf[SUPERFRAMES]);
      int moved = -1;
      for (int i = 0; i < N_DATA && moved < 0; i++)
      if (sc.rx.place[sf[0].data_symbol(i)].epoch == 1) moved = i;
      $display("test: model moves the window for the slip at data symbol %0d", moved);
      if (moved < 0) $fatal(1, "model does not move the window in superframe 0");
      if (sc.rx.lock_losses != 1 || sc.rx.late_losses != 0 || !sc.rx.result[FAILED].lock_lost)
        $fatal(
            1,
            "model loses lock %0d times, %0d of them late, superframe %0d lost %0d",
            sc.rx.lock_losses,
            sc.rx.late_losses,
            FAILED,
            sc.rx.result[FAILED].lock_lost
        );
      if (!sc.rx.result[ACQUIRED].lock_first)
        $fatal(1, "model does not acquire superframe %0d from SEARCH", ACQUIRED);
      for (int i = ACQUIRED; i < SUPERFRAMES; i++)
      if (sc.expect_sf[i] != EXPECT_ALL)
        $fatal(1, "model does not deliver superframe %0d whole", i);
    endfunction

    // The pair of superframe 2 starts a lock from SEARCH
    static function void acquired_pair(amr_tb_env env);
      int first_seq = -1;
      foreach (amr_tb_timing_log::marks[i]) begin
        amr_tb_slot_mark m = amr_tb_timing_log::marks[i];
        if (first_seq < 0) first_seq = m.sf_seq;
        if (((m.sf_seq - first_seq) & 8'hFF) != ACQUIRED || m.slot_type != SLOT_PAIR) continue;
        $display("test: pair of superframe %0d with slot_num %0d, lock_first %0d", ACQUIRED,
                 m.slot_num, m.lock_first);
        if (m.slot_num != 0 || !m.lock_first)
          env.sb.fail($sformatf(
                      "pair of superframe %0d with slot_num %0d and lock_first %0d",
                      ACQUIRED,
                      m.slot_num,
                      m.lock_first
                      ));
        return;
      end
      env.sb.fail($sformatf("no pair slot of superframe %0d", ACQUIRED));
    endfunction

    // The new lock cannot see how far its CE window lies from the true
    // arrival, which the sync correction removes later. Each header and data
    // window of the new lock must therefore lie within the usual limit of
    // its CE window's own distance, while the windows of the slipped lock
    // may lie a sample further until the move.
    static function void window_errors(amr_tb_env env, amr_tb_timing_check tc);
      real low[int], high[int], ce[int];
      foreach (tc.judged[i]) begin
        amr_tb_window_error w = tc.judged[i];
        real                drift;
        if (!low.exists(w.sf)) begin
          low[w.sf]  = w.error;
          high[w.sf] = w.error;
        end
        if (w.error < low[w.sf]) low[w.sf] = w.error;
        if (w.error > high[w.sf]) high[w.sf] = w.error;
        if (w.slot_type == SLOT_CE) ce[w.sf] = w.error;
        if (w.sf < ACQUIRED || !ce.exists(w.sf) || !(w.slot_type inside {SLOT_HDR, SLOT_DATA}))
          continue;
        drift = w.error - ce[w.sf];
        if (r_abs(drift) > NEW_LOCK_LIMIT)
          env.sb.fail($sformatf(
                      "%s %0d of superframe %0d: window %.2f samples from the true arrival, %.2f from where its CE window puts it",
                      w.slot_type.name(),
                      w.data_index,
                      w.sf,
                      w.error,
                      drift
                      ));
      end
      foreach (low[s]) begin
        real ce_error = ce.exists(s) ? ce[s] : 0.0;
        $display("test: superframe %0d, windows %.2f to %.2f from the true arrival, CE %.2f", s,
                 low[s], high[s], ce_error);
      end
      for (int s = ACQUIRED; s < SUPERFRAMES; s++)
      if (!ce.exists(s)) env.sb.fail($sformatf("no CE window of superframe %0d was judged", s));
    endfunction

    // Window offsets of the data slots where they change, beside the model's
    static function void window_moves(amr_tb_env env);
      int first_seq = -1;
      int offset[int], model[int];
      foreach (amr_tb_timing_log::marks[i]) begin
        amr_tb_slot_mark m = amr_tb_timing_log::marks[i];
        amr_model_place  pl;
        int              s;
        if (first_seq < 0) first_seq = m.sf_seq;
        s = (m.sf_seq - first_seq) & 8'hFF;
        if (m.slot_type != SLOT_DATA || s >= SUPERFRAMES) continue;
        pl = env.sc.rx.place[env.sc.stream.sf[s].data_symbol(m.data_index)];
        if (offset.exists(s) && offset[s] == m.win_offset && model[s] == pl.win_offset) continue;
        offset[s] = m.win_offset;
        model[s]  = pl.win_offset;
        $display("test: superframe %0d from data symbol %0d (slot %0d), win_offset %0d, model %0d",
                 s, m.data_index, m.slot_num, m.win_offset, pl.win_offset);
      end
    endfunction
  endclass
endpackage
