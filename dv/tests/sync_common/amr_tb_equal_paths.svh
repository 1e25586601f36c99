// ============================================================================
// amr_tb_equal_paths.svh : superframes over two paths of equal level
// ============================================================================

class amr_tb_equal_paths;
  localparam int STREAM_CYCLE = 24;
  localparam int LEAD_CYCLES = 400;
  localparam int AFTER_REPORT = 200;
  localparam logic [31:0] LIMITS_HOLDOVER_1 = 32'h0000_1031;
  localparam real COARSE_BUDGET = 0.25;

  // State expected where each sync slot ends, before its report
  static ctrl_state_e expected[$];

  // ==========================================================================
  // Channel
  // ==========================================================================

  // With fixed set, the paths and offset of top_sync_equal_paths seed 1.
  // Otherwise two paths 96 to 160 samples apart within 2 % of each other
  // in amplitude, at any relative phase and carrier offset.
  static function void channel(amr_tb_scenario sc, bit fixed);
    int    delays[$];
    cplx_r gains [$];
    real   level;
    real   phase;

    sc.imp.eps_milli       = 0;
    sc.imp.psi_percent     = 0;
    sc.imp.irr_decidb      = 250;
    sc.imp.n_echo          = 0;
    sc.imp.dc_re           = 0;
    sc.imp.dc_im           = 0;
    sc.imp.snr_db          = 35;
    sc.imp.pn_linewidth_hz = 0;
    sc.imp.apply(sc.channel);

    if (fixed) begin
      sc.channel.eps = -0.8186;
      delays = '{0, 131};
      gains.push_back(c_make(0.3148, -0.9365));
    end else begin
      sc.channel.eps = -4.45 + 8.9 * sc.rng.uniform();
      level = 0.98 + 0.04 * sc.rng.uniform();
      phase = 2.0 * PI * sc.rng.uniform();
      delays = '{0, sc.rng.range(96, 160)};
      gains.push_back(c_scale(c_expj(phase), level));
    end
    gains.push_back(c_make(1.0, 0.0));
    sc.channel.set_taps(delays, gains);
    $display("test: offset %.4f, earlier path (%.4f, %.4f), later path 1.0 %0d samples after it",
             sc.channel.eps, gains[0].re, gains[0].im, delays[1]);
  endfunction

  // Superframes of N_data 6 from BPSK to 16-QAM after 400 cycles of noise,
  // with HOLDOVER_MAX 1 in the model
  static function void setup(amr_tb_scenario sc);
    sc.n_data  = 6;
    sc.lead_in = longint'(LEAD_CYCLES) * LANES;
    sc.rx_cfg.holdover_max = 1;
  endfunction

  static function void add(amr_tb_scenario sc, ctrl_state_e state);
    void'(sc.add_sf(sc.rng.range(MOD_BPSK, MOD_QAM16)));
    expected.push_back(state);
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================

  // Every superframe must be one that the model delivers whole
  static function void model_whole(amr_tb_env env);
    foreach (env.sc.expect_sf[i])
    if (env.sc.expect_sf[i] != EXPECT_ALL)
      env.sb.fail($sformatf("the model does not deliver superframe %0d whole", i));
  endfunction

  // Reset values except N_DATA and HOLDOVER_MAX, and the converter stream
  // from cycle 24
  static task play(amr_tb_env env, int unsigned lock_losses);
    amr_tb_timing_log::keep_packets = 1;
    env.start(env.sc);
    model_whole(env);
    env.power_on_reset();
    env.configure();
    env.write_limits(LIMITS_HOLDOVER_1);

    // The driver starts on the second falling edge after the wait
    if (env.clock.cycle >= STREAM_CYCLE - 2)
      $fatal(1, "configuration ends at cycle %0d, after the stream should start", env.clock.cycle);
    env.clock.wait_until(STREAM_CYCLE - 2);

    // Holdover carries superframes of its own, which take sequence numbers
    if (env.sc.unconfirmed() > 0) env.sb.seq_strict = 0;
    fork
      amr_tb_sync_count::watch(env);
      watch_states(env);
    join_none
    amr_tb_scenario_checks::play_counting_losses(env, lock_losses);
    env.drain();
    $display("test: converter stream started at cycle %0d", env.driver.start_cycle);
    if (env.driver.start_cycle != STREAM_CYCLE)
      env.sb.fail($sformatf("converter stream started at cycle %0d, not %0d",
                            env.driver.start_cycle, STREAM_CYCLE));
  endtask

  // STATUS.STATE and SYNC_FOUND where each sync slot ends at the converter,
  // which is at least 38 cycles before its report, and again 200 cycles
  // later. A sync found in TRACK or HOLDOVER leaves the state in TRACK, and
  // one found in SEARCH in ACQUIRE.
  static task watch_states(amr_tb_env env);
    amr_model_stream st = env.sc.stream;
    logic        [31:0] status;
    int unsigned        found_then;
    int unsigned        found_later;
    ctrl_state_e        state;
    ctrl_state_e        next;

    wait (env.driver.start_cycle >= 0);
    foreach (st.sf[i]) begin
      longint sync_end = env.driver.cycle_of(st.sf[i].start + N_SLOT);

      env.clock.wait_until(sync_end - 4);
      env.apb.read(REG_STATUS, status);
      state = ctrl_state_e'(status[2:0]);
      amr_tb_scenario_checks::count(env, SCN_EVENT_SYNC_FOUND, found_then);

      env.clock.wait_until(sync_end + AFTER_REPORT);
      env.apb.read(REG_STATUS, status);
      next = ctrl_state_e'(status[2:0]);
      amr_tb_scenario_checks::count(env, SCN_EVENT_SYNC_FOUND, found_later);

      $display("test: superframe %0d sync, state %s before the report and %s after, SYNC_FOUND %0d to %0d",
               i, state.name(), next.name(), found_then, found_later);
      if (state != expected[i])
        env.sb.fail($sformatf("superframe %0d: state %s where its sync ends, %s expected", i,
                              state.name(), expected[i].name()));
      if (found_later != found_then + 1)
        env.sb.fail($sformatf("superframe %0d: SYNC_FOUND from %0d to %0d across its report", i,
                              found_then, found_later));
      else if (next != ((expected[i] == ST_SEARCH) ? ST_ACQUIRE : ST_TRACK))
        env.sb.fail($sformatf("superframe %0d: state %s after a sync found in %s", i, next.name(),
                              expected[i].name()));
    end
  endtask

  // ==========================================================================
  // Results
  // ==========================================================================

  static task check(amr_tb_env env);
    int    found;
    int    repeated;
    string line;
    int    superframes = env.sc.stream.sf.size();

    amr_tb_sync_count::tally(found, repeated, line);
    $display("test: reports per preamble %s", line);
    if (amr_tb_sync_count::preambles() != superframes)
      env.sb.fail("SYNC_FOUND not read around every preamble");
    for (int i = 0; i < amr_tb_sync_count::preambles(); i++)
      if (amr_tb_sync_count::reports(i) != 1)
        env.sb.fail($sformatf(
                    "preamble %0d gives %0d sync reports", i, amr_tb_sync_count::reports(i)));
    amr_tb_scenario_checks::expect_count(env, SCN_EVENT_SYNC_FOUND, "SYNC_FOUND", superframes,
                                         superframes);
    coarse_budget(env);

    for (int i = 0; i < superframes; i++) begin
      int delivered = env.sb.delivered.exists(i) ? env.sb.delivered[i].size() : 0;
      $display("test: superframe %0d delivered %0d of %0d", i, delivered, env.sc.n_data);
      if (delivered != env.sc.n_data)
        env.sb.fail($sformatf("superframe %0d delivered %0d of %0d data symbols", i, delivered,
                              env.sc.n_data));
    end
  endtask

  // Over two paths of equal level the model's coarse offset can differ
  // from the detector's by a few 1/256 of a subcarrier, so the two are
  // shown side by side and the detector's value is held to the coarse
  // error budget against the channel's offset.
  static function void coarse_budget(amr_tb_env env);
    int differ = 0;
    foreach (env.sc.rx.result[i]) begin
      amr_model_sf_result res = env.sc.rx.result[i];
      longint             capture;
      int                 found = -1;
      int                 seen;
      int                 model;
      real                error;

      if (!res.acquired || res.est.size() == 0) continue;
      capture = env.driver.cycle_of(env.sc.rx.capture_start(env.sc.stream.sf[i].sym[1]));
      foreach (amr_tb_est_probe::start_cycle[r])
      if (found < 0 && amr_tb_est_probe::start_cycle[r] >= capture - 64 &&
          amr_tb_est_probe::start_cycle[r] <= capture + 256)
        found = r;
      if (found < 0) begin
        env.sb.fail($sformatf("superframe %0d: no estimator start at its pair", i));
        continue;
      end

      seen   = amr_tb_est_probe::start_coarse[found];
      model  = round_int(res.est[0].eps_c * 256.0);
      error  = seen / 256.0 - env.sc.channel.eps;
      differ += seen != model;
      $display("test: superframe %0d coarse offset %0d/256, model %0d/256, error %.4f subcarrier",
               i, seen, model, error);
      if (r_abs(error) > COARSE_BUDGET)
        env.sb.fail($sformatf("superframe %0d: coarse offset %0d/256 is %.4f subcarrier off",
                              i, seen, error));
    end
    $display("test: %0d coarse offsets differ from the model's", differ);
  endfunction
endclass
