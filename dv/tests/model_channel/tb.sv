// ============================================================================
// tb.sv : impairment channel resampler and clock sign
// ============================================================================

module tb;
  import amr_model_pkg::*;

  // Error floor required of the resampler, far below the -40 dB EVM of
  // 1024-QAM at 40 dB SNR
  localparam real FLOOR_LIMIT_DB = -80.0;

  localparam int PERIODS = 32;
  localparam int POINTS = 3000;

  int    errors = 0;
  cplx_r tone_value [];

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // ==========================================================================
  // Band-limited test signal
  // ==========================================================================

  // Random tones on the active band, periodic in N_FFT samples, unit power
  function automatic void make_tones(longint unsigned seed);
    amr_rng rng = new(seed);
    real    power = 0.0;
    tone_value = new[N_FFT];
    foreach (tone_value[b]) begin
      int k = (b < N_FFT / 2) ? b : b - N_FFT;
      tone_value[b] = (k != 0 && k >= -560 && k <= 560) ? rng.cgauss(1.0) : c_make(0.0, 0.0);
      power += c_abs2(tone_value[b]);
    end
    foreach (tone_value[b]) tone_value[b] = c_scale(tone_value[b], 1.0 / $sqrt(power));
  endfunction

  function automatic cplx_r exact_at(real t);
    cplx_r acc = c_make(0.0, 0.0);
    real   turns = t - N_FFT * $floor(t / N_FFT);
    foreach (tone_value[b]) begin
      int k = (b < N_FFT / 2) ? b : b - N_FFT;
      if (c_abs2(tone_value[b]) == 0.0) continue;
      acc = c_add(acc, c_mul(tone_value[b], c_expj(2.0 * PI * k * turns / N_FFT)));
    end
    return acc;
  endfunction

  function automatic void make_signal(ref cplx_r x[]);
    cplx_r period[] = new[N_FFT];
    foreach (period[b]) period[b] = tone_value[b];
    amr_fft::transform(period, 1);
    x = new[PERIODS * N_FFT];
    foreach (x[n]) x[n] = period[n%N_FFT];
  endfunction

  // ==========================================================================
  // Interpolator at random positions
  // ==========================================================================

  task automatic random_positions();
    amr_rng rng = new(7);
    cplx_r  x   [];
    real    err = 0.0, power = 0.0, floor_db;
    make_tones(11);
    make_signal(x);
    for (int i = 0; i < POINTS; i++) begin
      real   t = 4.0 * N_FFT + rng.uniform() * (PERIODS - 8) * N_FFT;
      cplx_r seen = amr_model_channel::interpolate(x, t);
      cplx_r want = exact_at(t);
      err += c_abs2(c_sub(seen, want));
      power += c_abs2(want);
    end
    floor_db = db10(err / power);
    $display("resampler: %0d taps, Kaiser beta %.1f, random positions, error floor %.1f dB",
             amr_model_channel::INTERP_TAPS, amr_model_channel::KAISER_BETA, floor_db);
    if (floor_db > FLOOR_LIMIT_DB)
      fail($sformatf("resampler error floor %.1f dB at random positions", floor_db));
  endtask

  // ==========================================================================
  // Whole resampled stream against the exactly delayed signal
  // ==========================================================================

  task automatic stream_case(real ppm);
    amr_model_channel ch = new();
    cplx_r            x  [];
    cplx_r            y  [];
    real err = 0.0, power = 0.0, ratio, floor_db;
    int step;
    make_tones(longint'(30000 + ppm));
    make_signal(x);
    ch.ppm = ppm;
    ratio  = ch.clock_ratio();
    ch.resample(x, y);
    step = (y.size() - 8 * N_FFT) / POINTS;
    for (int i = 0; i < POINTS; i++) begin
      int n = 4 * N_FFT + i * step;
      err += c_abs2(c_sub(y[n], exact_at(n * ratio)));
      power += c_abs2(y[n]);
    end
    floor_db = db10(err / power);
    $display("resampler: %+.1f ppm over %0d samples, error floor %.1f dB", ppm, y.size(),
             floor_db);
    if (floor_db > FLOOR_LIMIT_DB)
      fail($sformatf("resampler error floor %.1f dB at %.1f ppm", floor_db, ppm));
  endtask

  // ==========================================================================
  // Sign of the clock offset
  // ==========================================================================

  // A fast far-end clock brings a late symbol early. The received position
  // of a sync is found by correlation with the sent one.
  task automatic clock_sign(real ppm);
    amr_model_channel    ch = new();
    amr_model_stream     st = new(ch);
    amr_model_superframe sf = new();
    longint              sent, expected, best_at = 0;
    real                 best = -1.0;
    ch.ppm = ppm;
    sf.n_data = 300;
    sf.modulation = 2;
    sf.payload_seed = 5;
    st.add_gap(2 * N_SLOT);
    st.add(sf);
    st.add_gap(N_SLOT);
    st.render();
    sent = sf.sym[sf.sym.size()-1].start;
    expected = st.rx_pos(sent);
    for (longint lag = -60; lag <= 60; lag++) begin
      cplx_r acc = c_make(0.0, 0.0);
      real   metric;
      for (int m = 0; m < N_FFT; m++)
        acc = c_add(acc, c_mul(st.tx[sent+m], c_make(st.adc_i[sent+lag+m], -st.adc_q[sent+lag+m])));
      metric = c_abs2(acc);
      if (metric > best) begin
        best = metric;
        best_at = sent + lag;
      end
    end
    $display("clock sign: %+.1f ppm, last symbol sent at %0d, found at %0d, rx_pos %0d", ppm, sent,
             best_at, expected);
    if (best_at != expected)
      fail($sformatf("clock sign: %+.1f ppm symbol found at %0d, rx_pos gives %0d", ppm, best_at,
                     expected));
    if (ppm > 0.0 && best_at >= sent || ppm < 0.0 && best_at <= sent)
      fail($sformatf("clock sign: %+.1f ppm symbol at %0d, sent at %0d", ppm, best_at, sent));
  endtask

  initial begin : main
    random_positions();
    stream_case(20.0);
    stream_case(-20.0);
    stream_case(1000.0);
    clock_sign(20.0);
    clock_sign(-20.0);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin : watchdog
    #10ms;
    $fatal(1, "watchdog");
  end
endmodule
