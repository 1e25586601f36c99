// ============================================================================
// tb.sv : reference model consistency and figures
// ============================================================================

module tb;
  import amr_model_pkg::*;

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic amr_model_superframe make_sf(int n_data, int modulation,
                                                  longint unsigned seed);
    amr_model_superframe sf = new();
    sf.n_data = n_data;
    sf.modulation = modulation;
    sf.far_seq = seed % 256;
    sf.payload_seed = seed;
    return sf;
  endfunction

  function automatic amr_model_rx run_stream(amr_model_channel ch, amr_model_superframe list[$],
                                             bit window = 0, bit smooth_first = 0);
    amr_model_stream st = new(ch);
    amr_model_rx_cfg cfg = new();
    amr_model_rx     rx;
    st.add_gap(3 * N_SLOT);
    foreach (list[i]) st.add(list[i]);
    st.add_gap(N_SLOT);
    st.render();
    cfg.window_enable = window;
    cfg.smooth_first = smooth_first;
    rx = new(st, cfg);
    rx.run();
    return rx;
  endfunction

  // Every LLR sign equal to the sent bit, no erasure but near DC
  function automatic int bit_errors(amr_model_sym_result r);
    int count = 0;
    foreach (r.bits[i])
    if (!r.llr_erased[i] && ((r.llr[i] > 0.0) == r.bits[i] || r.llr[i] == 0.0)) count++;
    return count;
  endfunction

  // ==========================================================================
  // Ideal channel recovers every bit
  // ==========================================================================

  task automatic ideal();
    amr_model_channel    ch = new();
    amr_model_superframe list       [$];
    amr_model_rx         rx;
    for (int mod_code = 0; mod_code <= 5; mod_code++)
      list.push_back(make_sf(2 + mod_code % 2, mod_code, 100 + mod_code));
    rx = run_stream(ch, list);
    foreach (rx.result[i]) begin
      amr_model_sf_result res = rx.result[i];
      if (!res.acquired || !res.header_ok || res.n_data != list[i].n_data || res.modulation != list[i].modulation)
        fail($sformatf(
             "ideal: superframe %0d acquired %0d header %0d n_data %0d modulation %0d",
             i,
             res.acquired,
             res.header_ok,
             res.n_data,
             res.modulation
             ));
      if (res.sym.size() != list[i].n_data)
        fail($sformatf("ideal: superframe %0d gave %0d symbols", i, res.sym.size()));
      foreach (res.sym[j]) begin
        int e = bit_errors(res.sym[j]);
        if (e != 0 || res.sym[j].erased)
          fail($sformatf("ideal: modulation %0d symbol %0d has %0d bit errors", res.modulation, j, e
               ));
      end
      $display("ideal: modulation %0d, %0d symbols, EVM %.1f dB", res.modulation, res.sym.size(),
               res.sym[0].evm_db);
    end
  endtask

  // ==========================================================================
  // Residual image after the model's own correction
  // ==========================================================================

  task automatic image_case(real irr_db, real psi_deg, real eps, int index, bit window = 0);
    amr_model_channel    ch = new();
    amr_model_superframe list       [$];
    amr_model_rx         rx;
    amr_model_est        e;
    real                 image;
    ch.psi_deg = psi_deg;
    if (irr_db == 10.3) ch.eta = 0.15;
    else ch.set_image_rejection(irr_db);
    ch.eps = eps;
    ch.snr_db = 40.0;
    ch.seed = 1000 + index;
    ch.set_taps('{0, 5, 17}, '{c_make(1.0, 0.0), c_make(0.3, -0.2), c_make(-0.1, 0.15)});
    list.push_back(make_sf(1, 0, 200 + index));
    rx = run_stream(ch, list, window);
    e = rx.result[0].est[0];
    image = amr_model_rx::residual_image_db(e, ch.alpha(), ch.beta());
    $display(
        "image: %s IRR %4.1f dB eps %6.2f  eps_hat %8.4f  beta %7.4f%+7.4fj (true %7.4f%+7.4fj)  residual %5.1f dB spread %.4f%s",
        window ? "Hamming" : "plain  ", ch.image_rejection_db(), eps, e.eps_hat, e.beta.re,
        e.beta.im, ch.beta().re, ch.beta().im, image, e.spread,
        e.rejected ? {" rejected:", e.reason} : "");
    if (image < 35.0)
      fail($sformatf("image: residual %.1f dB at IRR %.1f eps %.2f", image, irr_db, eps));
    if (e.rejected)
      fail($sformatf("image: estimate rejected (%s) at IRR %.1f eps %.2f", e.reason, irr_db, eps));
    if (r_abs(e.eps_hat - eps) > 0.01)
      fail($sformatf("image: eps_hat %.4f for %.2f", e.eps_hat, eps));
  endtask

  task automatic images();
    real irr[3] = '{6.0, 10.3, 24.4};
    real psi[3] = '{20.0, 15.0, 3.0};
    real frac[2] = '{0.05, 0.45};
    int index = 0;
    for (int window = 0; window <= 1; window++)
      foreach (irr[i])
        foreach (frac[f])
          for (int q = -4; q <= 4; q += 4) begin
            image_case(irr[i], psi[i], (q < 0) ? q - frac[f] : q + frac[f], index, window);
            index++;
          end
  endtask

  // ==========================================================================
  // Beta-hat error over repeated preambles
  // ==========================================================================

  // Spread of the per-tone ratios at the detector's lowest SNR
  task automatic spread_low_snr();
    amr_model_channel    ch = new();
    amr_model_superframe list        [$];
    amr_model_rx         rx;
    real                 worst = 0.0;
    ch.psi_deg = 20.0;
    ch.set_image_rejection(6.0);
    ch.eps = 0.45;
    ch.snr_db = 10.0;
    ch.seed = 99;
    for (int i = 0; i < 4; i++) list.push_back(make_sf(1, 0, 600 + i));
    rx = run_stream(ch, list);
    foreach (rx.result[i])
      if (rx.result[i].est[0].spread > worst) worst = rx.result[i].est[0].spread;
    $display(
        "spread: 10 dB SNR, 6 dB image, offset 0.45: worst %.4f over %0d preambles, bound %.4f",
        worst, rx.result.size(), rx.cfg.spread_max);
  endtask

  task automatic beta_mse(real snr_db);
    amr_model_channel    ch = new();
    amr_model_superframe list       [$];
    amr_model_rx         rx;
    real                 mse = 0.0;
    ch.psi_deg = 15.0;
    ch.eta = 0.15;
    ch.eps = 1.3;
    ch.snr_db = snr_db;
    ch.seed = 77;
    for (int i = 0; i < 8; i++) list.push_back(make_sf(1, 0, 300 + i));
    rx = run_stream(ch, list);
    foreach (rx.result[i]) mse += c_abs2(c_sub(rx.result[i].est[0].beta, ch.beta()));
    $display("beta MSE at %.0f dB SNR, psi 15 deg, eta 15%%: %.1f dB over %0d preambles", snr_db,
             db10(mse / rx.result.size()), rx.result.size());
  endtask

  // ==========================================================================
  // 1024-QAM EVM at 32 dB SNR
  // ==========================================================================

  task automatic evm_1024();
    amr_model_channel    ch = new();
    amr_model_superframe list       [$];
    amr_model_rx         rx;
    real                 acc = 0.0;
    int count = 0, errs = 0;
    ch.psi_deg = 15.0;
    ch.eta = 0.15;
    ch.eps = 2.3;
    ch.snr_db = 32.0;
    ch.seed = 31;
    list.push_back(make_sf(6, 5, 400));
    rx = run_stream(ch, list);
    foreach (rx.result[0].sym[j]) begin
      acc += $pow(10.0, rx.result[0].sym[j].evm_db / 10.0);
      errs += bit_errors(rx.result[0].sym[j]);
      count++;
    end
    if (count == 0) fail("evm: no data symbols");
    else
      $display(
          "EVM: 1024-QAM at 32 dB SNR: %.2f dB over %0d symbols, %0d bit errors",
          db10(
              acc / count
          ),
          count,
          errs
      );
  endtask

  // ==========================================================================
  // Sample-clock timing
  // ==========================================================================

  // True timing of a symbol against the grid of its lock, in samples: the
  // far end's slot start as received, less the grid position of its slot
  function automatic real true_timing(amr_model_rx rx, amr_model_symbol s);
    return rx.st.rx_time(s.start) - (rx.grid + real'(rx.place[s].slot) * N_SLOT);
  endfunction

  // Noise-free drift over whole superframes of 256-QAM. The loop starts
  // from a zero rate, so the first 32 data symbols of a lock are left out.
  // After them, tau must follow the true timing relative to the CE symbol
  // within 0.02 sample and the symbols must carry no bit error. In later
  // superframes, from the 8th data symbol on, whose own timing states
  // then set the accumulator, every window must lie within the move
  // threshold of 5/8, plus one slot of drift and 0.02 sample, of the true
  // timing less the CE symbol's own offset from its window. 1024-QAM is
  // not used, because the scaled tone spacing leaves interference of about
  // -34 dB at the band edges at 20 ppm. The first CE symbol is smoothed
  // as in steady state, because that interference also leaves a few bit
  // errors on an estimate that is not.
  task automatic drift_case(real ppm, int n_data, int count, longint unsigned seed);
    amr_model_channel    ch = new();
    amr_model_superframe list       [$];
    amr_model_rx         rx;
    real worst_tau = 0.0, worst_window = -1.0, drift, evm = 0.0;
    int moves = 0, errs = 0, last_w = 0, checked = 0;
    ch.snr_db = 300.0;
    ch.eps = 0.7;
    ch.ppm = ppm;
    ch.seed = seed;
    for (int i = 0; i < count; i++) list.push_back(make_sf(n_data, 4, seed + i));
    rx = run_stream(ch, list, 0, 1);
    drift = -2304.0 * ppm * 1.0e-6;
    foreach (rx.result[i]) begin
      amr_model_sf_result res = rx.result[i];
      amr_model_symbol    ce = list[i].sym[2];
      real                t_ce = true_timing(rx, ce);
      real                f_ce = t_ce - rx.place[ce].w;
      if (!res.acquired || !res.header_ok || res.sym.size() != n_data) begin
        fail($sformatf(
             "drift %+.0f ppm: superframe %0d acquired %0d header %0d",
             ppm,
             i,
             res.acquired,
             res.header_ok
             ));
        continue;
      end
      if (res.lock_first != (i == 0))
        fail($sformatf("drift %+.0f ppm: superframe %0d lock_first %0d", ppm, i, res.lock_first));
      foreach (list[i].sym[j]) begin
        if (rx.place[list[i].sym[j]].w != last_w) moves++;
        last_w = rx.place[list[i].sym[j]].w;
      end
      foreach (res.sym[j]) begin
        amr_model_symbol s = list[i].data_symbol(j);
        real             t = true_timing(rx, s);
        real             miss = res.sym[j].tau - (t - t_ce);
        real             beyond = r_abs(t - f_ce - rx.place[s].w) - 0.625 - r_abs(drift);
        if (i == 0 && j < 32) continue;
        if (j >= 8 && beyond > worst_window) worst_window = beyond;
        errs += bit_errors(res.sym[j]);
        evm += $pow(10.0, res.sym[j].evm_db / 10.0);
        checked++;
        if (r_abs(miss) > worst_tau) worst_tau = r_abs(miss);
      end
    end
    $display(
        "timing: %+.0f ppm, %0d x N_data %0d, rate %.5f (true %.5f), worst tau error %.4f sample over %0d symbols, %0d moves for a drift of %.1f, windows within %.3f of the hysteresis, EVM %.1f dB, %0d bit errors",
        ppm, count, n_data, rx.rate, drift, worst_tau, checked, moves, true_timing(
        rx, list[count-1].sym[list[count-1].sym.size()-1]), worst_window, db10(evm / checked),
        errs);
    if (worst_tau > 0.02)
      fail($sformatf("timing: tau off by %.4f sample at %+.0f ppm", worst_tau, ppm));
    if (worst_window > 0.02)
      fail($sformatf(
           "timing: a window lies %.3f sample beyond the hysteresis at %+.0f ppm", worst_window, ppm
           ));
    if (r_abs(rx.rate - drift) > 0.001)
      fail($sformatf("timing: rate %.5f, true %.5f", rx.rate, drift));
    if (errs != 0) fail($sformatf("timing: %0d bit errors at %+.0f ppm", errs, ppm));
  endtask

  // The estimator's correction of the T1 to T2 timing step: with the rate
  // known, the midamble estimates of both halves agree with the true
  // offset within 0.001 subcarrier
  task automatic step_bias(real ppm);
    amr_model_channel    ch = new();
    amr_model_superframe list        [$];
    amr_model_rx         rx;
    real                 worst = 0.0;
    ch.snr_db = 300.0;
    ch.eps = -1.2;
    ch.ppm = ppm;
    ch.seed = 71;
    list.push_back(make_sf(200, 4, 900));
    rx = run_stream(ch, list);
    for (int i = 1; i < rx.result[0].est.size(); i++)
      if (r_abs(rx.result[0].est[i].eps_hat - ch.eps) > worst)
        worst = r_abs(rx.result[0].est[i].eps_hat - ch.eps);
    $display("timing: %+.0f ppm, midamble offsets within %.5f subcarrier over %0d estimates", ppm,
             worst, rx.result[0].est.size() - 1);
    if (worst > 0.001)
      fail($sformatf("timing: midamble offset %.5f subcarrier off at %+.0f ppm", worst, ppm));
  endtask

  // ==========================================================================
  // Residual-offset loop removes an offset error
  // ==========================================================================

  // An estimate 0.01 subcarrier too high needs a delta of +0.01 x 2^21 in
  // 2^-32 turns a sample. Every delta must follow the loop equation from
  // the common phase errors, and the steps of the common phase error must
  // fit the delta of three symbols back, taken at the slot start 1,024
  // samples after the centre of the previous window, better than a delay
  // one slot shorter or longer. The CE symbol is smoothed as in steady
  // state.
  task automatic loop_settles();
    amr_model_channel    ch = new();
    amr_model_superframe list                           [$];
    amr_model_stream     st = new(ch);
    amr_model_rx_cfg     cfg = new();
    amr_model_rx         rx;
    amr_model_sf_result  res;
    real                 target = 0.01 * 2097152.0;
    real                 unit = 2.0 * PI / 4294967296.0;
    real worst = 0.0, deepest = 0.0;
    real rms = 0.0, rms_early = 0.0, rms_late = 0.0;
    int n;
    ch.eps = 1.3;
    ch.snr_db = 40.0;
    ch.seed = 66;
    list.push_back(make_sf(64, 4, 700));
    st.add_gap(3 * N_SLOT);
    foreach (list[i]) st.add(list[i]);
    st.add_gap(N_SLOT);
    st.render();
    cfg.eps_bias = 0.01;
    cfg.smooth_first = 1;
    rx = new(st, cfg);
    rx.run();
    res = rx.result[0];
    n   = res.sym.size();
    for (int j = 5; j < n; j++) begin
      real delta_old = res.sym[j-4].loop_delta;
      real delta_new = res.sym[j-3].loop_delta;
      real step = -unit * (1024.0 * (target - delta_old) + 1280.0 * (target - delta_new));
      real seen = res.sym[j].cpe - res.sym[j-1].cpe;
      worst = (r_abs(seen - step) > worst) ? r_abs(seen - step) : worst;
      rms += (seen - step) ** 2 / (n - 5);
      step = -unit * (1024.0 * (target - res.sym[j-3].loop_delta) + 1280.0 * (target - res.sym[j-2].loop_delta));
      rms_early += (seen - step) ** 2 / (n - 5);
      step = -unit * (1024.0 * (target - res.sym[j-5].loop_delta) + 1280.0 * (target - res.sym[j-4].loop_delta));
      rms_late += (seen - step) ** 2 / (n - 5);
      if (res.sym[j].cpe < deepest) deepest = res.sym[j].cpe;
    end
    $display(
        "loop: RMS CPE step error %.4f rad, %.4f with the delay one slot shorter, %.4f one longer",
        $sqrt(rms), $sqrt(rms_early), $sqrt(rms_late));
    begin
      real integ = 0.0, delta = 0.0;
      foreach (res.sym[j]) begin
        real e = res.sym[j].cpe / (2.0 * PI) * 4294967296.0;
        if (!res.sym[j].erased) begin
          integ += e / 1048576.0;
          delta = -(e / 32768.0 + integ);
        end
        if (r_abs(res.sym[j].loop_delta - delta) > 1.0e-6 * (r_abs(delta) + 1.0))
          fail($sformatf(
               "loop: symbol %0d delta %.1f, loop equation gives %.1f",
               j,
               res.sym[j].loop_delta,
               delta
               ));
      end
    end
    $display(
        "loop: offset error 0.01, CPE down to %.3f rad and back to %.3f, delta %.0f (target %.0f), worst CPE step error %.4f rad",
        deepest, res.sym[n-1].cpe, res.sym[n-1].loop_delta, target, worst);
    if ($sqrt(rms) > 0.75 * $sqrt((rms_early < rms_late) ? rms_early : rms_late))
      fail("loop: CPE steps do not single out a delay of three slots");
    if (r_abs(res.sym[n-1].cpe) > 0.5 * r_abs(deepest))
      fail($sformatf("loop: CPE %.3f rad at the end, %.3f at worst", res.sym[n-1].cpe, deepest));
    foreach (res.sym[j])
      if (res.sym[j].erased || bit_errors(res.sym[j]) != 0)
        fail($sformatf(
             "loop: symbol %0d erased %0d with %0d bit errors",
             j,
             res.sym[j].erased,
             bit_errors(
                 res.sym[j]
             )
             ));
  endtask

  initial begin : main
    ideal();
    images();
    beta_mse(40.0);
    beta_mse(20.0);
    evm_1024();
    loop_settles();
    spread_low_snr();
    drift_case(20.0, 200, 1, 800);
    drift_case(-20.0, 200, 1, 810);
    step_bias(20.0);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin : watchdog
    #10ms;
    $fatal(1, "watchdog");
  end
endmodule
