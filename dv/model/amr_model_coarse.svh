// ============================================================================
// amr_model_coarse.svh : detector coarse offset from sync sign correlations
// ============================================================================

class amr_model_coarse;
  localparam int SEGMENT = 256;
  localparam int HALF = 128;
  localparam int LANES = 8;
  localparam int PEAK_SPAN = 20;
  localparam int CHAIN_MAX = 14;

  // ==========================================================================
  // Reference levels
  // ==========================================================================

  static bit ready = 0;
  static int ref_re[SEGMENT];
  static int ref_im[SEGMENT];

  // Rail value to one of the eight odd levels -7 to +7
  static function int level(real v, real top);
    int code = round_int(127.0 * v / top);
    return 2 * int'($floor(real'(code) / 34.0)) + 1;
  endfunction

  static function void init();
    real seg_re[SEGMENT], seg_im[SEGMENT];
    real top = 0.0;
    if (ready) return;
    amr_model_seq::init();
    foreach (seg_re[n]) begin
      cplx_r sum = c_make(0.0, 0.0);
      for (int j = 1; j <= N_SYNC_TONE; j++) begin
        real value = amr_model_seq::bpsk(amr_model_seq::sync_bit[j-1]);
        sum = c_add(sum, c_scale(c_expj(2.0 * PI * j * n / SEGMENT), value));
      end
      seg_re[n] = sum.re;
      seg_im[n] = sum.im;
      if (r_abs(sum.re) > top) top = r_abs(sum.re);
      if (r_abs(sum.im) > top) top = r_abs(sum.im);
    end
    foreach (ref_re[n]) begin
      ref_re[n] = level(seg_re[n], top);
      ref_im[n] = level(seg_im[n], top);
    end
    ready = 1;
  endfunction

  // ==========================================================================
  // Correlations
  // ==========================================================================

  // Correlation of the 128 signs ending at index last with half h of the
  // reference
  static function void half_corr(ref byte u_re[], ref byte u_im[], input longint last, input int h,
                                 output longint re, output longint im);
    longint first = last - HALF + 1;
    re = 0;
    im = 0;
    for (int i = 0; i < HALF; i++) begin
      int gr = ref_re[h*HALF+i];
      int gi = ref_im[h*HALF+i];
      re += u_re[first+i] * gr + u_im[first+i] * gi;
      im += u_im[first+i] * gr - u_re[first+i] * gi;
    end
  endfunction

  // Arctangent of an integer pair in turns, [-1/2, 1/2), after the scaling
  // into 18 bits that the detector applies
  static function real turns(longint re, longint im);
    longint top_re = (re < 0) ? -re - 1 : re;
    longint top_im = (im < 0) ? -im - 1 : im;
    longint both = top_re | top_im;
    int     h = -1;
    real    phi;
    for (int b = 0; b < 63; b++) if (both[b]) h = b;
    if (h > 16) begin
      re = re >>> (h - 16);
      im = im >>> (h - 16);
    end
    phi = $atan2(real'(im), real'(re)) / (2.0 * PI);
    if (phi >= 0.5) phi -= 1.0;
    return phi;
  endfunction

  // ==========================================================================
  // Offset
  // ==========================================================================

  // Coarse offset in units of 1/256 subcarrier from the signs u of the
  // detector's input, index 0 being stream sample base (a multiple of 8).
  // The report's chain is the one whose peak lies nearest the strongest
  // path's sync end E less one, within two samples. Ms starts from zero at
  // the first sample, so the signs must begin some 16 periods before the
  // sync for Ms to settle near its running value. Returns 0 and sets found
  // low when no chain ends there.
  static function int offset(ref byte u_re[], ref byte u_im[], input longint base,
                             input longint sync_end, output bit found, output bit tied,
                             output string note);
    longint n_samples = u_re.size();
    longint tail_re[], tail_im[], head_re[], head_im[];
    longint ms        [];
    longint value     [];
    int     lane_of   [];
    longint peaks     [$ ];
    int     chain_of  [$ ];
    int     chain_size[int];
    longint s_re = 0, s_im = 0, l_re = 0, l_im = 0;
    int terms = 0, chain = -1, end_peak = -1, chains = 0;
    longint beats = n_samples / LANES;
    int e_l, e_s, eps;
    real x_l, x_s;
    real nearest = 3.0;

    init();
    found = 0;
    tied = 0;
    note = "";

    // Half correlations and the period sum Ms
    tail_re = new[n_samples];
    tail_im = new[n_samples];
    head_re = new[n_samples];
    head_im = new[n_samples];
    ms = new[n_samples];
    foreach (ms[m]) begin
      ms[m] = 0;
      tail_re[m] = 0;
      tail_im[m] = 0;
      head_re[m] = 0;
      head_im[m] = 0;
      if (m < HALF - 1) continue;
      half_corr(u_re, u_im, m, 0, head_re[m], head_im[m]);
      half_corr(u_re, u_im, m, 1, tail_re[m], tail_im[m]);
      if (m >= SEGMENT - 1) begin
        longint mag = head_re[m-HALF] ** 2 + head_im[m-HALF] ** 2 +
                      tail_re[m] ** 2 + tail_im[m] ** 2;
        longint held = (m >= SEGMENT) ? ms[m-SEGMENT] : 0;
        ms[m] = mag / 256 + held - held / 4;
      end
    end

    // Beat values, lowest lane winning a tie
    value   = new[beats];
    lane_of = new[beats];
    foreach (value[c]) begin
      value[c]   = ms[LANES*c];
      lane_of[c] = 0;
      for (int l = 1; l < LANES; l++)
      if (ms[LANES*c+l] > value[c]) begin
        value[c]   = ms[LANES*c+l];
        lane_of[c] = l;
      end
    end

    // Peaks and chains
    for (longint c = PEAK_SPAN; c + PEAK_SPAN < beats; c++) begin
      bit     peak = 1;
      longint p;
      int     joined = -1;
      for (int d = 1; d <= PEAK_SPAN; d++)
      if (value[c-d] >= value[c] || value[c+d] > value[c]) peak = 0;
      if (!peak) continue;
      p = LANES * c + lane_of[c];
      foreach (peaks[i]) begin
        bit link = p - peaks[i] >= SEGMENT - 2 && p - peaks[i] <= SEGMENT + 2;
        if (link && chain_size[chain_of[i]] < CHAIN_MAX && last_of_chain(chain_of, i))
          joined = chain_of[i];
      end
      if (joined < 0) joined = chains++;
      peaks.push_back(p);
      chain_of.push_back(joined);
      chain_size[joined] = chain_size.exists(joined) ? chain_size[joined] + 1 : 1;
      if (r_abs(real'(p + base - sync_end + 1)) < nearest) begin
        nearest  = r_abs(real'(p + base - sync_end + 1));
        end_peak = peaks.size() - 1;
        chain    = joined;
      end
    end
    if (chain < 0) begin
      note = $sformatf("no chain peak at the sync end %0d", sync_end - 1);
      return 0;
    end

    // Lag-256 and lag-128 sums over the chain's peaks before the end peak
    for (int i = 0; i < end_peak; i++) begin
      longint p = peaks[i];
      longint prior = -1;
      if (chain_of[i] != chain) continue;
      for (int j = i - 1; j >= 0; j--)
      if (chain_of[j] == chain) begin
        prior = peaks[j];
        break;
      end
      if (prior >= 0 && p - prior == SEGMENT) begin
        l_re += head_re[p-HALF] * head_re[prior-HALF] + head_im[p-HALF] * head_im[prior-HALF];
        l_re += tail_re[p] * tail_re[prior] + tail_im[p] * tail_im[prior];
        l_im += head_im[p-HALF] * head_re[prior-HALF] - head_re[p-HALF] * head_im[prior-HALF];
        l_im += tail_im[p] * tail_re[prior] - tail_re[p] * tail_im[prior];
        terms++;
      end
      s_re += tail_re[p] * head_re[p-HALF] + tail_im[p] * head_im[p-HALF];
      s_im += tail_im[p] * head_re[p-HALF] - tail_re[p] * head_im[p-HALF];
    end
    if (terms == 0) begin
      note = "no lag-256 term in the report's chain";
      return 0;
    end

    // Offsets and the branch. Within 1/64 of a rounding step the
    // arctangent's own error can move a result by one.
    x_l = 2048.0 * turns(l_re, l_im) + 33.0 / 64.0;
    x_s = 4096.0 * turns(s_re, s_im) + 17.0 / 32.0;
    e_l = int'($floor(x_l));
    e_s = int'($floor(x_s));
    eps = e_l;
    if (e_l > 0 && e_s - e_l < -1024) eps = e_l - 2048;
    if (e_l < 0 && e_s - e_l > 1024) eps = e_l + 2048;
    tied  = near_step(x_l) || (near_step(x_s) && r_abs(r_abs(real'(e_s - e_l)) - 1024.0) <= 2.0);
    found = 1;
    note  = $sformatf("e_L %0d, e_S %0d, %0d lag-256 terms", e_l, e_s, terms);
    if (tied) note = {note, ", within 1/64 of a step"};
    return eps;
  endfunction

  static function bit near_step(real x);
    real frac = x - $floor(x);
    return frac < 1.0 / 64.0 || frac > 63.0 / 64.0;
  endfunction

  // A peak already followed by a later peak of its chain ends no link
  static function bit last_of_chain(ref int chain_of[$], input int i);
    for (int j = i + 1; j < chain_of.size(); j++) if (chain_of[j] == chain_of[i]) return 0;
    return 1;
  endfunction
endclass
