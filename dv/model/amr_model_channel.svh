// ============================================================================
// amr_model_channel.svh : impairment channel and converter
// ============================================================================

class amr_model_channel;

  // ==========================================================================
  // Settings
  // ==========================================================================

  real             psi_deg          = 0.0;
  real             eta              = 0.0;
  real             eps              = 0.0;
  int              tap_delay   [$]  = '{0};
  cplx_r           tap_gain    [$];
  real             pn_linewidth     = 0.0;
  cplx_r           dc;
  real             snr_db           = 300.0;
  real             snr2_db          = 300.0;
  longint          snr2_from        = -1;
  real             backoff_db       = 16.0;
  real             ppm              = 0.0;
  longint          slip_at          = -1;
  int              slip_dir         = 1;
  longint          burst_start      = -1;
  longint          burst_len        = 0;
  real             burst_gain       = 1.0;
  longint          level_from       = -1;
  longint          level_to         = -1;
  real             level_db         = 0.0;
  real             eps_step         = 0.0;
  longint          eps_step_at      = -1;
  longint unsigned seed             = 1;

  // Rail filters behind the mixer, off while all four are zero. A delay is
  // in samples and a cutoff in Hz, where a cutoff of zero leaves its rail
  // without a low-pass.
  real             rail_delay_i     = 0.0;
  real             rail_delay_q     = 0.0;
  real             rail_cutoff_i    = 0.0;
  real             rail_cutoff_q    = 0.0;

  localparam real SAMPLE_RATE = 3.6e9;
  localparam int ADC_MAX = 2047;

  function new();
    tap_gain.push_back(c_make(1.0, 0.0));
    dc = c_make(0.0, 0.0);
  endfunction

  function cplx_r alpha();
    return c_make($cos(psi_deg * PI / 180.0), eta * $sin(psi_deg * PI / 180.0));
  endfunction

  function cplx_r beta();
    return c_make(eta * $cos(psi_deg * PI / 180.0), -$sin(psi_deg * PI / 180.0));
  endfunction

  function real image_rejection_db();
    return db10(c_abs2(alpha()) / c_abs2(beta()));
  endfunction

  // Set eta for the given image rejection at the present psi
  function void set_image_rejection(real irr_db);
    real r = $pow(10.0, irr_db / 10.0);
    real c2 = $cos(psi_deg * PI / 180.0) ** 2;
    real s2 = 1.0 - c2;
    if (c2 - r * s2 < 0.0)
      $fatal(1, "psi %.2f deg leaves no room for %.1f dB image rejection", psi_deg, irr_db);
    eta = $sqrt((c2 - r * s2) / (r * c2 - s2));
  endfunction

  // Converter scale of a unit-power tone, so that a data symbol has the
  // requested back-off per rail from full scale
  function real gain();
    return (ADC_MAX + 1.0) * $pow(10.0, -backoff_db / 20.0) / $sqrt(N_ACTIVE / 2.0);
  endfunction

  // A second SNR may take over from a given sample
  function real noise_var(longint n = 0);
    real snr = (snr2_from >= 0 && n >= snr2_from) ? snr2_db : snr_db;
    if (snr >= 200.0) return 0.0;
    return gain() ** 2 * N_ACTIVE / $pow(10.0, snr / 10.0);
  endfunction

  // Far-end sample m is taken at local time m / (1 + delta), so a positive
  // ppm is a fast far-end clock whose symbols arrive early
  function real clock_ratio();
    return 1.0 + ppm * 1.0e-6;
  endfunction

  function real rx_time(real pos);
    return pos / clock_ratio();
  endfunction

  function void set_taps(int delays[$], cplx_r gains[$]);
    real p = 0.0;
    tap_delay = delays;
    tap_gain  = gains;
    foreach (tap_gain[i]) p += c_abs2(tap_gain[i]);
    foreach (tap_gain[i]) tap_gain[i] = c_scale(tap_gain[i], 1.0 / $sqrt(p));
  endfunction

  // Carrier phase at sample n. The offset steps by eps_step from sample
  // eps_step_at on, with the phase kept continuous.
  function real offset_phase(longint n);
    real phase = 2.0 * PI * eps * real'(n) / N_FFT;
    if (eps_step_at >= 0 && n > eps_step_at)
      phase += 2.0 * PI * eps_step * real'(n - eps_step_at) / N_FFT;
    return phase;
  endfunction

  // ==========================================================================
  // Resampler
  // ==========================================================================

  localparam int INTERP_TAPS = 64;
  localparam int INTERP_HALF = INTERP_TAPS / 2;
  localparam real KAISER_BETA = 20.0;
  localparam int WINDOW_STEPS = 16384;

  static real window_table[];

  static function real bessel_i0(real x);
    real sum = 1.0, term = 1.0;
    for (int m = 1; m < 200 && term > 1.0e-18 * sum; m++) begin
      term *= (x / (2.0 * m)) ** 2;
      sum += term;
    end
    return sum;
  endfunction

  // Kaiser window over |d| <= INTERP_HALF, tabulated once
  static function void build_window();
    real norm = bessel_i0(KAISER_BETA);
    window_table = new[WINDOW_STEPS + 2];
    for (int i = 0; i <= WINDOW_STEPS; i++) begin
      real u = real'(i) / WINDOW_STEPS;
      window_table[i] = bessel_i0(KAISER_BETA * $sqrt(1.0 - u * u)) / norm;
    end
    window_table[WINDOW_STEPS+1] = window_table[WINDOW_STEPS];
  endfunction

  static function real window_at(real d);
    real u = r_abs(d) / INTERP_HALF * WINDOW_STEPS;
    int  i = int'($floor(u));
    real f = u - i;
    if (i >= WINDOW_STEPS) return window_table[WINDOW_STEPS];
    return window_table[i] + f * (window_table[i+1] - window_table[i]);
  endfunction

  // Band-limited value of x at the real position t. Samples outside x are
  // zero. The sinc numerator sin(pi (k - f)) only changes sign with k, so
  // one sine serves every tap. It is taken from the nearer of f and 1 - f,
  // because a position just below an integer would otherwise lose most of
  // the precision of its near tap.
  static function cplx_r interpolate(ref cplx_r x[], input real t);
    longint base = longint'($floor(t));
    real    f = t - base;
    real    s = $sin(PI * ((f > 0.5) ? 1.0 - f : f)) / PI;
    cplx_r  acc = c_make(0.0, 0.0);
    if (window_table.size() == 0) build_window();
    if (f == 0.0) return (base >= 0 && base < x.size()) ? x[base] : acc;
    for (int k = 1 - INTERP_HALF; k <= INTERP_HALF; k++) begin
      longint m = base + k;
      real    d = k - f;
      real    h;
      if (m < 0 || m >= x.size()) continue;
      h = ((k % 2 != 0) ? s : -s) / d * window_at(d);
      acc.re += h * x[m].re;
      acc.im += h * x[m].im;
    end
    return acc;
  endfunction

  // Local sample n takes the far-end waveform at n (1 + delta)
  function void resample(ref cplx_r tx[], ref cplx_r rx[]);
    real ratio = clock_ratio();
    rx = new[tx.size()];
    foreach (rx[n]) rx[n] = interpolate(tx, n * ratio);
  endfunction

  // ==========================================================================
  // Rail filters
  // ==========================================================================

  localparam int LOWPASS_STEPS = 512;

  function bit rails_on();
    return rail_delay_i != 0.0 || rail_delay_q != 0.0 || rail_cutoff_i != 0.0 ||
        rail_cutoff_q != 0.0;
  endfunction

  static function real windowed_sinc(real d);
    if (d == 0.0) return 1.0;
    return $sin(PI * d) / (PI * d) * window_at(d);
  endfunction

  // Weights w(j) of the rail over the last sample interval, the integral
  // over 0 <= u <= 1 of a exp(-a u) sinc(j - u), by Simpson's rule
  static function void lowpass_weights(real a, ref real weight[]);
    real h = 1.0 / LOWPASS_STEPS;
    weight = new[INTERP_TAPS];
    if (window_table.size() == 0) build_window();
    foreach (weight[i]) begin
      int  j = i + 1 - INTERP_HALF;
      real sum = 0.0;
      for (int s = 0; s <= LOWPASS_STEPS; s++) begin
        real u = s * h;
        real f = a * $exp(-a * u) * windowed_sinc(j - u);
        sum += ((s == 0 || s == LOWPASS_STEPS) ? 1.0 : (s % 2 != 0) ? 4.0 : 2.0) * f;
      end
      weight[i] = sum * h / 3.0;
    end
  endfunction

  // Low-pass 1 / (1 + j f / fc) as y(n) = p y(n-1) + sum of w(j) x(n-j),
  // with a = 2 pi fc / fs and p = exp(-a). This is exact at the sample
  // instants for a band-limited rail, not an approximation of the pole.
  static function void lowpass(ref real x[], input real cutoff);
    real weight[];
    real a = 2.0 * PI * cutoff / SAMPLE_RATE;
    real p = $exp(-a);
    real y[] = new[x.size()];
    real state = 0.0;
    lowpass_weights(a, weight);
    foreach (y[n]) begin
      real v = 0.0;
      foreach (weight[i]) begin
        longint m = n - (i + 1 - INTERP_HALF);
        if (m >= 0 && m < x.size()) v += weight[i] * x[m];
      end
      state = p * state + v;
      y[n]  = state;
    end
    x = y;
  endfunction

  // Real I and Q rails behind the mixer
  function void rail_filters(ref cplx_r r[]);
    real rail_i[] = new[r.size()];
    real rail_q[] = new[r.size()];

    // Skew
    foreach (r[n]) begin
      rail_i[n] = interpolate(r, n - rail_delay_i).re;
      rail_q[n] = interpolate(r, n - rail_delay_q).im;
    end

    // Low-pass
    if (rail_cutoff_i != 0.0) lowpass(rail_i, rail_cutoff_i);
    if (rail_cutoff_q != 0.0) lowpass(rail_q, rail_cutoff_q);

    foreach (r[n]) r[n] = c_make(rail_i[n], rail_q[n]);
  endfunction

  // ==========================================================================
  // Stream through the channel
  // ==========================================================================

  function void apply(ref cplx_r tx_far[], ref int adc_i[], ref int adc_q[], ref bit ovr[]);
    cplx_r r[];
    front_end(tx_far, r);
    adc_i = new[r.size()];
    adc_q = new[r.size()];
    ovr   = new[r.size()];
    foreach (r[n]) convert(r[n], adc_i[n], adc_q[n], ovr[n]);
  endfunction

  // Converter input before quantization, kept so that a gain applied at
  // run time can be converted again
  function void front_end(ref cplx_r tx_far[], ref cplx_r analog[]);
    amr_rng rng = new(seed);
    cplx_r tx[];
    cplx_r a = alpha(), b = beta();
    real    g = gain();
    real    nv;
    real    pn = 0.0;
    real    pn_sigma = $sqrt(2.0 * PI * pn_linewidth / SAMPLE_RATE);
    longint total = tx_far.size();

    if (ppm != 0.0) resample(tx_far, tx);
    else tx = tx_far;

    analog = new[total];
    for (longint n = 0; n < total; n++) begin
      cplx_r y = c_make(0.0, 0.0), z;
      longint src = n;

      // Slip of the sample clock
      if (slip_at >= 0 && n >= slip_at) src = n - slip_dir;

      // Multipath
      foreach (tap_delay[t]) begin
        longint s = src - tap_delay[t];
        if (s >= 0 && s < total) y = c_add(y, c_mul(tx[s], tap_gain[t]));
      end
      y  = c_scale(y, g);
      if (level_from >= 0 && n >= level_from && (level_to < 0 || n < level_to))
        y = c_scale(y, $pow(10.0, level_db / 20.0));

      // Noise, offset and phase noise
      nv = noise_var(n);
      if (nv > 0.0) y = c_add(y, rng.cgauss(nv));
      if (pn_sigma > 0.0) pn += pn_sigma * rng.gauss();
      z = c_mul(y, c_expj(offset_phase(n) + pn));

      // IQ imbalance
      analog[n] = c_add(c_mul(a, z), c_mul(b, c_conj(z)));
    end

    if (rails_on()) rail_filters(analog);

    // DC and converter
    for (longint n = 0; n < total; n++) begin
      cplx_r r = c_add(analog[n], dc);
      if (burst_start >= 0 && n >= burst_start && n < burst_start + burst_len)
        r = c_scale(r, burst_gain);
      analog[n] = r;
    end
  endfunction

  // 12-bit converter with overrange
  static function void convert(cplx_r r, output int adc_i, output int adc_q, output bit ovr);
    int qi = round_int(r.re);
    int qq = round_int(r.im);
    ovr   = (qi > ADC_MAX) || (qi < -ADC_MAX - 1) || (qq > ADC_MAX) || (qq < -ADC_MAX - 1);
    adc_i = (qi > ADC_MAX) ? ADC_MAX : (qi < -ADC_MAX - 1) ? -ADC_MAX - 1 : qi;
    adc_q = (qq > ADC_MAX) ? ADC_MAX : (qq < -ADC_MAX - 1) ? -ADC_MAX - 1 : qq;
  endfunction
