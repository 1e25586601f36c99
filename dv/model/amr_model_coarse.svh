// ============================================================================
// amr_model_coarse.svh : detector coarse offset from sync sign correlations
// ============================================================================

class amr_model_coarse;
  localparam int SEGMENT = 256;
  localparam int HALF = 128;
  localparam int LANES = 8;
  localparam int PEAK_SPAN = 20;
  localparam int CLOSE_SPAN = 15;
  localparam int SUM_PEAKS = 13;
  localparam int PERIOD_MAX = 14;
  localparam int ARMED_REACH = 1026;
  localparam int FILL_WAIT = 34;
  localparam int FILL_RUN = 2;
  localparam int REPLACE_SPAN = 21;
  localparam int LAG_BEATS = 32;
  localparam int POWER_BEATS = 64;
  localparam int ARM_HOLD = 48;
  localparam int ARM_SLACK = 4;

  typedef struct {
    longint pos;
    longint beat;
    bit     fill;
    int     chain;
    int     periods;
    bit     lag_term;
  } entry_t;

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
  // Armed state
  // ==========================================================================

  // Plateau test of every beat on the conditioned samples x, in double
  // precision. A beat whose ratio lies within 1/16 of the threshold may go
  // either way, so it passes in may_pass only. Beats before both windows
  // are full never pass.
  static function void plateau(ref int x_re[], ref int x_im[], input int threshold,
                               output bit sure_pass[], output bit may_pass[]);
    longint beats = x_re.size() / LANES;
    real    lag_re [], lag_im[], power[];
    real    fraction = real'(threshold) / 65536.0;

    lag_re    = new[beats];
    lag_im    = new[beats];
    power     = new[beats];
    sure_pass = new[beats];
    may_pass  = new[beats];

    // Per-beat lag products and power
    foreach (power[c]) begin
      lag_re[c] = 0.0;
      lag_im[c] = 0.0;
      power[c]  = 0.0;
      for (int l = 0; l < LANES; l++) begin
        longint n = LANES * c + l;
        power[c] += real'(x_re[n]) ** 2 + real'(x_im[n]) ** 2;
        if (n < SEGMENT) continue;
        lag_re[c] += real'(x_re[n]) * x_re[n-SEGMENT] + real'(x_im[n]) * x_im[n-SEGMENT];
        lag_im[c] += real'(x_im[n]) * x_re[n-SEGMENT] - real'(x_re[n]) * x_im[n-SEGMENT];
      end
    end

    // Window sums and the test
    foreach (power[c]) begin
      real p_re = 0.0, p_im = 0.0, r = 0.0, mag, larger, smaller;
      sure_pass[c] = 0;
      may_pass[c]  = 0;
      if (c < POWER_BEATS - 1) continue;
      for (int d = 0; d < LAG_BEATS; d++) begin
        p_re += lag_re[c-d];
        p_im += lag_im[c-d];
      end
      for (int d = 0; d < POWER_BEATS; d++) r += power[c-d];
      larger  = (r_abs(p_re) > r_abs(p_im)) ? r_abs(p_re) : r_abs(p_im);
      smaller = (r_abs(p_re) > r_abs(p_im)) ? r_abs(p_im) : r_abs(p_re);
      mag     = larger + 3.0 / 8.0 * smaller;
      sure_pass[c] = 2.0 * mag >= fraction * r * 17.0 / 16.0;
      may_pass[c]  = 2.0 * mag >= fraction * r * 15.0 / 16.0;
    end
  endfunction

  // Armed state of every beat from its plateau passes
  static function void arm_run(ref bit pass[], input int plateau_min, output bit armed[]);
    int run = 0, since = ARM_HOLD + 1;
    bit state = 0;
    armed = new[pass.size()];
    foreach (pass[c]) begin
      run   = pass[c] ? run + 1 : 0;
      since = pass[c] ? 0 : since + 1;
      state = run >= plateau_min || (state && since <= ARM_HOLD);
      armed[c] = state;
    end
  endfunction

  // ==========================================================================
  // Chain
  // ==========================================================================

  // Peak test of beat c, with last_peak the beat of the latest peak
  static function bit is_peak(ref longint value[], ref int lane_of[], ref longint metric[],
                              input longint c, input longint last_peak);
    longint p = LANES * c + lane_of[c];
    bit     held = c - last_peak == SEGMENT / LANES;
    longint held_value = held ? value[c] + value[c] / 8 + value[c] / 16 : value[c];
    longint next_sum = metric[p] + value[c] - value[c] / 4;
    longint far_bound = (held && held_value > next_sum) ? held_value : next_sum;
    bit     peak = c - last_peak > PEAK_SPAN;

    // Peak window, hold one period on and dead time
    for (int d = 1; d <= PEAK_SPAN; d++) begin
      longint near = (d == 1) ? value[c] : held_value;
      if (value[c-d] >= near) peak = 0;
      if (value[c+d] > (d <= CLOSE_SPAN ? near : far_bound)) peak = 0;
    end
    return peak;
  endfunction

  // Beat values of the signs u from the first sample on, with the lane and
  // metric of each beat's sample, and the half correlations
  static function void beat_values(ref byte u_re[], ref byte u_im[], output longint value[],
                                   output int lane_of[], output longint metric[],
                                   output longint head_re[], output longint head_im[],
                                   output longint tail_re[], output longint tail_im[]);
    longint n_samples = u_re.size();
    longint beats = n_samples / LANES;
    longint ms[];

    init();
    tail_re = new[n_samples];
    tail_im = new[n_samples];
    head_re = new[n_samples];
    head_im = new[n_samples];
    ms      = new[n_samples];
    metric  = new[n_samples];
    foreach (ms[m]) begin
      ms[m]      = 0;
      metric[m]  = 0;
      tail_re[m] = 0;
      tail_im[m] = 0;
      head_re[m] = 0;
      head_im[m] = 0;
      if (m < HALF - 1) continue;
      half_corr(u_re, u_im, m, 0, head_re[m], head_im[m]);
      half_corr(u_re, u_im, m, 1, tail_re[m], tail_im[m]);
      if (m >= SEGMENT - 1) begin
        longint held = (m >= SEGMENT) ? ms[m-SEGMENT] : 0;
        metric[m] = (head_re[m-HALF] ** 2 + head_im[m-HALF] ** 2 +
                     tail_re[m] ** 2 + tail_im[m] ** 2) / 256;
        ms[m] = metric[m] + held - held / 4;
      end
    end

    // Lowest lane wins a tie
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
  endfunction

  // Samples of every peak of the beat values, from the first beat whose
  // window is full to the last one
  static function void peak_positions(ref longint value[], ref int lane_of[], ref longint metric[],
                                      output longint pos[$]);
    longint last_peak = -PEAK_SPAN - 1;

    pos.delete();
    for (longint c = PEAK_SPAN; c + PEAK_SPAN < value.size(); c++)
    if (is_peak(value, lane_of, metric, c, last_peak)) begin
      last_peak = c;
      pos.push_back(LANES * c + lane_of[c]);
    end
  endfunction

  // Chain entries of the peaks in beat order, with fills. A decision that
  // needs the detector armed reads may_arm at the beat in which it is made.
  static function void walk(ref longint value[], ref int lane_of[], ref longint metric[],
                            ref bit may_arm[], output entry_t entries[$]);
    longint beats = value.size();
    int     chains = 0, fills = 0;
    longint chain_level = 0;
    longint last_peak = -PEAK_SPAN - 1;
    entries.delete();

    for (longint c = PEAK_SPAN; c + PEAK_SPAN < beats; c++) begin
      longint p = LANES * c + lane_of[c];
      bit     peak = is_peak(value, lane_of, metric, c, last_peak);

      if (peak) last_peak = c;

      // A peak shortly after a fill takes its place
      if (peak && fills > 0 && c - entries[$].beat < REPLACE_SPAN) begin
        void'(entries.pop_back());
        fills--;
      end

      if (peak) begin
        longint span = entries.size() > 0 ? p - entries[$].pos : -1;
        bit plain = span >= SEGMENT - 2 && span <= SEGMENT + 2;
        bit armed = span > 0 && span <= ARMED_REACH && may_arm[c+PEAK_SPAN] &&
            2 * metric[p] >= chain_level && metric[p] <= 2 * chain_level;
        entry_t e;
        e.pos  = p;
        e.beat = c;
        e.fill = 0;
        if (entries.size() > 0 && (plain || armed)) begin
          e.chain     = entries[$].chain;
          e.lag_term  = span == SEGMENT && !entries[$].fill;
          e.periods   = entries[$].periods + int'((span + HALF) / SEGMENT);
          chain_level = (chain_level + metric[p]) / 2;
          if (e.periods > PERIOD_MAX) e.periods = PERIOD_MAX;
        end else begin
          e.chain     = chains++;
          e.lag_term  = 0;
          e.periods   = 0;
          chain_level = metric[p];
        end
        fills = 0;
        entries.push_back(e);
        continue;
      end

      // A fill one period after the last entry
      if (entries.size() > 0 && c == entries[$].beat + FILL_WAIT && entries[$].periods >= 2 &&
          fills < FILL_RUN && may_arm[c+PEAK_SPAN]) begin
        entry_t e = entries[$];
        e.pos      += SEGMENT;
        e.beat     += SEGMENT / LANES;
        e.fill     = 1;
        e.lag_term = 0;
        if (e.periods < PERIOD_MAX) e.periods++;
        fills++;
        entries.push_back(e);
      end
    end
  endfunction

  // ==========================================================================
  // Offset
  // ==========================================================================

  // Coarse offset in units of 1/256 subcarrier from the signs u and the
  // conditioned samples x of the detector's input, index 0 being stream
  // sample base (a multiple of 8). The report's chain entry is the one
  // nearest a sync end E less one, within two samples, for the first E of
  // ends that has one. Ms starts from zero at the first sample, so the
  // signs must begin some 16 periods before the sync for Ms to settle near
  // its running value. Returns 0 and sets found low when no offset is
  // formed there.
  static function int offset(ref byte u_re[], ref byte u_im[], ref int x_re[], ref int x_im[],
                             input longint base, ref longint ends[$], input int threshold,
                             input int plateau_min, output bit found, output bit tied,
                             output string note);
    longint n_samples = u_re.size();
    longint tail_re[], tail_im[], head_re[], head_im[];
    longint metric    [];
    longint value     [];
    int     lane_of   [];
    bit     sure_pass [], may_pass[], sure_armed[], may_armed[], wide[], narrow[];
    longint beats = n_samples / LANES;
    int     eps_wide, eps_narrow;
    bit     found_wide, found_narrow, tied_wide, tied_narrow;
    string  note_wide, note_narrow;

    init();
    found = 0;
    tied  = 0;
    note  = "";

    beat_values(u_re, u_im, value, lane_of, metric, head_re, head_im, tail_re, tail_im);

    // Armed state, read wide and narrow within its slack
    plateau(x_re, x_im, threshold, sure_pass, may_pass);
    arm_run(sure_pass, plateau_min, sure_armed);
    arm_run(may_pass, plateau_min, may_armed);
    wide   = new[beats];
    narrow = new[beats];
    foreach (wide[c]) begin
      wide[c]   = 0;
      narrow[c] = 1;
      for (longint d = c - ARM_SLACK; d <= c + ARM_SLACK; d++) begin
        if (d >= 0 && d < beats && may_armed[d]) wide[c] = 1;
        if (d < 0 || d >= beats || !sure_armed[d]) narrow[c] = 0;
      end
    end

    // Where the two readings give different offsets, the value is marked
    eps_wide = chain_offset(value, lane_of, metric, wide, head_re, head_im, tail_re, tail_im,
                            base, ends, found_wide, tied_wide, note_wide);
    eps_narrow = chain_offset(value, lane_of, metric, narrow, head_re, head_im, tail_re, tail_im,
                              base, ends, found_narrow, tied_narrow, note_narrow);
    found = found_wide || found_narrow;
    tied  = found_wide ? tied_wide : tied_narrow;
    note  = found_wide ? note_wide : note_narrow;
    if (found && (found_wide != found_narrow || eps_wide != eps_narrow)) begin
      tied = 1;
      note = {note, ", the armed state's slack gives ",
              found_wide ? $sformatf("%0d/256", eps_wide) : "none", " or ",
              found_narrow ? $sformatf("%0d/256", eps_narrow) : "none"};
    end
    return found_wide ? eps_wide : eps_narrow;
  endfunction

  // Offset of the chain entry at the sync end, under one reading of the
  // armed state
  static function int chain_offset(ref longint value[], ref int lane_of[], ref longint metric[],
                                   ref bit may_arm[], ref longint head_re[], ref longint head_im[],
                                   ref longint tail_re[], ref longint tail_im[],
                                   input longint base, ref longint ends[$], output bit found,
                                   output bit tied, output string note);
    entry_t entries[$];
    int     end_entry = -1, peaks = 0, terms = 0;
    longint s_re = 0, s_im = 0, l_re = 0, l_im = 0;
    real    nearest = 3.0;
    int     e_l, e_s, eps;
    real    x_l, x_s;

    found = 0;
    tied  = 0;
    note  = "";
    walk(value, lane_of, metric, may_arm, entries);

    foreach (ends[j]) begin
      foreach (entries[i])
      if (r_abs(real'(entries[i].pos + base - ends[j] + 1)) < nearest) begin
        nearest   = r_abs(real'(entries[i].pos + base - ends[j] + 1));
        end_entry = i;
      end
      if (end_entry >= 0) break;
    end
    if (end_entry < 0) begin
      note = $sformatf("no chain entry at the sync end %0d", ends[0] - 1);
      return 0;
    end

    // Lag-256 and lag-128 sums over the latest 13 peaks before the end
    // entry. A peak's lag-256 term needs the peak before it among them.
    for (int i = end_entry - 1; i >= 0 && peaks < SUM_PEAKS; i--) begin
      longint p = entries[i].pos;
      longint prior = p - SEGMENT;
      if (entries[i].chain != entries[end_entry].chain) break;
      if (entries[i].fill) continue;
      peaks++;
      s_re += tail_re[p] * head_re[p-HALF] + tail_im[p] * head_im[p-HALF];
      s_im += tail_im[p] * head_re[p-HALF] - tail_re[p] * head_im[p-HALF];
      if (!entries[i].lag_term || peaks == SUM_PEAKS) continue;
      l_re += head_re[p-HALF] * head_re[prior-HALF] + head_im[p-HALF] * head_im[prior-HALF];
      l_re += tail_re[p] * tail_re[prior] + tail_im[p] * tail_im[prior];
      l_im += head_im[p-HALF] * head_re[prior-HALF] - head_re[p-HALF] * head_im[prior-HALF];
      l_im += tail_im[p] * tail_re[prior] - tail_re[p] * tail_im[prior];
      terms++;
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
endclass
