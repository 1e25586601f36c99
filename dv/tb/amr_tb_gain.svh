// ============================================================================
// amr_tb_gain.svh : gain-step scenarios and their checks at the ports
// ============================================================================

class amr_tb_gain_checks;

  // ==========================================================================
  // Timing and levels
  // ==========================================================================

  localparam int BLOCK_BEATS = 256;
  localparam int FIGURE_SLACK = 16;
  localparam int REPORT_LATENCY = 44;
  localparam int REPORT_BLOCK = 576;
  localparam int SLOT_SLACK = 12;
  localparam int PAIR_WINDOW = 62;
  localparam int SYNC_LEAD = 36;
  localparam int MARK_LATENCY = 101;
  localparam int MARK_SLACK = 32;
  localparam int GAIN_LOW = 64;
  localparam int GAIN_HIGH = 516;
  localparam int GAIN_SETTLE = 1024;
  localparam int EVENT_GAIN_STEP = 1;

  // ==========================================================================
  // Stream positions
  // ==========================================================================

  static function longint cycle_of(amr_tb_env env, longint sample);
    return env.driver.cycle_of(sample);
  endfunction

  // Gain of the radio in force on the beat of a cycle
  static function real gain_db_at(amr_tb_env env, longint cycle);
    real g = 0.0;
    foreach (env.radio.step_cycle[k]) if (env.radio.step_cycle[k] <= cycle) g = env.radio.step_gain_db[k];
    return g;
  endfunction

  // Superframe whose slots hold a sample, or -1
  static function int sf_at(amr_tb_env env, longint sample);
    foreach (env.sc.stream.sf[i]) begin
      amr_model_superframe sf = env.sc.stream.sf[i];
      if (sample >= sf.start && sample < sf.start + sf.samples()) return i;
    end
    return -1;
  endfunction

  // Slot of a superframe that holds a sample, with the sample's offset in it
  static function amr_model_symbol slot_at(amr_model_superframe sf, longint sample,
                                           output longint offset);
    foreach (sf.sym[j])
    if (sample >= sf.sym[j].start && sample < sf.sym[j].start + longint'(sf.sym[j].n_slots) * N_SLOT) begin
      offset = sample - sf.sym[j].start;
      return sf.sym[j];
    end
    offset = -1;
    return null;
  endfunction

  static function string where(amr_tb_env env, longint cycle);
    longint          sample = env.driver.sample_at(cycle);
    int              i = sf_at(env, sample);
    amr_model_symbol s;
    longint          offset;
    if (i < 0) return "outside the superframes";
    s = slot_at(env.sc.stream.sf[i], sample, offset);
    return $sformatf("superframe %0d %s %0d, cycle %0d of the slot", i, s.kind.name(),
                     (s.kind == KIND_DATA) ? s.data_index : 0, offset / LANES);
  endfunction

  // A superframe counts as entered locked when the one before it left whole
  static function bit locked_at_sync(amr_tb_env env, int i);
    return i > 0 && env.delivered_whole(i - 1);
  endfunction

  // The design scheduled a superframe's preamble pair when the slot
  // monitor saw its marker, issued 96 cycles after the slot's nominal start
  // on the conditioned stream
  static function bit pair_scheduled(amr_tb_env env, int i);
    longint expected = cycle_of(env, env.sc.stream.sf[i].sym[1].start) + MARK_LATENCY;
    foreach (amr_tb_timing_log::marks[m]) begin
      amr_tb_slot_mark mark = amr_tb_timing_log::marks[m];
      if (mark.slot_type == SLOT_PAIR && !mark.midamble &&
          mark.cycle >= expected - MARK_SLACK && mark.cycle <= expected + MARK_SLACK)
        return 1;
    end
    return 0;
  endfunction

  static function bit in_data_slot(amr_tb_env env, longint cycle);
    foreach (env.sc.stream.sf[i])
    foreach (env.sc.stream.sf[i].sym[j]) begin
      amr_model_symbol s = env.sc.stream.sf[i].sym[j];
      longint          first = cycle_of(env, s.start);
      if (s.kind == KIND_DATA && cycle >= first && cycle < first + SLOT_CYCLES + SLOT_SLACK) return 1;
    end
    return 0;
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================

  // Power figure of the 256 beats that end with the beat of a cycle, from
  // the codes that were driven, in units of 2,048 code^2
  static function real power_figure(amr_tb_env env, longint last);
    real    sum = 0.0;
    longint first = env.driver.sample_at(last - BLOCK_BEATS + 1);
    for (longint n = first; n < first + BLOCK_BEATS * LANES; n++)
    if (n >= 0 && n < env.sc.stream.length)
      sum += real'(env.sc.stream.adc_i[n]) ** 2 + real'(env.sc.stream.adc_q[n]) ** 2;
    sum /= 4194304.0;
    return (sum > 4095.0) ? 4095.0 : sum;
  endfunction

  // Direction against the power figure of a block that ended just before
  // the request, settle time and one count per acknowledge. The block
  // boundaries are not seen at the ports, so any block ending up to
  // FIGURE_SLACK cycles before the request may explain it.
  static task request_rules(amr_tb_env env, int low = GAIN_LOW, int high = GAIN_HIGH,
                            int settle = GAIN_SETTLE);
    logic [31:0] counted;

    foreach (env.radio.request_cycle[r]) begin
      longint request = env.radio.request_cycle[r];
      bit     down = env.radio.request_down[r];
      bit     explained = 0;
      real    least = 1.0e9, most = -1.0;
      for (longint last = request - 1 - FIGURE_SLACK; last < request; last++) begin
        real p = power_figure(env, last);
        if (p < least) least = p;
        if (p > most) most = p;
        if (down ? p > high : p < low) explained = 1;
      end
      $display("gain step %0d: %s requested at cycle %0d in %s, power figure %.1f to %.1f, lands %0d cycles later, gain %.1f dB",
               r, down ? "down" : "up", request, where(env, request), least, most,
               (r < env.radio.step_cycle.size()) ? env.radio.step_cycle[r] - request : -1,
               (r < env.radio.step_gain_db.size()) ? env.radio.step_gain_db[r] : 0.0);
      if (!explained)
        env.sb.fail($sformatf(
                    "gain step %s requested at cycle %0d with a power figure of %.1f to %.1f, levels %0d and %0d",
                    down ? "down" : "up",
                    request,
                    least,
                    most,
                    low,
                    high
                    ));
      if (r > 0 && request - env.radio.step_cycle[r-1] < settle + BLOCK_BEATS)
        env.sb.fail($sformatf(
                    "gain step requested at cycle %0d, %0d cycles after the step before it",
                    request,
                    request - env.radio.step_cycle[r-1]
                    ));
    end

    // Steps go on after the stream, so the count is bounded by the
    // acknowledges before and after the read
    begin
      longint read_from = env.clock.cycle;
      int     low = 0, high = 0;
      env.apb.read(count_addr(EVENT_GAIN_STEP), counted);
      foreach (env.radio.step_cycle[k]) begin
        low  += env.radio.step_cycle[k] < read_from;
        high += env.radio.step_cycle[k] <= env.clock.cycle;
      end
      if (counted < low || counted > high)
        env.sb.fail($sformatf("GAIN_STEP counts %0d, %0d to %0d steps acknowledged", counted, low,
                              high));
    end
  endtask

  // A sync report blocks requests for 576 cycles, and a superframe held
  // in lock raises them only inside DATA slots. Reports are not seen at the
  // ports, so the report of a superframe the design delivered from is
  // placed at its sync end plus the conditioning and the detector latency.
  static function void allow_rules(amr_tb_env env);
    foreach (env.sc.stream.sf[i]) begin
      amr_model_superframe sf = env.sc.stream.sf[i];
      longint report, held_from, held_to;
      if (!env.sb.delivered.exists(i)) continue;
      report    = cycle_of(env, sf.sym[1].start) + REPORT_LATENCY;
      held_from = locked_at_sync(env, i) ? cycle_of(env, sf.start) : report;
      held_to   = env.delivered_whole(i) ? cycle_of(env, sf.start + sf.samples()) : report + REPORT_BLOCK;
      foreach (env.radio.request_cycle[r]) begin
        longint request = env.radio.request_cycle[r];
        if (request > report + 2 && request <= report + REPORT_BLOCK)
          env.sb.fail($sformatf(
                      "gain step requested %0d cycles after the sync report of superframe %0d",
                      request - report,
                      i
                      ));
        else if (request >= held_from && request < held_to && !in_data_slot(env, request))
          env.sb.fail($sformatf("gain step requested in %s while locked", where(env, request)));
      end
    end
  endfunction

  // ==========================================================================
  // Landings
  // ==========================================================================

  // No step lands in a pair's windows or, while locked, in the sync-slot
  // DC window. The preamble pair of an acquisition from SEARCH is the
  // exception. A step there was requested before the sync report, and the
  // conditioning compensates it, so it is only reported and the
  // scoreboard checks the pair's level through the model. Such an
  // acquisition is found by the pair's marker and not by what it
  // delivered.
  static function void landing_rules(amr_tb_env env);
    foreach (env.radio.step_cycle[k]) begin
      longint step = env.radio.step_cycle[k];
      foreach (env.sc.stream.sf[i]) begin
        amr_model_superframe sf = env.sc.stream.sf[i];
        bit                  locked = locked_at_sync(env, i);
        bit                  delivered = env.sb.delivered.exists(i);
        bit                  acquiring = !locked && pair_scheduled(env, i);
        longint              dc_first;
        if (!delivered && !acquiring) continue;
        foreach (sf.sym[j]) begin
          longint first;
          if (sf.sym[j].kind != KIND_PAIR || !delivered && sf.sym[j].midamble) continue;
          first = cycle_of(env, sf.sym[j].start);
          if (step < first + PAIR_WINDOW || step >= first + 2 * SLOT_CYCLES) continue;
          if (!locked && !sf.sym[j].midamble)
            $display("gain step lands %0d cycles into the preamble pair of superframe %0d, acquiring from SEARCH",
                     step - first, i);
          else
            env.sb.fail($sformatf(
                        "gain step lands %0d cycles into the %s pair of superframe %0d, %s",
                        step - first,
                        sf.sym[j].midamble ? "midamble" : "preamble",
                        i,
                        locked ? "locked" : "acquiring from SEARCH"
                        ));
        end
        dc_first = cycle_of(env, env.sc.rx.result[i].dc_first);
        if (locked && step >= dc_first && step < dc_first + 1792 / LANES)
          env.sb.fail($sformatf(
                      "gain step lands %0d cycles into the sync-slot DC window of superframe %0d while locked",
                      step - dc_first,
                      i
                      ));
      end
    end
  endfunction

  // ==========================================================================
  // Symbols after a change of level
  // ==========================================================================

  // Sample positions where the level at the converter changed, from the
  // channel and from every step
  static function void changes(amr_tb_env env, ref longint at[$]);
    at.delete();
    if (env.sc.channel.level_from >= 0) at.push_back(env.sc.channel.level_from);
    foreach (env.radio.step_cycle[k]) at.push_back(env.driver.sample_at(env.radio.step_cycle[k]));
  endfunction

  // A data symbol is touched when its window, or the CE or midamble it is
  // equalized with, lies after a change in the same superframe. It must
  // leave erased or with no confident sign against the bits sent, and its
  // wrong signs must stay within what its magnitudes predict.
  static function bit touched(amr_tb_env env, int sf_index, int data_index);
    amr_model_superframe sf = env.sc.stream.sf[sf_index];
    amr_model_symbol     s = sf.data_symbol(data_index);
    longint              at[$];
    longint              window_end = s.start + N_SLOT - env.sc.rx_cfg.backoff;
    changes(env, at);
    foreach (at[c]) if (at[c] >= sf.start && at[c] < window_end) return 1;
    return 0;
  endfunction

  static function void touched_symbols(amr_tb_env env, int margin = 8, real limit = 4.0,
                                       int allowance = 20);
    int  erased = 0, unerased = 0, wrong = 0, confident = 0;
    real predicted = 0.0;
    foreach (amr_tb_timing_log::packets[i]) begin
      amr_tb_llr_packet p = amr_tb_timing_log::packets[i];
      amr_model_symbol  s;
      int               sf;
      if (p.truncated || !env.sb.seq_to_sf.exists(p.sf_seq)) continue;
      sf = env.sb.seq_to_sf[p.sf_seq];
      if (p.data_index >= env.sc.rx.result[sf].sym.size() || !touched(env, sf, p.data_index)) continue;
      if (p.sym_erased) begin
        erased++;
        continue;
      end
      unerased++;
      s = env.sc.stream.sf[sf].data_symbol(p.data_index);
      begin
        int  symbol_wrong = 0, symbol_confident = 0, nearest = K_MAX, farthest = 0;
        real symbol_predicted = 0.0;
        int  m = amr_model_seq::bits_of(p.modulation);
        foreach (s.bits[j]) begin
          int v = p.llr[j];
          bit against = s.bits[j] ? v > 0 : v < 0;
          int k;
          if (v == amr_tb_llr_packet::ERASED || v == 0) continue;
          symbol_predicted += wrong_sign_odds(v);
          if (!against) continue;
          symbol_wrong++;
          k = amr_model_seq::data_k[j/m];
          if ((k < 0 ? -k : k) < nearest) nearest = (k < 0) ? -k : k;
          if ((k < 0 ? -k : k) > farthest) farthest = (k < 0) ? -k : k;
          if (r_abs(v) > margin && symbol_confident++ == 0 && confident == 0)
            env.sb.fail($sformatf(
                        "superframe %0d symbol %0d, touched by a change of level, leaves LLR %0d at %0d against the bit sent",
                        sf,
                        p.data_index,
                        j,
                        v
                        ));
        end
        $display(
            "touched symbol: superframe %0d symbol %0d, pilot EVM %.3f in the model, %0d signs against the bits sent (%0d confident, |k| %0d to %0d), %.1f predicted",
            sf, p.data_index, env.sc.rx.result[sf].sym[p.data_index].pilot_evm, symbol_wrong,
            symbol_confident, nearest, farthest, symbol_predicted);
        wrong += symbol_wrong;
        confident += symbol_confident;
        predicted += symbol_predicted;
      end
    end
    $display(
        "touched symbols: %0d erased, %0d unerased with %0d signs against the bits sent, %.1f predicted, %0d confident",
        erased, unerased, wrong, predicted, confident);
    if (wrong > limit * predicted + allowance)
      env.sb.fail($sformatf(
                  "touched symbols carry %0d signs against the bits sent where their magnitudes predict %.1f",
                  wrong,
                  predicted
                  ));
  endfunction

  // The first superframe after the last change that no change touches,
  // from its sync slot's DC window to its end, leaves whole
  static function void intact_after_changes(amr_tb_env env);
    longint at[$];
    longint last = -1;
    changes(env, at);
    foreach (at[c]) if (at[c] > last && sf_at(env, at[c]) >= 0) last = at[c];
    foreach (env.sc.stream.sf[i]) begin
      amr_model_superframe sf = env.sc.stream.sf[i];
      bit                  clean = 1;
      if (sf.start + sf.samples() <= last) continue;
      foreach (at[c]) if (at[c] >= sf.start + SYNC_LEAD * LANES && at[c] < sf.start + sf.samples()) clean = 0;
      if (!clean) continue;
      $display("first intact superframe after the changes: %0d, %0d of %0d data symbols delivered", i,
               env.sb.delivered.exists(i) ? env.sb.delivered[i].size() : 0, sf.n_data);
      if (!env.delivered_whole(i))
        env.sb.fail($sformatf("superframe %0d, the first intact one after the changes, not delivered whole", i));
      return;
    end
    env.sb.fail("no intact superframe after the changes");
  endfunction

  // Steps whose request rose inside a range of superframes, by direction
  static function void step_counts(amr_tb_env env, int first_sf, int last_sf, output int up,
                                   output int down);
    longint from = cycle_of(env, env.sc.stream.sf[first_sf].start);
    amr_model_superframe last = env.sc.stream.sf[last_sf];
    longint to = cycle_of(env, last.start + last.samples());
    up = 0;
    down = 0;
    foreach (env.radio.request_cycle[r])
    if (env.radio.request_cycle[r] >= from && env.radio.request_cycle[r] < to) begin
      if (env.radio.request_down[r]) down++;
      else up++;
    end
  endfunction

  static task all_rules(amr_tb_env env);
    request_rules(env);
    allow_rules(env);
    landing_rules(env);
    touched_symbols(env);
    intact_after_changes(env);
  endtask

  // ==========================================================================
  // Sync-slot steps while searching
  // ==========================================================================

  // A step inside the DC window of a superframe acquired from SEARCH biases
  // that superframe's DC estimate. The error is taken against the offset
  // at the converter under the gain in force at the pair, and the EVM near
  // DC of that superframe is reported by its own group.
  static function int sync_slot_steps(amr_tb_env env);
    int hits = 0;
    foreach (env.sc.stream.sf[i]) begin
      amr_model_superframe sf = env.sc.stream.sf[i];
      amr_model_sf_result  res = env.sc.rx.result[i];
      longint              dc_first = cycle_of(env, res.dc_first);
      if (locked_at_sync(env, i)) continue;
      foreach (env.radio.step_cycle[k]) begin
        longint step = env.radio.step_cycle[k];
        real    g;
        cplx_r  truth;
        if (step < dc_first || step >= dc_first + 1792 / LANES) continue;
        g = $pow(10.0, gain_db_at(env, cycle_of(env, sf.sym[1].start)) / 20.0);
        truth = c_scale(env.sc.channel.dc, g);
        hits++;
        $display(
            "sync-slot step: superframe %0d, step %0d lands %0d of 224 cycles into the DC window, DC estimate (%.2f, %.2f), offset at the converter (%.2f, %.2f), error %.2f codes, %0d of %0d data symbols delivered",
            i, k, step - dc_first, res.dc.re, res.dc.im, truth.re, truth.im,
            $sqrt(c_abs2(c_sub(res.dc, truth))),
            env.sb.delivered.exists(i) ? env.sb.delivered[i].size() : 0, sf.n_data);
        void'(env.evm.add_group($sformatf("superframe %0d, sync-slot step", i), i, i));
      end
    end
    return hits;
  endfunction
endclass

// ============================================================================
// Scenarios
// ============================================================================

class amr_tb_gain_scenarios;

  // Impairments drawn from the scenario's own generator rather than by
  // randomize(), so that +ENV_SEED repeats a run in either simulator. The
  // converter offset of each rail lies within dc_max codes.
  static function void own_impairments(amr_tb_scenario sc, int dc_max);
    sc.imp.eps_milli = int'(sc.rng.range(0, 8900)) - 4450;
    sc.imp.psi_percent = int'(sc.rng.range(0, 180)) - 90;
    sc.imp.irr_decidb = sc.rng.range(200, 244);
    sc.imp.n_echo = sc.rng.range(0, 1);
    sc.imp.echo_delay[0] = sc.rng.range(1, 48);
    sc.imp.echo_milli_re[0] = int'(sc.rng.range(0, 600)) - 300;
    sc.imp.echo_milli_im[0] = int'(sc.rng.range(0, 600)) - 300;
    sc.imp.dc_re = int'(sc.rng.range(0, 2 * dc_max)) - dc_max;
    sc.imp.dc_im = int'(sc.rng.range(0, 2 * dc_max)) - dc_max;
    sc.imp.snr_db = 35;
    sc.imp.pn_linewidth_hz = sc.rng.range(0, 500);
    sc.imp.apply(sc.channel);
    $display("test: impairments %s", sc.imp.describe());
  endfunction

  // Four 16-QAM superframes of N_data 24. The level at the converter
  // changes by level_db inside data symbol 12 of superframe 1, which leaves
  // 12 symbols after it, fewer than the EVM-loss count. Steps are enabled
  // during superframe 0 and take effect at the boundary of superframe 1, so
  // every step is taken while locked.
  static task level_change_locked(amr_tb_env env, real level_db, int ups, int downs);
    amr_tb_scenario      sc = new(env.seed);
    amr_model_superframe sf                 [$];
    int                  up;
    int                  down;

    sc.n_data = 24;
    if (!sc.imp.randomize() with {
          snr_db == 35;
          n_echo <= 1;
        })
      $fatal(1, "impairment constraints failed");
    sc.imp.apply(sc.channel);
    for (int i = 0; i < 4; i++) sf.push_back(sc.add_sf(MOD_QAM16));
    sc.channel.level_from = sf[1].data_symbol(12).start + sc.rng.range(0, N_SLOT - 1);
    sc.channel.level_db = level_db;
    sc.model_after_play = 1;
    sc.build();
    $display("test: level changes by %.1f dB at sample %0d", level_db, sc.channel.level_from);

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

    amr_tb_gain_checks::all_rules(env);
    amr_tb_scenario_checks::framed_count(env);
    void'(amr_tb_scenario_checks::llr_calibration(env));
    amr_tb_gain_checks::step_counts(env, 0, sf.size() - 1, up, down);
    $display("gain steps inside the superframes: %0d up, %0d down", up, down);
    if (up != ups || down != downs)
      env.sb.fail($sformatf("%0d steps up and %0d down inside the superframes, expected %0d and %0d",
                            up, down, ups, downs));
  endtask

  // Six 16-QAM superframes of N_data 8 after a lead-in of drawn length,
  // with steps on from reset. The noise of the lead-in raises the gain,
  // and the level at the converter changes by level_db at a drawn sample
  // from two slots before the first sync to the end of its pair, so that
  // steps fall around the first acquisitions. An offset of 20 to 40 codes
  // arms the detector on the lead-in, which holds every request there. With
  // dc_max set, the offset is kept within it so that the lead-in leaves the
  // detector unarmed and raises steps while the receiver searches.
  static task level_change_search(amr_tb_env env, real level_db, int dc_max = -1);
    amr_tb_scenario      sc = new(env.seed);
    amr_model_superframe sf                 [$];
    int                  hits;
    bit                  drawn;

    sc.n_data = 8;
    sc.lead_in = 4 * N_SLOT + LANES * sc.rng.range(0, 2 * N_SLOT / LANES);
    if (dc_max < 0)
      drawn = sc.imp.randomize() with {
        snr_db == 35;
        n_echo <= 1;
        dc_re inside {[20 : 40]};
        dc_im inside {[-40 : -20]};
      };
    else
      drawn = sc.imp.randomize() with {
        snr_db == 35;
        n_echo <= 1;
        dc_re inside {[-dc_max : dc_max]};
        dc_im inside {[-dc_max : dc_max]};
      };
    if (!drawn) $fatal(1, "impairment constraints failed");
    sc.imp.apply(sc.channel);
    for (int i = 0; i < 6; i++) sf.push_back(sc.add_sf(MOD_QAM16, EXPECT_ANY));
    sc.channel.level_from = sf[0].start - 2 * N_SLOT + sc.rng.range(0, 5 * N_SLOT - 1);
    sc.channel.level_db = level_db;
    sc.model_after_play = 1;
    sc.build();
    $display("test: lead-in of %0d samples, level changes by %.1f dB at sample %0d", sc.lead_in,
             level_db, sc.channel.level_from);

    env.start(sc);
    env.close_gain_loop();
    env.gain_steps = 1;
    env.allow_cut_superframe();
    amr_tb_timing_log::keep_packets = 1;
    env.power_on_reset();
    env.configure();
    env.play();
    env.drain();

    amr_tb_gain_checks::all_rules(env);
    void'(env.evm.add_group("all superframes", 0, sf.size() - 1));
    hits = amr_tb_gain_checks::sync_slot_steps(env);
    $display("sync-slot steps while searching: %0d", hits);
  endtask
endclass