endclass

// ============================================================================
// A stream of superframes and gaps
// ============================================================================

class amr_model_stream;
  amr_model_superframe sf      [ $];
  amr_model_symbol     lone    [ $];
  longint              length;
  cplx_r               tx      [];
  int                  adc_i   [];
  int                  adc_q   [];
  bit                  ovr     [];
  cplx_r               analog  [];
  amr_model_channel    channel;

  // Radio steps, gain requests and resets as played, in stream samples. A
  // step lands on its sample, which starts a beat. A request is placed on
  // the first beat that the conditioning corrects after seeing it.
  longint              step_at    [$];
  bit                  step_down  [$];
  longint              request_at [$];
  longint              reset_at   [$];

  function new(amr_model_channel channel);
    this.channel = channel;
    length = 0;
  endfunction

  function void add_gap(longint samples);
    length += samples;
  endfunction

  // A sync slot outside any superframe, as from a far end that sends one
  // and restarts at once. The receiver model does not see it.
  function void add_sync();
    amr_model_symbol s = new(KIND_SYNC);
    amr_model_seq::init();
    amr_model_tx::set_sync(s);
    s.start = length;
    length += N_SLOT;
    lone.push_back(s);
  endfunction

  function void add(amr_model_superframe s);
    s.start = length;
    amr_model_tx::build(s);
    foreach (s.sym[i]) begin
      s.sym[i].start = length;
      length += longint'(s.sym[i].n_slots) * N_SLOT;
    end
    sf.push_back(s);
  endfunction

  // Position in the received stream of a transmitted sample, to the
  // nearest sample under a sample-clock offset
  function longint rx_pos(longint pos);
    longint n = (channel.ppm != 0.0) ? longint'(channel.rx_time(pos)) : pos;
    if (slipped(n)) return n + channel.slip_dir;
    return n;
  endfunction

  // The same without rounding
  function real rx_time(longint pos);
    real t = channel.rx_time(pos);
    if (slipped(pos)) t += channel.slip_dir;
    return t;
  endfunction

  // A sample that a skip of the sample clock drops is placed where it would
  // have arrived, so that a symbol whose first samples are dropped still has
  // its position
  function bit slipped(longint pos);
    if (channel.slip_at < 0) return 0;
    return pos + channel.slip_dir >= channel.slip_at ||
        channel.slip_dir < 0 && pos >= channel.slip_at;
  endfunction

  function void render();
    tx = new[length];
    foreach (tx[n]) tx[n] = c_make(0.0, 0.0);
    foreach (sf[i]) begin
      foreach (sf[i].sym[j]) begin
        amr_model_symbol s = sf[i].sym[j];
        cplx_r           x                [];
        amr_model_tx::synth(s, 0.0, x);
        foreach (x[m]) tx[s.start+m] = x[m];
      end
    end
    foreach (lone[i]) begin
      cplx_r x[];
      amr_model_tx::synth(lone[i], 0.0, x);
      foreach (x[m]) tx[lone[i].start+m] = x[m];
    end
    channel.front_end(tx, analog);
    adc_i = new[length];
    adc_q = new[length];
    ovr   = new[length];
    foreach (analog[n]) amr_model_channel::convert(analog[n], adc_i[n], adc_q[n], ovr[n]);
  endfunction

  // Converter sample n again under a gain applied at the converter input
  function void reconvert(longint n, real gain);
    amr_model_channel::convert(c_scale(analog[n], gain), adc_i[n], adc_q[n], ovr[n]);
  endfunction

  function bit sat_at(longint n);
    return ovr[n] || adc_i[n] == 2047 || adc_i[n] == -2048 || adc_q[n] == 2047 || adc_q[n] == -2048;
  endfunction

  function bit sat_in(longint first, longint count);
    for (longint n = first; n < first + count; n++) if (n >= 0 && n < length && sat_at(n)) return 1;
    return 0;
  endfunction
endclass
