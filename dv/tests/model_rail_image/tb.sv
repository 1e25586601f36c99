// ============================================================================
// tb.sv : residual image under rail skew and bandwidth mismatch
// ============================================================================

module tb;
  import amr_model_pkg::*;

  // Release target for the residual image at 40 dB SNR, met by the band
  // mean of the flat cases
  localparam real IMAGE_TARGET_DB = 35.0;

  // Largest difference allowed between the measured image ratio of a tone
  // and the closed form of the rail responses, and between a flat case's
  // measured groups and the model's own residual-image formula
  localparam real RATIO_TOLERANCE_DB = 0.01;
  localparam real FLAT_TOLERANCE_DB = 0.01;

  // Error allowed of the measured rail responses G1 and G2 against the
  // closed form, relative to G1, the same limit as the resampler floor of
  // model_channel
  localparam real RESPONSE_LIMIT_DB = -80.0;

  localparam int GROUP_TONES = 16;
  localparam int GROUPS = N_ACTIVE / GROUP_TONES;
  localparam int CASES = 6;
  localparam int PERIODS = 3;

  localparam real SKEW = 0.1;
  localparam real CUTOFF_I = 1.5e9;
  localparam real CUTOFF_Q = 1.35e9;

  typedef struct {
    string name;
    real   psi_deg;
    real   irr_db;
    real   eta;
    bit    skew;
    bit    cutoff;
  } rail_case_t;

  int         errors = 0;
  rail_case_t cases      [CASES];
  real        group_db   [CASES][GROUPS];
  real        mean_db    [CASES];

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================

  // An irr_db of zero leaves the given eta
  function automatic void set_cases();
    cases[0] = '{"flat 6 dB", 20.0, 6.0, 0.0, 0, 0};
    cases[1] = '{"flat 10.3 dB", 15.0, 0.0, 0.15, 0, 0};
    cases[2] = '{"skew", 0.0, 0.0, 0.0, 1, 0};
    cases[3] = '{"cutoff", 0.0, 0.0, 0.0, 0, 1};
    cases[4] = '{"both 6 dB", 20.0, 6.0, 0.0, 1, 1};
    cases[5] = '{"both 10.3 dB", 15.0, 0.0, 0.15, 1, 1};
  endfunction

  // The skew is split evenly between the rails, so that it adds no common
  // delay
  function automatic amr_model_channel make_channel(rail_case_t c);
    amr_model_channel ch = new();
    ch.psi_deg = c.psi_deg;
    if (c.irr_db != 0.0) ch.set_image_rejection(c.irr_db);
    else ch.eta = c.eta;
    if (c.skew) begin
      ch.rail_delay_i = SKEW / 2.0;
      ch.rail_delay_q = -SKEW / 2.0;
    end
    if (c.cutoff) begin
      ch.rail_cutoff_i = CUTOFF_I;
      ch.rail_cutoff_q = CUTOFF_Q;
    end
    return ch;
  endfunction

  // ==========================================================================
  // Closed form of the rails
  // ==========================================================================

  // Rail response at f Hz: a delay of d samples and a first-order low-pass
  function automatic cplx_r rail_response(real f, real d, real cutoff);
    cplx_r h = c_expj(-2.0 * PI * f * d / amr_model_channel::SAMPLE_RATE);
    if (cutoff != 0.0) h = c_div(h, c_make(1.0, f / cutoff));
    return h;
  endfunction

  // r = g1 * z + g2 * z* with G1 = alpha Hp + beta* Hm and G2 = beta Hp +
  // alpha* Hm, where Hp and Hm are half the sum and half the difference of
  // the I and Q rail responses
  function automatic void rail_gains(amr_model_channel ch, real f, output cplx_r g1,
                                     output cplx_r g2);
    real   psi = ch.psi_deg * PI / 180.0;
    cplx_r a = c_make($cos(psi), ch.eta * $sin(psi));
    cplx_r b = c_make(ch.eta * $cos(psi), -$sin(psi));
    cplx_r h_i = rail_response(f, ch.rail_delay_i, ch.rail_cutoff_i);
    cplx_r h_q = rail_response(f, ch.rail_delay_q, ch.rail_cutoff_q);
    cplx_r hp = c_scale(c_add(h_i, h_q), 0.5);
    cplx_r hm = c_scale(c_sub(h_i, h_q), 0.5);
    g1 = c_add(c_mul(a, hp), c_mul(c_conj(b), hm));
    g2 = c_add(c_mul(b, hp), c_mul(c_conj(a), hm));
  endfunction

  // ==========================================================================
  // Probe
  // ==========================================================================

  // Unit tones on one half of the band, periodic in N_FFT, through the
  // case's rails without noise or offset and then through the corrector
  // matrix c. The middle period is taken, so that the filters have settled
  // and the interpolator sees no edge.
  function automatic void probe(amr_model_channel ch, bit lower, real c[4], ref cplx_r spectrum[],
                                ref cplx_r tone[]);
    amr_rng           rng = new(lower ? 52 : 51);
    amr_model_channel clean = new();
    cplx_r            period   [] = new[N_FFT];
    cplx_r            tx       [] = new[PERIODS * N_FFT];
    cplx_r            received [];
    clean.psi_deg       = ch.psi_deg;
    clean.eta           = ch.eta;
    clean.rail_delay_i  = ch.rail_delay_i;
    clean.rail_delay_q  = ch.rail_delay_q;
    clean.rail_cutoff_i = ch.rail_cutoff_i;
    clean.rail_cutoff_q = ch.rail_cutoff_q;

    tone = new[N_FFT];
    foreach (tone[b]) tone[b] = c_make(0.0, 0.0);
    for (int kk = 1; kk <= K_MAX; kk++)
      tone[bin_of(lower ? -kk : kk)] = c_expj(2.0 * PI * rng.uniform());
    foreach (period[b]) period[b] = tone[b];
    amr_fft::transform(period, 1);
    foreach (tx[n]) tx[n] = period[n%N_FFT];

    clean.front_end(tx, received);
    spectrum = new[N_FFT];
    foreach (spectrum[m]) begin
      cplx_r r = received[N_FFT+m];
      spectrum[m] = c_make(c[0] * r.re + c[1] * r.im, c[2] * r.re + c[3] * r.im);
    end
    amr_fft::transform(spectrum);

    // Sent tones in the same scale as the spectrum
    foreach (tone[b]) tone[b] = c_scale(tone[b], clean.gain() * N_FFT);
  endfunction

  // ==========================================================================
  // Channel against the closed form
  // ==========================================================================

  // Each populated tone k gives R(k) = G1(k) Z(k) and, on its mirror,
  // R(-k) = G2(-k) Z*(k), so the image ratio of tone k is
  // |G2(-k)|^2 / |G1(k)|^2
  task automatic channel_check(int index);
    amr_model_channel ch = make_channel(cases[index]);
    real              worst_db = 0.0, worst_error = -400.0, largest = -400.0;
    real              identity [4] = '{1.0, 0.0, 0.0, 1.0};
    for (int lower = 0; lower <= 1; lower++) begin
      cplx_r spectrum[], tone[];
      probe(ch, lower, identity, spectrum, tone);
      for (int kk = 1; kk <= K_MAX; kk++) begin
        int    k = lower ? -kk : kk;
        real   f = k * amr_model_channel::SAMPLE_RATE / N_FFT;
        cplx_r g1, g2, g1_mirror, g2_mirror, seen1, seen2;
        real   ratio_db, closed_db, error;
        rail_gains(ch, f, g1, g2);
        rail_gains(ch, -f, g1_mirror, g2_mirror);
        seen1 = c_div(spectrum[bin_of(k)], tone[bin_of(k)]);
        seen2 = c_div(spectrum[bin_of(-k)], c_conj(tone[bin_of(k)]));
        ratio_db = db10(c_abs2(seen2) / c_abs2(seen1));
        closed_db = db10(c_abs2(g2_mirror) / c_abs2(g1));
        error = c_abs2(c_sub(seen1, g1)) + c_abs2(c_sub(seen2, g2_mirror));
        error = db10(error / c_abs2(g1));
        if (r_abs(ratio_db - closed_db) > worst_db) worst_db = r_abs(ratio_db - closed_db);
        if (error > worst_error) worst_error = error;
        if (closed_db > largest) largest = closed_db;
      end
    end
    $display(
        "channel: %s, image ratio within %.2e dB of the closed form, up to %.1f dB, response error %.1f dB",
        cases[index].name, worst_db, largest, worst_error);
    if (worst_db > RATIO_TOLERANCE_DB)
      fail($sformatf("channel: %s image ratio %.4f dB off the closed form", cases[index].name,
                     worst_db));
    if (worst_error > RESPONSE_LIMIT_DB)
      fail($sformatf("channel: %s response error %.1f dB", cases[index].name, worst_error));
  endtask

  // ==========================================================================
  // Residual image after the release receiver
  // ==========================================================================

  // One superframe at 40 dB SNR through the case's channel, received by the
  // model, whose first estimate is applied to the probes. Tone k leaves its
  // residual image on -k, and a group of 16 tones sums both over the group.
  task automatic image_case(int index);
    amr_model_channel    ch = make_channel(cases[index]);
    amr_model_stream     st = new(ch);
    amr_model_superframe sf = new();
    amr_model_rx         rx;
    amr_model_est        e;
    real                 signal    [N_FFT];
    real                 image     [N_FFT];
    real sum_signal = 0.0, sum_image = 0.0;

    ch.eps = 1.3;
    ch.snr_db = 40.0;
    ch.seed = 1500 + index;
    sf.n_data = 1;
    sf.modulation = 0;
    sf.far_seq = index;
    sf.payload_seed = 1600 + index;
    st.add_gap(3 * N_SLOT);
    st.add(sf);
    st.add_gap(N_SLOT);
    st.render();
    rx = new(st);
    rx.run();
    if (rx.result.size() == 0 || rx.result[0].est.size() == 0) begin
      fail($sformatf("image: %s gave no estimate", cases[index].name));
      return;
    end
    e = rx.result[0].est[0];

    for (int lower = 0; lower <= 1; lower++) begin
      cplx_r spectrum[], tone[];
      probe(ch, lower, e.c, spectrum, tone);
      for (int kk = 1; kk <= K_MAX; kk++) begin
        int k = lower ? -kk : kk;
        signal[bin_of(k)] = c_abs2(spectrum[bin_of(k)]);
        image[bin_of(k)]  = c_abs2(spectrum[bin_of(-k)]);
      end
    end

    // Groups from the lower band edge up
    for (int g = 0; g < GROUPS; g++) begin
      real s = 0.0, i = 0.0;
      for (int t = 0; t < GROUP_TONES; t++) begin
        int k = tone_of(g * GROUP_TONES + t);
        s += signal[bin_of(k)];
        i += image[bin_of(k)];
      end
      group_db[index][g] = db10(s / i);
      sum_signal += s;
      sum_image += i;
    end
    mean_db[index] = db10(sum_signal / sum_image);

    $display(
        "image: %s, IRR %.1f dB, beta (%.4f, %.4f), flat (%.4f, %.4f), spread %.5f, band mean %.1f dB%s",
        cases[index].name, ch.image_rejection_db(), e.beta.re, e.beta.im, ch.beta().re,
        ch.beta().im, e.spread, mean_db[index], e.rejected ? {"  rejected:", e.reason} : "");

    // The release promises only the flat cases
    if (!cases[index].skew && !cases[index].cutoff) begin
      real formula_db = amr_model_rx::residual_image_db(e, ch.alpha(), ch.beta());
      real apart = 0.0;
      for (int g = 0; g < GROUPS; g++)
        if (r_abs(group_db[index][g] - formula_db) > apart)
          apart = r_abs(group_db[index][g] - formula_db);
      $display("image: %s, groups within %.2e dB of the formula's %.1f dB", cases[index].name,
               apart, formula_db);
      if (mean_db[index] < IMAGE_TARGET_DB)
        fail($sformatf("image: %s band mean %.1f dB", cases[index].name, mean_db[index]));
      if (e.rejected)
        fail($sformatf("image: %s estimate rejected (%s)", cases[index].name, e.reason));
      if (apart > FLAT_TOLERANCE_DB)
        fail($sformatf("image: %s groups %.4f dB off the formula", cases[index].name, apart));
    end
  endtask

  // Active tones in order from -560 to 560, without DC
  function automatic int tone_of(int i);
    return (i < K_MAX) ? i - K_MAX : i - K_MAX + 1;
  endfunction

  function automatic real group_centre(int g);
    return (tone_of(g * GROUP_TONES) + tone_of((g + 1) * GROUP_TONES - 1)) / 2.0;
  endfunction

  // ==========================================================================
  // Table
  // ==========================================================================

  function automatic void print_table();
    string line = "table: centre tone";
    foreach (cases[c]) line = {line, $sformatf(" %13s", cases[c].name)};
    $display("%s", line);
    for (int g = 0; g < GROUPS; g++) begin
      line = $sformatf("table: %11.1f", group_centre(g));
      foreach (cases[c]) line = {line, $sformatf(" %13.1f", group_db[c][g])};
      $display("%s", line);
    end
    foreach (cases[c]) begin
      int worst = 0;
      for (int g = 1; g < GROUPS; g++) if (group_db[c][g] < group_db[c][worst]) worst = g;
      $display("worst: %s, group at tone %.1f, %.1f dB, band mean %.1f dB", cases[c].name,
               group_centre(worst), group_db[c][worst], mean_db[c]);
    end
  endfunction

  initial begin : main
    set_cases();
    for (int c = 2; c < CASES; c++) channel_check(c);
    for (int c = 0; c < CASES; c++) image_case(c);
    print_table();
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin : watchdog
    #10ms;
    $fatal(1, "watchdog");
  end
endmodule
