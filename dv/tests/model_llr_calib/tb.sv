// ============================================================================
// tb.sv : soft-bit calibration of the reference model
// ============================================================================

module tb;
  import amr_model_pkg::*;

  // Wrong signs against the count that the LLR magnitudes predict, on a
  // channel without phase noise where the figures of the CE symbol hold
  localparam real CAL_LIMIT = 1.6;

  // Rule of the scoreboard's llr_calibration, per superframe
  localparam real RULE_LIMIT = 2.0;
  localparam int RULE_ALLOWANCE = 20;

  // Channel estimate error over the noise of each tone, with the 5-tap
  // smoother and without smoothing
  localparam real SHARE_SMOOTH = 0.219;
  localparam real SHARE_LS = 1.0;
  localparam real SHARE_TOL = 0.05;
  localparam real SHARE_LS_TOL = 0.15;

  // A multiple of 8/7 subcarrier, where the sync leaves no DC residual
  localparam real EPS = 16.0 / 7.0;

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // ==========================================================================
  // Figures of one case
  // ==========================================================================

  class calib_figures;
    string name;
    int    symbols;
    int    wrong;
    real   predicted;
    int    confident;
    real   magnitude_sum;
    int    magnitude_count;
    int    wrong_dc;
    real   predicted_dc;
    real   share_sum     [2];
    int    share_count   [2];
    real   noise_sum;
    int    noise_count;
    real   factor_sum;
    real   symbol_noise  [$];
    int    symbol_wrong  [$];
    int    sf_wrong      [$];
    real   sf_predicted  [$];
    bit    sf_smoothed   [$];
    real   sf_distortion [$];
    real   sf_resid      [$];
    real   sf_weight     [$];
    real   sf_weight_f   [$];

    function new(string name);
      this.name = name;
    endfunction

    function real ratio();
      return (wrong + 1.0) / (predicted + 1.0);
    endfunction

    function real mean_magnitude();
      return (magnitude_count > 0) ? magnitude_sum / magnitude_count : 0.0;
    endfunction

    function real share(bit smoothed);
      return (share_count[smoothed] > 0) ? share_sum[smoothed] / share_count[smoothed] : 0.0;
    endfunction

    // Superframes with more wrong signs than the rule allows
    function int rule_failures();
      int n = 0;
      foreach (sf_wrong[i]) n += sf_wrong[i] > RULE_LIMIT * sf_predicted[i] + RULE_ALLOWANCE;
      return n;
    endfunction

    // Share of the wrong signs that fall in the tenth of the symbols with
    // the largest noise
    function real worst_tenth_share();
      real sorted  [$] = symbol_noise;
      real limit;
      int  top = 0;
      if (wrong == 0) return 0.0;
      sorted.rsort();
      limit = sorted[(sorted.size()-1)/10];
      foreach (symbol_noise[i]) if (symbol_noise[i] >= limit) top += symbol_wrong[i];
      return real'(top) / wrong;
    endfunction

    function real noise_percentile(real fraction);
      real sorted[$] = symbol_noise;
      int  index;
      if (sorted.size() == 0) return 0.0;
      sorted.sort();
      index = int'(fraction * (sorted.size() - 1));
      return sorted[index];
    endfunction

    function void report();
      $display(
          "%s: %0d symbols, %0d signs against the bits sent, %.1f predicted, ratio %.2f, %0d wrong with |LLR| >= 10, mean |LLR| %.3f",
          name, symbols, wrong, predicted, ratio(), confident, mean_magnitude());
      foreach (sf_wrong[i])
        $display(
            "%s: superframe %0d %s, residual %.3f and distortion %.3f of the noise variance, %0d wrong signs, %.1f predicted, limit %.1f%s",
            name, i, sf_smoothed[i] ? "smoothed" : "not smoothed", sf_resid[i], sf_distortion[i],
            sf_wrong[i],
            sf_predicted[i], RULE_LIMIT * sf_predicted[i] + RULE_ALLOWANCE,
            (sf_wrong[i] > RULE_LIMIT * sf_predicted[i] + RULE_ALLOWANCE) ? ", over" : "");
      $display("%s: %0d of the wrong signs on the tones within 8 of DC, where %.1f are predicted",
               name, wrong_dc, predicted_dc);
      $display(
          "%s: channel estimate error %.3f of the noise smoothed, %.3f not, error %.2f of the LLR variance, per symbol %.2f to %.2f (5 %% to 95 %%), mean noise factor %.2f, worst tenth of the symbols holds %.0f %% of the wrong signs",
          name, share(1), share(0), (noise_count > 0) ? noise_sum / noise_count : 0.0,
          noise_percentile(0.05), noise_percentile(0.95),
          (symbols > 0) ? factor_sum / symbols : 0.0, 100.0 * worst_tenth_share());
    endfunction
  endclass

  // ==========================================================================
  // One superframe against the bits sent
  // ==========================================================================

  // Each symbol's error is compared with the LLR variance that scaled its
  // soft bits. The error that the channel estimate leaves is the static
  // part of each tone over the superframe, less the share that the tone's
  // own noise contributes to that mean, over the noise variance alone.
  function automatic void measure(amr_model_rx rx, amr_model_sf_result res, calib_figures f);
    int    m = amr_model_seq::bits_of(res.modulation);
    real   v                                          [N_DATA_TONE];
    cplx_r gain                                       [N_DATA_TONE];
    real   power                                      [N_DATA_TONE];
    int    used = 0;
    real   weight = 0.0, weight_f = 0.0;
    int    wrong_before = f.wrong;
    real   predicted_before = f.predicted;

    foreach (amr_model_seq::data_k[d]) begin
      real g = c_abs2(rx.h[amr_model_seq::data_k[d]]);
      v[d] = rx.sigma2 * g / ((g + rx.sigma2) ** 2);
      gain[d] = c_make(0.0, 0.0);
      power[d] = 0.0;
    end

    // Signs and noise of each symbol
    foreach (res.sym[j]) begin
      amr_model_sym_result r = res.sym[j];
      real noise = 0.0;
      int wrong = 0;
      if (r.erased) continue;
      used++;
      foreach (r.eq[d]) begin
        cplx_r s = amr_model_seq::map_point(r.bits, m * d, m);
        gain[d] = c_add(gain[d], c_mul(r.eq[d], c_conj(s)));
        power[d] += c_abs2(s);
        noise += c_abs2(c_sub(r.eq[d], s)) /
            rx.llr_variance(amr_model_seq::data_k[d], r.eq[d], r.noise_factor, r.rate);
        weight += rx.tone_variance(amr_model_seq::data_k[d]) /
            rx.llr_variance(amr_model_seq::data_k[d], r.eq[d], r.noise_factor, r.rate);
        weight_f += rx.tone_variance(amr_model_seq::data_k[d], r.noise_factor) /
            rx.llr_variance(amr_model_seq::data_k[d], r.eq[d], r.noise_factor, r.rate);
      end
      foreach (r.llr_q[i]) begin
        int q = r.llr_q[i];
        int magnitude = (q < 0) ? -q : q;
        int k = amr_model_seq::data_k[i/m];
        bit near_dc = k >= -8 && k <= 8;
        if (q == 0) continue;
        f.magnitude_sum += magnitude;
        f.magnitude_count++;
        f.predicted += wrong_sign_odds(magnitude);
        if (near_dc) f.predicted_dc += wrong_sign_odds(magnitude);
        if (r.bits[i] == 0 && q < 0 || r.bits[i] == 1 && q > 0) begin
          wrong++;
          if (near_dc) f.wrong_dc++;
          if (magnitude >= 10) f.confident++;
        end
      end
      f.wrong += wrong;
      f.noise_sum += noise;
      f.noise_count += N_DATA_TONE;
      f.factor_sum += r.noise_factor;
      f.symbol_noise.push_back(noise / N_DATA_TONE);
      f.symbol_wrong.push_back(wrong);
    end
    f.symbols += used;
    f.sf_wrong.push_back(f.wrong - wrong_before);
    f.sf_predicted.push_back(f.predicted - predicted_before);
    f.sf_smoothed.push_back(res.smoothed);
    f.sf_distortion.push_back((res.sigma2 > 0.0) ? res.distortion / res.sigma2 : 0.0);
    f.sf_resid.push_back((res.sigma2 > 0.0) ? res.resid / res.sigma2 : 0.0);
    f.sf_weight.push_back(used ? weight / (used * N_DATA_TONE) : 0.0);
    f.sf_weight_f.push_back(used ? weight_f / (used * N_DATA_TONE) : 0.0);
    if (used < 2) return;

    // Static error of the tones that the 5-tap smoother covers
    foreach (amr_model_seq::data_k[d]) begin
      int    k = amr_model_seq::data_k[d];
      int    a = (k < 0) ? -k : k;
      cplx_r c;
      if (a < 3 || a > K_MAX - 2) continue;
      c = c_sub(c_scale(gain[d], 1.0 / power[d]), c_make(1.0, 0.0));
      f.share_sum[res.smoothed] += (c_abs2(c) - v[d] / power[d]) / v[d];
      f.share_count[res.smoothed]++;
    end
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================

  // Image, DC and a short echo, as every case has them
  function automatic amr_model_channel make_channel(real snr_db, real linewidth,
                                                    longint unsigned seed, real eps = EPS);
    amr_model_channel ch = new();
    ch.psi_deg = 3.0;
    ch.set_image_rejection(25.0);
    ch.eps = eps;
    ch.dc = c_make(12.0, -8.0);
    ch.snr_db = snr_db;
    ch.pn_linewidth = linewidth;
    ch.seed = seed;
    ch.set_taps('{0, 12}, '{c_make(1.0, 0.0), c_make(0.15, -0.10)});
    return ch;
  endfunction

  function automatic calib_figures run_case(string name, amr_model_channel ch, int modulation,
                                            int superframes, int n_data, longint unsigned seed,
                                            bit smooth = 1);
    amr_model_stream st;
    amr_model_rx_cfg cfg = new();
    amr_model_rx     rx;
    calib_figures    f = new(name);

    st = new(ch);
    st.add_gap(3 * N_SLOT);
    for (int i = 0; i < superframes; i++) begin
      amr_model_superframe sf = new();
      sf.n_data = n_data;
      sf.modulation = modulation;
      sf.far_seq = i;
      sf.payload_seed = seed * 100 + i;
      st.add(sf);
    end
    st.add_gap(N_SLOT);
    st.render();

    // The store is read after each superframe, before the next CE replaces it
    cfg.smooth_enable = smooth;
    rx = new(st, cfg);
    foreach (st.sf[i]) begin
      amr_model_sf_result res = rx.run_superframe(st.sf[i], i);
      rx.result.push_back(res);
      if (!res.header_ok) fail($sformatf("%s: header of superframe %0d failed", name, i));
      else measure(rx, res, f);
    end
    if (rx.lock_losses > 0) fail($sformatf("%s: %0d locks lost", name, rx.lock_losses));
    f.report();
    return f;
  endfunction

  function automatic void check_ratio(calib_figures f);
    if (f.ratio() > CAL_LIMIT || f.ratio() < 1.0 / CAL_LIMIT)
      fail($sformatf("%s: %0d wrong signs where %.1f are predicted", f.name, f.wrong, f.predicted));
  endfunction

  function automatic void check_rule(calib_figures f);
    if (f.rule_failures() > 0)
      fail($sformatf(
           "%s: %0d of %0d superframes carry more than %.0f times the predicted wrong signs plus %0d",
           f.name, f.rule_failures(), f.sf_wrong.size(), RULE_LIMIT, RULE_ALLOWANCE));
  endfunction

  // Soft bits are calibrated when the noise is white. The first CE symbol
  // after a reset is not smoothed, and the later ones are.
  task automatic calibrated();
    calib_figures f;
    f = run_case("1024-QAM 30 dB", make_channel(30.0, 0.0, 11), 5, 4, 24, 11);
    check_ratio(f);
    if (f.share(1) > SHARE_SMOOTH + SHARE_TOL || f.share(1) < SHARE_SMOOTH - SHARE_TOL)
      fail($sformatf(
           "%s: channel estimate error %.3f of the noise with smoothing", f.name, f.share(1)));
    f = run_case("256-QAM 26 dB", make_channel(26.0, 0.0, 12), 4, 4, 24, 12);
    check_ratio(f);
  endtask

  // Without smoothing the estimate carries the full noise of the CE symbol
  task automatic unsmoothed();
    calib_figures f;
    f = run_case("1024-QAM 30 dB unsmoothed", make_channel(30.0, 0.0, 13), 5, 4, 24, 13, 0);
    check_ratio(f);
    if (f.share(0) > SHARE_LS + SHARE_LS_TOL || f.share(0) < SHARE_LS - SHARE_LS_TOL)
      fail($sformatf(
           "%s: channel estimate error %.3f of the noise without smoothing", f.name, f.share(0)));
  endtask

  // Phase noise gives every symbol its own interference, which the noise
  // factor of each symbol takes up
  task automatic phase_noise();
    check_rule(run_case("1024-QAM 40 dB 450 Hz", make_channel(40.0, 450.0, 14), 5, 4, 24, 14));
    check_rule(run_case("256-QAM 40 dB 450 Hz", make_channel(40.0, 450.0, 15), 4, 4, 24, 15));
  endtask

  // Image of 10.3 dB, three echoes, phase noise, DC and a sample clock 20 ppm
  // fast, on top of the noise
  task automatic every_impairment();
    amr_model_channel ch = make_channel(32.0, 450.0, 17);
    ch.psi_deg = 15.0;
    ch.set_image_rejection(10.3);
    ch.ppm = 20.0;
    ch.set_taps('{0, 12, 31, 57}, '{c_make(1.0, 0.0), c_make(0.25, -0.15), c_make(-0.1, 0.12),
                c_make(0.05, 0.06)});
    check_rule(run_case("1024-QAM 32 dB every impairment", ch, 5, 4, 24, 17));
  endtask

  // A first path 6 dB down 240 samples ahead of the strongest, with the
  // reset configuration. The residual of the CE symbols shows the channel's
  // own variation, so no CE symbol is smoothed.
  task automatic two_path();
    for (int modulation = 3; modulation <= 4; modulation++) begin
      amr_model_channel ch = make_channel(35.0, 50.0, 15 + modulation);
      calib_figures     f;
      ch.set_taps('{0, 240}, '{c_make(0.5, 0.0), c_make(0.0, 1.0)});
      f = run_case($sformatf("%0d-QAM 35 dB two paths 240 apart",
                             1 << amr_model_seq::bits_of(modulation)), ch, modulation, 4, 24,
                   15 + modulation);
      check_rule(f);
      foreach (f.sf_smoothed[j])
        if (f.sf_smoothed[j]) fail($sformatf("%s: superframe %0d smoothed", f.name, j));
    end
  endtask

  // Halfway between multiples of 8/7 subcarrier the sync leaks into the DC
  // estimate, and the residual lands on the tone nearest -eps. Reported, not
  // judged.
  // Magnitude of the soft bits on a clean channel at 40 dB, as a share of
  // what the figures of the CE symbol alone give and of what they give with
  // the noise factor. The first superframe after a reset is not smoothed.
  // Reported, not judged.
  task automatic clean_cost();
    calib_figures f = run_case("1024-QAM 40 dB clean", make_channel(40.0, 0.0, 19), 5, 4, 24, 19);
    foreach (f.sf_weight[i])
      $display(
          "%s: superframe %0d %s, LLR magnitude %.3f of the figures alone, %.3f of the figures with the noise factor",
          f.name, i, f.sf_smoothed[i] ? "smoothed" : "not smoothed", f.sf_weight[i],
          f.sf_weight_f[i]);
  endtask

  task automatic dc_leak();
    void'(run_case("256-QAM 40 dB offset -4.167", make_channel(40.0, 0.0, 16, -4.167), 4, 2, 24,
                   16));
  endtask

  initial begin : main
    calibrated();
    unsmoothed();
    phase_noise();
    every_impairment();
    two_path();
    dc_leak();
    clean_cost();
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin : watchdog
    #10ms;
    $fatal(1, "watchdog");
  end
endmodule
