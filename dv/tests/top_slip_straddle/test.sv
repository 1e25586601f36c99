// ============================================================================
// test.sv : one-sample slip inside a data symbol's FFT window
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int N_DATA = 40;
  localparam int SUPERFRAMES = 3;
  localparam int SLIPPED = 1;

  // Least coarse pilot slope, against the slip's sign, that the window
  // holding the slip must show in the model, 20 units beyond the bound.
  // The discontinuity spreads the data tones over the pilots, so the slope
  // of that window depends on the data. About one draw in 30 passes it
  // with the slip of the odd seeds, and far fewer with that of the even
  // ones. The seeds file lists seeds whose first draw passes it.
  localparam real WRONG_SLOPE_MIN = 340.0;

  // Data symbols that a single slip may erase, from the one whose window
  // holds it to the window move
  localparam int ERASED_MIN = 5;
  localparam int ERASED_MAX = 9;

  // Draws tried before the test gives up
  localparam int DRAWS_MAX = 200;

  class amr_test;
    // QPSK at 35 dB SNR. Odd seeds take an offset of 2.352 and put a slip
    // of +1 1,724 samples into the slot of data symbol 8 of superframe 1,
    // so that 564 samples of that symbol's window lie after it. Even seeds
    // take 1.485 and put it 1,935 samples into the slot of data symbol 9,
    // which leaves 353 samples after it.
    static task run(amr_tb_env env);
      amr_tb_scenario      sc;
      amr_model_superframe sf                                [$];
      amr_tb_timing_check  tc;
      int                  seed = $get_initial_random_seed();
      int                  symbol = (seed % 2) ? 8 : 9;
      int                  into = (seed % 2) ? 1724 : 1935;
      int                  draw = 0;

      // A draw whose straddled window stays inside the slope bound is
      // replaced by the next, so that the draw of any simulator reaches the
      // checks. Draw k takes the stimulus seed plus k, so draw 0 is the one
      // that the seed has always given.
      sc = slipped_stream(env.seed, seed, symbol, into, sf);
      while (sc.rx.result[SLIPPED].sym[symbol].slope < WRONG_SLOPE_MIN) begin
        $display("test: draw %0d shows a coarse slope of %.0f in the window of data symbol %0d",
                 draw, sc.rx.result[SLIPPED].sym[symbol].slope, symbol);
        if (++draw == DRAWS_MAX)
          $fatal(
              1,
              "none of %0d draws shows a coarse slope beyond %.0f in the window of data symbol %0d",
              DRAWS_MAX,
              WRONG_SLOPE_MIN,
              symbol
          );
        sc = slipped_stream(env.seed + longint'(draw), seed, symbol, into, sf);
      end
      $display("test: draw %0d, stimulus seed %0d, shows a coarse slope of %.0f", draw,
               env.seed + longint'(draw), sc.rx.result[SLIPPED].sym[symbol].slope);
      model_slips(sc);

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc);
      amr_tb_scenario_checks::play_counting_losses(env, 0);
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_SLIP, "SLIP", 1, 1);
      void'(amr_tb_scenario_checks::llr_calibration(env, .confident_check(1)));
      tc = new(sc);
      tc.error_limit += 1.0;
      tc.run();
      $display("%s", tc.summary());
      foreach (tc.failures[i]) env.sb.fail(tc.failures[i]);
      if (tc.moves_up != 1 || tc.moves_down != 0)
        env.sb.fail(
            $sformatf(
            "%0d window moves up and %0d down for one slip of +1", tc.moves_up, tc.moves_down));
      reported_slips(env);
      erased_run(env, symbol);
    endtask

    // Three superframes of one draw with the slip in place, run on the
    // model
    static function amr_tb_scenario slipped_stream(longint unsigned stimulus_seed, int seed,
                                                   int symbol, int into,
                                                   ref amr_model_superframe sf[$]);
      amr_tb_scenario sc = new(stimulus_seed);
      longint         window_end;

      sc.n_data = N_DATA;
      if (!sc.imp.randomize() with {
            snr_db == 35;
            n_echo <= 1;
            irr_decidb >= 150;
            pn_linewidth_hz <= 100;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      sc.channel.eps = (seed % 2) ? 2.352 : 1.485;
      sf.delete();
      for (int i = 0; i < SUPERFRAMES; i++) sf.push_back(sc.add_sf(MOD_QPSK));
      sc.channel.slip_at   = sf[SLIPPED].data_symbol(symbol).start + into;
      sc.channel.slip_dir  = 1;

      // The model decides the slip of the window that holds it by the rule
      // of the coarse slope, which gives it the wrong sign here. Its
      // erasures over the next 25 slots are therefore left out of the
      // comparison, and the soft bits there are judged against the bits
      // sent.
      sc.rx_cfg.slip_guard = 25;
      sc.build();

      // The window of the slipped symbol must hold samples from both sides
      // of the slip, or the run tests nothing
      window_end = sc.rx.win_start(sf[SLIPPED].data_symbol(symbol)) + N_FFT;
      $display(
          "test: slip of +1 %0d samples into the slot of data symbol %0d, %0d samples of its window after it",
          into, symbol, window_end - sc.channel.slip_at);
      if (window_end - sc.channel.slip_at < 256 || window_end - sc.channel.slip_at > N_FFT - 256)
        $fatal(1, "the window of data symbol %0d does not straddle the slip", symbol);
      return sc;
    endfunction

    // The model's slip reports, printed because the rule for a window that
    // straddles a slip decides them
    static function void model_slips(amr_tb_scenario sc);
      foreach (sc.rx.result[SLIPPED].sym[j]) begin
        amr_model_sym_result r = sc.rx.result[SLIPPED].sym[j];
        if (r.slip != 0 || r.erased)
          $display(
              "test: model data symbol %0d, slope %.0f, fine %.3f, slip %0d, erased %0d",
              j,
              r.slope,
              r.fine,
              r.slip,
              r.erased
          );
      end
    endfunction

    // The equalizer reports exactly one slip, of +1
    static function void reported_slips(amr_tb_env env);
      int reports = 0;
      foreach (amr_tb_timing_log::eq[i]) begin
        amr_tb_eq_mark e = amr_tb_timing_log::eq[i];
        if (e.slip == 0) continue;
        reports++;
        $display("test: slip of %0d reported for %s %0d (sf_seq %0d) at cycle %0d, slope %0d",
                 e.slip, e.slot_type.name(), e.data_index, e.sf_seq, e.cycle, e.slope);
        if (e.slip != 1)
          env.sb.fail($sformatf(
                      "slip of %0d reported for %s %0d (sf_seq %0d)",
                      e.slip,
                      e.slot_type.name(),
                      e.data_index,
                      e.sf_seq
                      ));
      end
      if (reports != 1) env.sb.fail($sformatf("%0d slips reported for one slip of +1", reports));
    endfunction

    // The erased data symbols of the slipped superframe form one run that
    // begins at the slipped symbol or the one after it and holds 5 to 9
    // symbols
    static function void erased_run(amr_tb_env env, int symbol);
      int first_seq = -1;
      int first = -1;
      int last = -1;
      int count = 0;
      foreach (amr_tb_timing_log::packets[i]) begin
        amr_tb_llr_packet p = amr_tb_timing_log::packets[i];
        if (first_seq < 0) first_seq = p.sf_seq;
        if (((p.sf_seq - first_seq) & 8'hFF) != SLIPPED || !p.sym_erased) continue;
        if (first < 0) first = p.data_index;
        last = p.data_index;
        count++;
      end
      $display("test: data symbols %0d to %0d of superframe %0d leave erased, %0d in all", first,
               last, SLIPPED, count);
      if (count < ERASED_MIN || count > ERASED_MAX || last - first + 1 != count ||
          first < symbol || first > symbol + 1)
        env.sb.fail($sformatf(
                    "data symbols %0d to %0d of superframe %0d leave erased, %0d in all, for one slip in data symbol %0d",
                    first,
                    last,
                    SLIPPED,
                    count,
                    symbol
                    ));
    endfunction
  endclass
endpackage
