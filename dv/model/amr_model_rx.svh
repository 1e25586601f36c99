// ============================================================================
// amr_model_rx.svh : transaction-level receiver and expected soft bits
// ============================================================================

// ============================================================================
// Settings and results
// ============================================================================

class amr_model_rx_cfg;
  int  backoff             = 16;
  int  weak_shift          = 4;
  bit  window_enable       = 1;
  real im_beta_max         = 0.9375;
  real image_max           = 0.5;
  real spread_max          = 0.25;
  real offset_max          = 0.375;
  int  min_tones           = 64;
  int  llr_scale           = 16;
  int  dc_guard            = 4;
  int  slip_guard          = 10;
  bit  smooth_enable       = 1;
  real evm_erase           = 0.125;
  real evm_loss            = 0.25;
  int  evm_loss_count      = 16;
  int  hdr_fail_max        = 3;
  int  loop_kp             = 15;
  int  loop_ki             = 20;
  int  digital_gain        = 256;
  int  dc_shift            = 12;
  int  det_threshold       = 'h2666;
  int  det_plateau_min     = 48;

  // Offset error added to every estimate, so that a self-test can watch
  // the residual-offset loop remove it
  real eps_bias            = 0.0;

  // Latencies of the schedule that decide which symbols a loop delta and a
  // loop clear reach. A data symbol's delta is pending at the corrector 727
  // cycles after its delayed slot start, and a set is armed 575 cycles
  // after the last T2 sample reaches the input.
  int  loop_latency        = 727;
  int  arm_latency         = 575;

  // Sample-clock timing. A HDR or DATA symbol's timing state reaches the
  // frame controller publish_latency cycles after its delayed slot start
  // and takes effect four cycles later. A slot is created create_offset
  // cycles after its nominal start at the input.
  bit  timing_enable       = 1;
  int  timing_kt           = 1;
  int  timing_kr           = 4;
  real move_threshold      = 0.625;
  real move_back_threshold = 0.875;
  int  publish_latency     = 727;

  // A midamble pair's slip report reaches the equalizer and the frame
  // controller this many cycles after the pair's delayed slot start
  int  pair_report_latency = 900;
  int  create_offset       = 0;

  // A header's verdict reaches the frame controller this many cycles after
  // its delayed slot start, once its last data tone has been demapped
  int  verdict_latency     = 1056;

  // Input sample at which the receiver is disabled, or -1. A set that is
  // ready only after it is never armed, because lock is lost by then.
  longint disable_at       = -1;

  // Frame controller settings that act between superframes: N_DATA of the
  // active copy, HOLDOVER_MAX, and the samples at which CTRL.ENABLE goes
  // low and high again during the stream
  int     n_data           = 64;
  int     holdover_max     = 2;
  longint disabled_from    [$];
  longint disabled_to      [$];

  // Where the model finds no chain entry at any path's sync end, it cannot
  // form the coarse offset. A scenario on a channel of paths of similar
  // level sets coarse_fallback, and a superframe whose offset is not formed
  // then takes the channel's own offset in the coarse format, so that later
  // superframes keep a sound set, and is left out of the comparison.
  bit     coarse_fallback  = 0;

  // Superframes whose CE symbol is the first stored after a reset of the
  // design, which the model itself does not see
  int     fresh_sf         [$];

  // Relative band around the smoothing bound r = 2 sigma_n^2 within which
  // the design may choose either way, and the superframes whose CE symbol
  // takes the other choice in a second run
  real    choice_band      = 0.0;
  int     choice_flip      [$];

  // Slip tests whose two sums lie within 2^-8 of each other, where the
  // design may decide either way, and those that take the other outcome in
  // a second run. Each is named by slip_key().
  int     slip_flip        [$];

  // Smooth the first CE symbol as if one that allowed it had been stored
  // before. Not a state of the design. A self-test sets it to watch a
  // single superframe as it runs in steady state.
  bit     smooth_first     = 0;

  // A register write staged during superframe f - 1 reaches the units
  // behind the delay line with superframe f, whose index keys the value
  // that holds from there on
  int     staged_llr_scale [int];
  int     staged_dc_guard  [int];
  real    staged_evm_erase [int];
endclass

class amr_model_est;
  real   eps_c;
  bit    eps_c_tied;
  bit    eps_c_missing;
  string eps_c_note;
  real   eps_f;
  real   eps_hat;
  int    m;
  int    used;
  cplx_r beta0;
  cplx_r alpha;
  cplx_r beta;
  real   spread;
  bit    rejected;
  string reason;
  real   c[4];
  real   q;
endclass

class amr_model_sym_result;
  int    sf_index;
  int    data_index;
  int    modulation;
  bit    erased;
  bit    dont_care;
  bit    est_rejected;

  // A flagged input sample (specification 4.1) in the window, and where
  // the window holds none, one within a prefix of either edge
  bit    window_flagged;
  bit    edge_flagged;

  real   llr[];
  int    llr_q[];
  bit    llr_erased[];
  int    bits[];
  real   evm_db;
  real   pilot_evm;
  real   pilot_evm_pred;
  real   noise_factor;
  bit    pilots_valid;
  real   cpe;
  real   loop_delta;
  int    slot;
  int    win_offset;
  real   tau_p;
  real   tau;
  real   rate;
  real   fine;
  real   slope;
  int    slip;
  real   moved_evm;
  cplx_r eq[];

  // Slip test of a slope past the bound: |S'| / |S|, whether it lies in the
  // band where either outcome is allowed, and whether it failed
  real   slip_fit;
  bit    slip_tied;
  bit    straddle;

  // Pilot error sum, the pilots' MMSE bias sum and the predicted sum that
  // form the noise factor
  real   pilot_error;
  real   pilot_bias;
  real   pilot_predicted;

  // Error variance of each data tone without the DC residual after
  // equalization, and the power of the residual on the tones near DC over
  // the noise variance sigma_n^2
  real   noise_var[];
  real   dc_ratio[int];
  int    dc_centre;

  // MMSE gain of each data tone and the variance behind its soft bits
  real   gain[];
  real   llr_var[];
endclass

// Where the input-side schedule put a symbol
class amr_model_place;
  int     slot;
  int     w;
  int     win_offset;
  longint start;
  int     epoch;
  bit     erase;
endclass

// A timing state as the equalizer publishes it
class amr_model_timing;
  longint at;
  int     sf_index;
  int     slot;
  real    tau;
  real    rate;
  int     slip;
endclass

// One data symbol's turn through the residual-offset loop
class amr_model_loop_update;
  longint at;
  real    theta;
  bit     erased;
  bit     pending;
  real    delta;
endclass

class amr_model_sf_result;
  bit                  acquired;
  bit                  header_ok;
  int                  n_data;
  int                  modulation;
  int                  far_seq;
  bit                  est_rejected;
  bit                  ce_flagged;
  real                 sigma2;
  real                 noise_ratio;
  real                 resid;
  real                 distortion;
  bit                  smoothed;
  bit                  choice_tied;
  bit                  slip_tied;
  bit                  lock_first;
  bit                  unreported;
  bit                  lock_lost;
  int                  lost_index   = -1;
  amr_model_sym_result hdr;
  bit                  ch_given_up;
  bit                  ce_stored;
  int                  ce_w;
  cplx_r               dc;
  longint              dc_first;
  amr_model_est        est          [$];
  amr_model_sym_result sym          [$];
endclass

// ============================================================================
// Receiver
// ============================================================================

class amr_model_rx;
  localparam int LANES = 8;
  localparam int DELAY_CYCLES = 1152;
  localparam int CAPTURE_LEAD = 480;
  localparam real TURN_UNITS = 4294967296.0;

  // Frame controller timing: the confirmation window closes this many
  // cycles after the predicted pair start, and a slot's marker is issued
  // this many cycles after its nominal start
  localparam int CONFIRM_CYCLES = 104;
  localparam int MARKER_CYCLES = 96;

  // Superframes carried forward in holdover take indices from here, so
  // that they follow every superframe of the stream in the schedule's order
  localparam int HELD_INDEX = 1 << 16;

  // Tones on each side of DC whose residual is reported
  localparam int DC_REPORT_TONES = 16;

  // Filters of the channel smoother
  localparam int FILTER_LS = 0;
  localparam int FILTER_EDGE = 1;
  localparam int FILTER_THREE = 2;
  localparam int FILTER_FIVE = 3;

  amr_model_rx_cfg      cfg;
  amr_model_stream      st;
  amr_model_sf_result   result         [               $];

  // Active coefficient set and NCO, with the set's offset in the 2^-12
  // subcarrier units of EST_EPS
  bit                   set_valid;
  real                  set_c          [               4];
  real                  set_eps;
  real                  est_rad;
  real                  nco_rad;
  real                  nco_phase0;
  longint               nco_origin;

  // Gain-step compensation. The DC estimate is kept unrounded together with
  // the beat whose converter gain it was measured at, and every step since
  // scales it. The exponent e and the converter's own step count are
  // tabulated per beat from the steps and the points where e returns to 0.
  cplx_r                dc_est;
  longint               dc_beat;
  longint               zero_beat      [               $];
  int                   comp_exp       [];
  int                   conv_exp       [];
  bit                   comp_stale;
  cplx_r                iir;
  cplx_r                iir_trace      [longint];
  longint               iir_beat;
  longint               last_report;

  // Residual-offset loop, in 2^-32 turns a sample
  real                  loop_int;
  real                  loop_out;
  real                  corr_delta;
  amr_model_loop_update history        [               $];

  // Input-side schedule: grid of the acquisition sync, slots created since,
  // timing accumulator and window position
  bit                   locked;
  longint               grid;
  int                   slot_next;
  int                   lock_sf;
  real                  acc;
  int                   wpos;
  real                  rate_in;
  int                   w_ce[int];
  real                  a_ce[int];

  // Slip moves on the input side, and the slip erasure of the equalizer
  int                   epoch;
  int                   slip_wait;
  int                   move_slot;
  int                   last_dir;

  // Sync correction: a confirmed sync's whole-sample position against the
  // grid, and A when the superframe's PAIR slot was created
  bit                   sync_confirmed;
  longint               sync_offset;
  real                  pair_acc;
  int                   eq_slip_sf;
  int                   eq_slip_epoch;
  amr_model_place       place          [amr_model_symbol];

  // Equalizer timing loop and its published states. The midamble refresh
  // takes the latest published tau, which is the measured one.
  real                  tau;
  real                  rate;
  int                   tau_slot;
  real                  pub_tau;
  int                   pub_slot;
  amr_model_timing      published      [               $];
  int                   applied;

  // Channel state. A slip in the first symbol after a refresh loses the
  // store until the next CE, because the refreshed half may hold part of it.
  cplx_r                h[int];
  real                  sigma2;
  bit                   ch_lost;
  bit                   lost_watch;
  int                   lost_watch_sf;
  int                   lost_watch_epoch;

  // Last accepted total offset, in the coarse format, and whether the last
  // coarse offset lay within the arctangent's error of a rounding step
  real                  last_eps;
  bit                   coarse_tied;
  bit                   coarse_missing;
  string                coarse_note;

  // Noise ratio of the set in force, and the figures of the stored CE
  // symbol: the smoothing choice, the residual r and the distortion D of
  // each tone
  real                  set_q;
  bit                   smooth_next;
  bit                   smoothed;
  real                  last_ratio;
  bit                   choice_tied;
  real                  resid;
  real                  distortion     [int];

  // Slip tests decided inside their band, by slip_key()
  int                   slip_ties      [               $];

  // Smoothing band of the stored CE symbol, two tones inside the DC guard,
  // latched with its smoothing choice, and the filter that each tone took
  int                   guard_k0;
  int                   guard_width;
  int                   filter_of      [int];

  // Fields of the equalizer and demapper in force, each taken at the
  // boundary of the superframe being processed
  int                   llr_scale;
  int                   dc_guard;
  real                  evm_erase;

  // Data symbols in a row over the EVM-loss threshold, failed headers in a
  // row, and the lock losses they caused. A loss waits for the next
  // superframe's sync, which keeps the lock when it was reported before the
  // verdict.
  int                   evm_run;
  int                   header_run;
  int                   lock_losses;
  bit                   loss_waits;
  longint               loss_cycle;
  int                   late_losses;

  // Superframes carried forward in holdover, with the index of the stream
  // superframe that follows each, the losses of lock at an unconfirmed
  // prediction after holdover_max of them, and the cycle at which the
  // latest such loss or a disable entered SEARCH
  amr_model_sf_result   held           [               $];
  int                   held_before    [               $];
  int                   holdover_losses;
  int                   disable_losses;
  longint               search_from;

  function new(amr_model_stream st, amr_model_rx_cfg cfg = null);
    this.st  = st;
    this.cfg = cfg;
    if (this.cfg == null) this.cfg = new();
    reset();
  endfunction

  function void reset();
    set_valid = 0;
    set_c = '{1.0, 0.0, 0.0, 1.0};
    set_eps = 0.0;
    est_rad = 0.0;
    nco_rad = 0.0;
    nco_phase0 = 0.0;
    nco_origin = 0;
    dc_est = c_make(0.0, 0.0);
    dc_beat = 0;
    zero_beat.delete();
    comp_stale = 1;
    iir = c_make(0.0, 0.0);
    iir_beat = 0;
    iir_trace.delete();
    last_report = -1;
    last_eps = 0.0;
    loop_int = 0.0;
    loop_out = 0.0;
    corr_delta = 0.0;
    history.delete();
    locked = 0;
    grid = 0;
    slot_next = 0;
    lock_sf = 0;
    acc = 0.0;
    wpos = 0;
    rate_in = 0.0;
    w_ce.delete();
    a_ce.delete();
    epoch = 0;
    slip_wait = 0;
    move_slot = -1;
    last_dir = 0;
    sync_confirmed = 0;
    sync_offset = 0;
    pair_acc = 0.0;
    eq_slip_sf = -1;
    eq_slip_epoch = 0;
    place.delete();
    tau = 0.0;
    rate = 0.0;
    tau_slot = 0;
    pub_tau = 0.0;
    pub_slot = 0;
    published.delete();
    applied = 0;
    ch_lost = 0;
    lost_watch = 0;
    lost_watch_sf = 0;
    lost_watch_epoch = 0;
    set_q = 0.0;
    smooth_next = cfg.smooth_first;
    smoothed = 0;
    last_ratio = -1.0;
    choice_tied = 0;
    slip_ties.delete();
    resid = 0.0;
    distortion.delete();
    llr_scale = cfg.llr_scale;
    dc_guard = cfg.dc_guard;
    evm_erase = cfg.evm_erase;
    guard_k0 = 0;
    guard_width = smoothing_band(dc_guard);
    filter_of.delete();
    evm_run = 0;
    header_run = 0;
    lock_losses = 0;
    loss_waits = 0;
    loss_cycle = 0;
    late_losses = 0;
    held.delete();
    held_before.delete();
    holdover_losses = 0;
    disable_losses = 0;
    search_from = -1;
  endfunction

  // ==========================================================================
  // Sample access
  // ==========================================================================

  function cplx_r raw(longint n);
    cplx_r x = c_sub(c_make(st.adc_i[n], st.adc_q[n]), dc_at(n));
    int    e = comp_at(n);
    if (e == 0) return x;
    return c_scale(x, $pow(2.0, e));
  endfunction

  // A sample is flagged at the converter or when DC removal, the digital
  // gain and the step compensation take it past the 16-bit conditioned
  // range (specification 5.1)
  function bit cond_sat_at(longint n);
    cplx_r d = dc_at(n);
    real   scale = 16.0 * cfg.digital_gain / 256.0 * $pow(2.0, comp_at(n));
    real   re = (st.adc_i[n] - d.re) * scale;
    real   im = (st.adc_q[n] - d.im) * scale;
    return re > 32767.0 || re < -32768.0 || im > 32767.0 || im < -32768.0;
  endfunction

  // A rail that saturates in the corrector's matrix or derotation also
  // flags the sample (specification 5.4). Both round half up to 16 bits.
  // The set and NCO phase are those in force when the sample passes.
  function bit corr_sat_at(longint n);
    cplx_r d = dc_at(n);
    real   scale = 16.0 * cfg.digital_gain / 256.0 * $pow(2.0, comp_at(n));
    real   i = $floor((st.adc_i[n] - d.re) * scale + 0.5);
    real   q = $floor((st.adc_q[n] - d.im) * scale + 0.5);
    cplx_r y, z;
    y.re = $floor(set_c[0] * i + set_c[1] * q + 0.5);
    y.im = $floor(set_c[2] * i + set_c[3] * q + 0.5);
    if (y.re > 32767.0 || y.re < -32768.0 || y.im > 32767.0 || y.im < -32768.0) return 1;
    z = c_mul(y, c_expj(nco_at(n)));
    z.re = $floor(z.re + 0.5);
    z.im = $floor(z.im + 0.5);
    return z.re > 32767.0 || z.re < -32768.0 || z.im > 32767.0 || z.im < -32768.0;
  endfunction

  // ==========================================================================
  // Gain-step compensation
  // ==========================================================================

  function longint beats();
    return (st.length + LANES - 1) / LANES;
  endfunction

  // Table of e and of the converter's step count. A return to 0 acts
  // before a step that lands on the same beat.
  function void comp_build();
    longint zeros[$] = zero_beat;
    int     e = 0;
    int     g = 0;
    int     z = 0;
    int     k = 0;
    foreach (st.reset_at[r]) zeros.push_back(st.reset_at[r] / LANES);
    zeros.sort();
    comp_exp = new[beats()];
    conv_exp = new[beats()];
    for (longint b = 0; b < beats(); b++) begin
      while (z < zeros.size() && zeros[z] <= b) begin
        e = 0;
        z++;
      end
      while (k < st.step_at.size() && st.step_at[k] / LANES <= b) begin
        e += st.step_down[k] ? 1 : -1;
        g += st.step_down[k] ? -1 : 1;
        k++;
      end
      comp_exp[b] = e;
      conv_exp[b] = g;
    end
    comp_stale = 0;
  endfunction

  function longint beat_index(longint n);
    longint b = cycle_of(n);
    if (comp_stale) comp_build();
    return (b < 0) ? 0 : (b >= beats()) ? beats() - 1 : b;
  endfunction

  function int comp_at(longint n);
    if (st.step_at.size() == 0) return 0;
    return comp_exp[beat_index(n)];
  endfunction

  function int steps_at_beat(longint b);
    if (st.step_at.size() == 0) return 0;
    return conv_exp[beat_index(b * LANES)];
  endfunction

  // Estimate in force at sample n, scaled by every step since it was
  // taken, limited to the range of the lane mean and rounded half up to
  // whole output units (1/16 code)
  function cplx_r dc_at(longint n);
    int    shift = steps_at_beat(cycle_of(n)) - steps_at_beat(dc_beat);
    cplx_r d = dc_est;
    if (shift != 0) begin
      d = c_scale(d, $pow(2.0, shift));
      d.re = (d.re > 2047.0) ? 2047.0 : (d.re < -2048.0) ? -2048.0 : d.re;
      d.im = (d.im > 2047.0) ? 2047.0 : (d.im < -2048.0) ? -2048.0 : d.im;
    end
    return c_make($floor(d.re * 16.0 + 0.5) / 16.0, $floor(d.im * 16.0 + 0.5) / 16.0);
  endfunction

  // Power of the DC left after removal on tone k of the window from first,
  // after the corrector and derotation. The true offset comes from the
  // channel, so this serves only to report the residual, never to remove it.
  function real dc_residual_power(longint first, int k);
    cplx_r d = c_sub(st.channel.dc, dc_at(first));
    cplx_r c, sum;
    real   theta = nco_rad - 2.0 * PI * k / N_FFT;
    c.re = set_c[0] * d.re + set_c[1] * d.im;
    c.im = set_c[2] * d.re + set_c[3] * d.im;
    c = c_scale(c, $pow(2.0, comp_at(first)));

    // Geometric sum of the derotated constant over the window
    if (r_abs($sin(theta / 2.0)) < 1.0e-12) sum = c_make(N_FFT, 0.0);
    else sum = c_div(c_sub(c_make(1.0, 0.0), c_expj(N_FFT * theta)),
                     c_sub(c_make(1.0, 0.0), c_expj(theta)));
    return c_abs2(c) * c_abs2(sum);
  endfunction

  function bit step_lands_in(longint first_beat, longint last_beat);
    foreach (st.step_at[k])
    if (st.step_at[k] / LANES >= first_beat && st.step_at[k] / LANES <= last_beat) return 1;
    return 0;
  endfunction

  function bit reset_in(longint after_beat, longint last_beat, ref longint at);
    bit found = 0;
    foreach (st.reset_at[k])
    if (st.reset_at[k] / LANES > after_beat && st.reset_at[k] / LANES <= last_beat) begin
      at = st.reset_at[k] / LANES;
      found = 1;
    end
    return found;
  endfunction

  // Search-mode IIR up to the given beat. The scaling at a step takes the
  // place of the update of the beat before it.
  function void iir_run(longint to_beat);
    real k = $pow(2.0, -cfg.dc_shift);
    for (longint b = iir_beat; b < to_beat && b < beats(); b++) begin
      cplx_r m = c_make(0.0, 0.0);
      iir_trace[b] = iir;
      if (step_lands_in(b + 1, b + 1)) begin
        int last = -1;
        foreach (st.step_at[j]) if (st.step_at[j] / LANES == b + 1) last = j;
        iir = c_scale(iir, st.step_down[last] ? 0.5 : 2.0);
        iir.re = (iir.re > 2047.0) ? 2047.0 : (iir.re < -2048.0) ? -2048.0 : iir.re;
        iir.im = (iir.im > 2047.0) ? 2047.0 : (iir.im < -2048.0) ? -2048.0 : iir.im;
        continue;
      end
      for (int l = 0; l < LANES; l++)
      if (b * LANES + l < st.length)
        m = c_add(m, c_make(st.adc_i[b*LANES+l], st.adc_q[b*LANES+l]));
      m = c_scale(m, 1.0 / LANES);
      iir = c_add(iir, c_scale(c_sub(m, iir), k));
    end
    if (to_beat > iir_beat) iir_beat = to_beat;
  endfunction

  // IIR estimate that the conditioning subtracts from the samples of a beat
  // in search, rounded half up to whole output units
  function cplx_r iir_applied(longint b);
    cplx_r d = iir_trace.exists(b) ? iir_trace[b] : iir;
    return c_make($floor(d.re * 16.0 + 0.5) / 16.0, $floor(d.im * 16.0 + 0.5) / 16.0);
  endfunction

  // A search period ends at the report of the acquisition that closes it.
  // Its requests return e to 0 and its IIR gives the estimate that a step
  // in the report's window keeps. A reset starts a search period from a
  // zero estimate. After a rejected acquisition the IIR goes on from where
  // it stood.
  function void search_until(longint report_beat, longint from_beat, bit from_reset);
    foreach (st.request_at[r])
    if (st.request_at[r] / LANES >= from_beat && st.request_at[r] / LANES < report_beat) begin
      zero_beat.push_back(st.request_at[r] / LANES);
      comp_stale = 1;
    end
    if (from_reset) begin
      iir = c_make(0.0, 0.0);
      iir_beat = from_beat;
    end
    iir_run(report_beat);
  endfunction

  // The estimator's capture takes the conditioned stream, before the
  // corrector
  function bit flagged_in(longint first, longint count, bit corrected = 1);
    if (st.sat_in(first, count)) return 1;
    for (longint n = first; n < first + count; n++)
    if (n >= 0 && n < st.length && (cond_sat_at(n) || corrected && corr_sat_at(n))) return 1;
    return 0;
  endfunction

  function real nco_at(longint n);
    return nco_phase0 + nco_rad * real'(n - nco_origin);
  endfunction

  // New step from sample n on, with a continuous NCO phase
  function void retune(longint n);
    nco_phase0 = nco_at(n);
    nco_origin = n;
    nco_rad = est_rad + 2.0 * PI * corr_delta / TURN_UNITS;
  endfunction

  // Take a new set at sample n. The tracker's delta was formed under the
  // old estimate, so it is cleared and a pending one dropped.
  function void swap(longint n, amr_model_est e);
    est_rad = -2.0 * PI * e.eps_hat / N_FFT;
    corr_delta = 0.0;
    drop_pending(cycle_of(n) + DELAY_CYCLES);
    set_c = e.c;
    set_eps = to_format(e.eps_hat, 12);
    set_q = e.q;
    set_valid = 1;
    retune(n);
  endfunction

  function void fft_raw(longint first, ref cplx_r x[]);
    x = new[N_FFT];
    foreach (x[i]) begin
      x[i] = raw(first + i);
      if (cfg.window_enable) x[i] = c_scale(x[i], 0.54 - 0.46 * $cos(2.0 * PI * i / (N_FFT - 1)));
    end
    amr_fft::transform(x);
  endfunction

  function void fft_corrected(longint first, ref cplx_r x[]);
    x = new[N_FFT];
    foreach (x[i]) begin
      cplx_r r = raw(first + i);
      cplx_r y;
      y.re = set_c[0] * r.re + set_c[1] * r.im;
      y.im = set_c[2] * r.re + set_c[3] * r.im;
      x[i] = c_mul(y, c_expj(nco_at(first + i)));
    end
    amr_fft::transform(x);
  endfunction

  // Windows lie where the input-side schedule put the slot, back-off
  // samples before the nominal symbol start. A symbol that the schedule has
  // not placed, as in a unit test of the estimator, takes its nominal
  // position.
  function longint win_start(amr_model_symbol s, int which = 0);
    if (!place.exists(s)) return st.rx_pos(s.window_nominal(which)) - cfg.backoff;
    return place[s].start + s.window_nominal(which) - s.start - cfg.backoff;
  endfunction

  // First sample of a slot on the delayed side, after the back-off
  function longint slot_start(amr_model_symbol s);
    return win_start(s) - ((s.kind == KIND_PAIR) ? 2 * N_CP : N_CP);
  endfunction

  static function longint cycle_of(longint n);
    return (n >= 0) ? n / LANES : -((-n + LANES - 1) / LANES);
  endfunction

  // ==========================================================================
  // Input-side schedule
  // ==========================================================================

  static function real to_format(real x, int frac);
    real scale = $pow(2.0, frac);
    return $floor(x * scale + 0.5) / scale;
  endfunction

  // Lock decision at the sync slot that the detector found at det. A sync
  // within 2 samples of its prediction keeps the grid. One further off
  // moves the grid so that the window position lands on it, restarts A - W
  // at 0 and keeps the rate. Returns 1 for an acquisition from SEARCH.
  function bit follow_sync(longint det, int sf_index);
    longint predicted = grid + longint'(slot_next) * N_SLOT + wpos;
    longint miss;
    miss = (det > predicted) ? det - predicted : predicted - det;
    sync_confirmed = 0;
    if (locked && miss <= 2) begin
      sync_confirmed = cfg.timing_enable;
      sync_offset = det - grid - longint'(slot_next) * N_SLOT;
      return 0;
    end
    last_dir = 0;
    if (locked) begin
      grid = det - wpos - longint'(slot_next) * N_SLOT;
      acc  = wpos;
      return 0;
    end

    locked = 1;
    evm_run = 0;
    header_run = 0;
    grid = det;
    slot_next = 0;
    lock_sf = sf_index;
    epoch = 0;
    slip_wait = 0;
    move_slot = -1;
    acc = 0.0;
    wpos = 0;
    rate_in = 0.0;
    applied = published.size();
    return 1;
  endfunction

  // Create the next slot. Timing states that took effect before it reset
  // the accumulator, which then advances by the rate. Only SYNC, HDR and
  // DATA slots may move the window by one sample. A slip report from a
  // symbol of the current epoch and of the superframe still being created
  // waits for such a slot and moves W and
  // A there in place of the hysteresis, and the epoch advances. Reports
  // for slots created before that move, or arriving while it waits, are
  // dropped. Returns 1 when the slot was created while a slip waits.
  function bit create_slot(bit may_move, int sf_index, ref int slot);
    longint t = cycle_of(grid + longint'(slot_next) * N_SLOT) + cfg.create_offset;
    bit     waiting;
    while (applied < published.size() && published[applied].at + 4 <= t) begin
      amr_model_timing u = published[applied++];
      // A slip that is taken drops its own timing state, which belongs to a
      // slot before the move. One that is not taken, such as a slip of a
      // superframe that the schedule has left, is an ordinary report.
      if (u.slip != 0 && u.sf_index == sf_index && u.slot >= move_slot && slip_wait == 0) begin
        slip_wait = u.slip;
        continue;
      end
      if (slip_wait != 0 || u.slot < move_slot) continue;
      if (u.sf_index >= lock_sf && a_ce.exists(u.sf_index))
        acc = a_ce[u.sf_index] + u.tau + to_format(u.rate * (slot_next - 1 - u.slot), 16);
      rate_in = u.rate;
    end
    acc += to_format(rate_in, 16);
    waiting = (slip_wait != 0);
    if (may_move && slip_wait != 0) begin
      wpos += slip_wait;
      acc += slip_wait;
      slip_wait = 0;
      waiting   = 0;
      epoch++;
      move_slot = slot_next;
    end else if (may_move && cfg.timing_enable) begin
      // A move back against the latest one needs a wider bound, because
      // the sync correction moves A by up to 1/8 sample a superframe
      if (acc - wpos > ((last_dir < 0) ? cfg.move_back_threshold : cfg.move_threshold)) begin
        wpos++;
        last_dir = 1;
      end else if (acc - wpos < -((last_dir > 0) ? cfg.move_back_threshold : cfg.move_threshold)) begin
        wpos--;
        last_dir = -1;
      end
    end
    slot = slot_next++;
    return waiting;
  endfunction

  function void place_symbol(amr_model_symbol s, int sf_index);
    amr_model_place pl = new();
    int extra;
    pl.erase = create_slot(s.kind inside {KIND_SYNC, KIND_HDR, KIND_DATA}, sf_index, pl.slot);
    if (s.kind == KIND_PAIR && !s.midamble) pair_acc = acc;
    for (int i = 1; i < s.n_slots; i++) pl.erase |= create_slot(0, sf_index, extra);
    pl.epoch = epoch;
    pl.w = wpos;
    if (s.kind == KIND_CE) begin
      w_ce[sf_index] = wpos;
      a_ce[sf_index] = acc;

      // A confirmed sync pulls A a quarter of the way towards its position
      if (sync_confirmed && slip_wait == 0) begin
        real c = to_format((sync_offset - pair_acc) / 4.0, 16);
        acc += c;
        foreach (a_ce[k]) a_ce[k] += c;
      end
      sync_confirmed = 0;
    end
    pl.win_offset = w_ce.exists(sf_index) ? wpos - w_ce[sf_index] : 0;
    pl.start = grid + longint'(pl.slot) * N_SLOT + wpos;
    place[s] = pl;
  endfunction

  // ==========================================================================
  // Timing loop
  // ==========================================================================

  function real predict(int slot);
    int d = ((slot - tau_slot) % 256 + 256) % 256;
    if (!cfg.timing_enable) return 0.0;
    return to_format(tau + rate * d, 16);
  endfunction

  // Timing at a slot from the latest published state
  function real predict_published(int slot);
    int d = ((slot - pub_slot) % 256 + 256) % 256;
    if (!cfg.timing_enable) return 0.0;
    return to_format(pub_tau + rate * d, 16);
  endfunction

  // The CE symbol is the reference of its superframe
  function void timing_rebase(int slot, bit first);
    tau = 0.0;
    tau_slot = slot;
    pub_tau = 0.0;
    pub_slot = slot;
    if (first) rate = 0.0;
  endfunction

  static function real floor_format(real x, int frac);
    real scale = $pow(2.0, frac);
    return $floor(x * scale) / scale;
  endfunction

  static function real saturate(real x, real limit, int frac);
    if (x >= limit) return limit - $pow(2.0, -frac);
    if (x < -limit) return -limit;
    return x;
  endfunction

  // The residual is limited to one sample and rounded to 22 fractional
  // bits. The shifted terms round down, and tau and the rate saturate.
  function void timing_update(amr_model_symbol s, int sf_index, real tau_p, real fine, int slip);
    amr_model_timing u = new();
    real e = to_format((fine > 1.0) ? 1.0 : (fine < -1.0) ? -1.0 : fine, 22);
    if (!cfg.timing_enable) return;
    if (slip != 0) begin
      tau = saturate(tau_p + slip, 128.0, 16);
    end else begin
      tau  = saturate(tau_p + floor_format(e * $pow(2.0, -cfg.timing_kt), 16), 128.0, 16);
      rate = saturate(rate + floor_format(e * $pow(2.0, -cfg.timing_kr), 22), 0.125, 22);
    end
    tau_slot = place[s].slot;
    u.at = cycle_of(slot_start(s)) + DELAY_CYCLES + cfg.publish_latency;
    u.sf_index = sf_index;
    u.slot = tau_slot;

    // The published timing is the measured one, not the loop's filtered tau
    u.tau = (slip != 0) ? tau : saturate(tau_p + floor_format(e, 16), 128.0, 16);
    u.rate = rate;
    u.slip = slip;
    published.push_back(u);
    pub_tau  = u.tau;
    pub_slot = u.slot;
  endfunction

  // Rate of the latest state published by cycle t
  function real rate_at(longint t);
    for (int i = published.size() - 1; i >= 0; i--)
    if (published[i].at <= t) return published[i].rate;
    return 0.0;
  endfunction

  // ==========================================================================
  // Residual-offset loop
  // ==========================================================================

  // Update from a data symbol's common phase error theta. The integrator
  // adds first, and an erased symbol sends the held delta again.
  function void loop_step(amr_model_loop_update u);
    if (!u.erased) begin
      real e = u.theta / (2.0 * PI) * TURN_UNITS;
      loop_int += e * $pow(2.0, -cfg.loop_ki);
      loop_out = -(e * $pow(2.0, -cfg.loop_kp) + loop_int);
    end
    u.delta = loop_out;
  endfunction

  // A data symbol whose delayed slot starts in cycle t sends its delta,
  // which is pending at the corrector from t + loop_latency
  function void loop_measure(longint t, real theta, bit erased, ref real delta);
    amr_model_loop_update u = new();
    u.at = t + cfg.loop_latency;
    u.theta = theta;
    u.erased = erased;
    u.pending = 1;
    loop_step(u);
    while (history.size() > 0 && !history[0].pending && history[0].at < u.at - 16 * N_SLOT / LANES)
    void'(history.pop_front());
    history.push_back(u);
    delta = u.delta;
  endfunction

  // A new set armed in cycle t clears the integrator and the held delta.
  // Symbols that the equalizer finishes after t update the cleared loop
  // again, and their pending deltas are formed anew.
  function void loop_clear(longint t);
    loop_int = 0.0;
    loop_out = 0.0;
    foreach (history[i]) if (history[i].at > t) loop_step(history[i]);
    while (history.size() > 0 && history[0].at <= t) void'(history.pop_front());
  endfunction

  // The corrector takes the newest delta pending at a DATA slot start
  function void take_delta(longint t);
    foreach (history[i])
    if (history[i].pending && history[i].at <= t) begin
      corr_delta = history[i].delta;
      history[i].pending = 0;
    end
  endfunction

  function void drop_pending(longint t);
    foreach (history[i]) if (history[i].at <= t) history[i].pending = 0;
  endfunction

  // ==========================================================================
  // Coarse offset from the sync slot
  // ==========================================================================

  // The detector's coarse offset of section 5.2, from the conditioned
  // stream from 16 periods before the sync to past its end. The samples
  // take the DC estimate that the conditioning holds while the sync
  // passes, the IIR's in search and the last one loaded otherwise.
  function real coarse(amr_model_superframe sf, bit from_search);
    longint start = st.rx_pos(sf.sym[0].start) + N_SLOT;
    longint sync_end = start + strongest_path();
    longint first = sync_end - N_SLOT - 16 * 256;
    longint last = sync_end + 2 * 256;
    longint ends[$];
    real    power[$];
    byte    u_re[], u_im[];
    int     x_re[], x_im[];
    bit     found;
    int     value;

    // Over paths of similar level the sync's Ms can peak highest on a path
    // other than the strongest tap, and the chain then ends there. The
    // other paths' ends are tried in order of power.
    ends.push_back(sync_end);
    power.push_back(-1.0);
    foreach (st.channel.tap_delay[t]) begin
      longint e = start + st.channel.tap_delay[t];
      real    p = c_abs2(st.channel.tap_gain[t]);
      int     at = ends.size();
      if (e == sync_end || e < sync_end - 255 || e > sync_end + 255) continue;
      for (int j = ends.size() - 1; j > 0; j--) if (power[j] < p) at = j;
      ends.insert(at, e);
      power.insert(at, p);
    end

    if (first < 0) first = 0;
    first -= first % LANES;
    if (last > st.length) last = st.length;
    u_re = new[last - first];
    u_im = new[last - first];
    x_re = new[last - first];
    x_im = new[last - first];
    foreach (u_re[i]) begin
      longint n = first + i;
      cplx_r  d = from_search ? iir_applied(beat_index(n)) : dc_at(n);
      real    scale = 16.0 * cfg.digital_gain / 256.0 * $pow(2.0, comp_at(n));
      x_re[i] = int'($floor((st.adc_i[n] - d.re) * scale + 0.5));
      x_im[i] = int'($floor((st.adc_q[n] - d.im) * scale + 0.5));
      u_re[i] = (x_re[i] >= 0) ? 1 : -1;
      u_im[i] = (x_im[i] >= 0) ? 1 : -1;
    end
    value = amr_model_coarse::offset(u_re, u_im, x_re, x_im, first, ends, cfg.det_threshold,
                                     cfg.det_plateau_min, found, coarse_tied, coarse_note);
    coarse_missing = !found;
    if (!found && cfg.coarse_fallback) return coarse_format(st.channel.eps);
    if (!found)
      $error("model: coarse offset of the sync ending at %0d not formed, %s", sync_end, coarse_note);
    return real'(value) / 256.0;
  endfunction

  // ==========================================================================
  // IQ and offset estimate from a pair
  // ==========================================================================

  // The capture takes whole beats from lane 0 of the beat that holds sample
  // 480 of the pair slot, so it starts 32 to 39 samples ahead of T1. The
  // estimate depends on that lane, because a slip moves the pair off the
  // beat grid.
  function longint capture_start(amr_model_symbol s);
    longint first = place.exists(s) ? place[s].start : st.rx_pos(s.start);
    first += CAPTURE_LEAD;
    return first - (first % LANES);
  endfunction

  // A negative first takes T1 from the back-off window, as a unit test
  // that starts the capture there does
  function amr_model_est estimate(amr_model_symbol s, real eps_c, real rate = 0.0,
                                  longint first = -1);
    amr_model_est e = new();
    cplx_r r1[], r2[];
    int  used_bins[$];
    real p1       [$];
    real mean_p = 0.0, thr, p_sum;
    cplx_r rho_sum = c_make(0.0, 0.0), moose = c_make(0.0, 0.0), rho[$];
    longint w1 = (first < 0) ? win_start(s, 0) : first;
    int     mc = round_int(eps_c);

    fft_raw(w1, r1);
    fft_raw(w1 + N_FFT, r2);
    e.eps_c = eps_c;

    // Bins of the populated half, shifted by the coarse offset
    for (int kk = 1; kk <= K_MAX; kk++) begin
      int k = s.lower_half ? -kk : kk;
      int b = k + mc;
      if (b < 0 ? (-b < 12 || -b > 550) : (b < 12 || b > 550)) continue;
      used_bins.push_back(b);
      p1.push_back(c_abs2(r1[bin_of(b)]));
      mean_p += p1[$];
    end
    p_sum = mean_p;
    mean_p /= used_bins.size();
    thr = mean_p / real'(1 << cfg.weak_shift);

    // Ratio lanes and Moose sum
    foreach (used_bins[i]) begin
      int b = used_bins[i];
      cplx_r num, den;
      if (p1[i] < thr) continue;
      num = c_add(c_mul(r1[bin_of(-b)], r1[bin_of(b)]), c_mul(r2[bin_of(-b)], r2[bin_of(b)]));
      rho.push_back(c_scale(num, 1.0 / (c_abs2(r1[bin_of(b)]) + c_abs2(r2[bin_of(b)]))));
      rho_sum = c_add(rho_sum, rho[$]);
      moose   = c_add(moose, c_mul(c_conj(r1[bin_of(b)]), r2[bin_of(b)]));
    end
    e.used   = rho.size();

    // Noise ratio over every candidate bin, weak or not, because noise is
    // equal in every bin and the weak-tone test would keep only the strong
    // ones. C is summed in eight groups of |b|, so that the sample clock's
    // ramp across the band does not cancel part of it.
    begin
      real   p = 0.0, sum = 0.0;
      cplx_r group[8];
      foreach (group[j]) group[j] = c_make(0.0, 0.0);
      foreach (used_bins[i]) begin
        int b = used_bins[i];
        int j = (((b < 0) ? -b : b) - 12) / 67;
        if (j > 7) j = 7;
        p += p1[i] + c_abs2(r2[bin_of(b)]);
        group[j] = c_add(group[j], c_mul(c_conj(r1[bin_of(b)]), r2[bin_of(b)]));
      end
      foreach (group[j]) sum += $sqrt(c_abs2(group[j]));
      e.q = (sum > 0.0) ? (p - 2.0 * sum) / (2.0 * sum) : 0.0;
      if (e.q < 0.0) e.q = 0.0;
    end
    e.beta0  = c_scale(rho_sum, 1.0 / ((e.used > 0) ? e.used : 1));
    e.spread = 0.0;
    foreach (rho[i]) e.spread += c_abs2(c_sub(rho[i], e.beta0));
    e.spread /= (e.used > 0) ? e.used : 1;

    // Four fixed-point passes
    e.beta = e.beta0;
    repeat (4) begin
      real q = $sqrt(1.0 - e.beta.im * e.beta.im);
      e.alpha = c_make(q, -e.beta.re * e.beta.im / q);
      e.beta  = c_mul(e.beta0, c_conj(e.alpha));
    end

    // Offset
    e.eps_f = c_arg(moose) / (2.0 * PI);
    if (e.eps_f <= -0.5) e.eps_f += 1.0;

    // The timing step between T1 and T2 biases the Moose angle
    e.eps_f += ((s.lower_half ? -280.5 : 280.5) + mc) * rate / 2304.0;
    while (e.eps_f >= 0.5) e.eps_f -= 1.0;
    while (e.eps_f < -0.5) e.eps_f += 1.0;
    e.m = round_int(eps_c - e.eps_f);
    e.eps_hat = e.m + e.eps_f + cfg.eps_bias;

    // Coefficients
    begin
      real d = c_abs2(e.alpha) - c_abs2(e.beta);
      e.c[0] = (e.alpha.re - e.beta.re) / d;
      e.c[1] = (e.alpha.im - e.beta.im) / d;
      e.c[2] = -(e.alpha.im + e.beta.im) / d;
      e.c[3] = (e.alpha.re + e.beta.re) / d;
    end

    // Checks
    e.reason = "";
    if (r_abs(e.beta.im) > cfg.im_beta_max) e.reason = {e.reason, " im_beta"};
    if (c_abs2(e.beta) > cfg.image_max) e.reason = {e.reason, " image"};
    if (e.spread > cfg.spread_max) e.reason = {e.reason, " spread"};
    if (r_abs(eps_c - e.eps_hat) > cfg.offset_max) e.reason = {e.reason, " offset"};
    if (flagged_in(w1, 2 * N_FFT, 0)) e.reason = {e.reason, " flagged"};
    if (e.used < cfg.min_tones) e.reason = {e.reason, " weak_tones"};
    if (branch_off(s.lower_half, eps_c, mc, r1, r2, p_sum)) e.reason = {e.reason, " branch"};
    e.rejected = (e.reason != "");
    return e;
  endfunction

  // A coarse offset beyond 3.5 subcarriers may lie a whole branch off, and
  // the outer edge of the populated half then lies 8 bins from where eps_c
  // puts it. Above +3.5 an upper-half pair's true edge lies nearer to DC,
  // which empties the group just inside the expected edge, and below -3.5
  // it lies further out, which fills the group just outside. A lower-half
  // pair swaps the two. Each group holds the bins 2 to 6 from the edge, over
  // T1 and T2, against the T1 power p_sum of the candidate bins. A faded
  // inner group is kept while it holds a quarter of the deep group, 10 to 14
  // bins inside the edge, which is populated on either branch.
  static function bit branch_off(bit lower_half, real eps_c, int mc, ref cplx_r r1[],
                                 ref cplx_r r2[], input real p_sum);
    int  edge_bin = (lower_half ? -K_MAX : K_MAX) + mc;
    int  inward = lower_half ? 1 : -1;
    real g_in = 0.0, g_out = 0.0, g_deep = 0.0;
    bit  test_inner, test_outer;
    for (int d = 2; d <= 6; d++) begin
      int inner = bin_of(edge_bin + inward * d);
      int outer = bin_of(edge_bin - inward * d);
      g_in  += c_abs2(r1[inner]) + c_abs2(r2[inner]);
      g_out += c_abs2(r1[outer]) + c_abs2(r2[outer]);
    end
    for (int d = 10; d <= 14; d++) begin
      int deep = bin_of(edge_bin + inward * d);
      g_deep += c_abs2(r1[deep]) + c_abs2(r2[deep]);
    end
    test_inner = lower_half ? eps_c < -3.5 : eps_c > 3.5;
    test_outer = lower_half ? eps_c > 3.5 : eps_c < -3.5;
    if (test_inner) return 192.0 * g_in < p_sum && 4.0 * g_in < g_deep;
    if (test_outer) return 192.0 * g_out > p_sum;
    return 0;
  endfunction

  // Image left after correcting with an estimate, in dB below the signal
  static function real residual_image_db(amr_model_est e, cplx_r a, cplx_r b);
    cplx_r sig = c_sub(c_mul(c_conj(e.alpha), a), c_mul(e.beta, c_conj(b)));
    cplx_r img = c_sub(c_mul(c_conj(e.alpha), b), c_mul(e.beta, c_conj(a)));
    return db10(c_abs2(sig) / c_abs2(img));
  endfunction

  // ==========================================================================
  // Channel estimate
  // ==========================================================================

  // Tones of one half, i = 0 at the tone nearest DC
  static function int half_k(bit upper, int i);
    return upper ? i + 1 : -(i + 1);
  endfunction

  // Ramp of the back-off, removed before smoothing and put back after it
  function cplx_r ramp(int k);
    return c_expj(-2.0 * PI * k * cfg.backoff / N_FFT);
  endfunction

  // Tone nearest -eps_hat of the set in force, the centre of the DC guard
  function int guard_centre();
    return int'($floor(-set_eps + 0.5));
  endfunction

  static function int smoothing_band(int guard);
    return (guard > 2) ? guard - 2 : 0;
  endfunction

  function bit in_guard_band(int k);
    int d = k - guard_k0;
    return ((d < 0) ? -d : d) <= guard_width;
  endfunction

  // Return the squared 5-tap residual of one half of hl, tone by tone in
  // tone_resid and summed, and smooth the half in place when apply is set.
  // The residual takes the 5-tap values whatever the guard band. The
  // smoother works on runs of tones outside the guard band, so that DC, the
  // guard and the band edge all end a run.
  function real smooth_half(bit upper, bit apply, ref cplx_r hl[int], ref real tone_resid[K_MAX]);
    cplx_r flat[K_MAX], out[K_MAX];
    real resid = 0.0;
    int  first = 0;

    foreach (flat[i]) flat[i] = c_mul(hl[half_k(upper, i)], c_conj(ramp(half_k(upper, i))));

    foreach (flat[i]) begin
      tone_resid[i] = 0.0;
      if (i >= 2 && i <= K_MAX - 3) begin
        tone_resid[i] = c_abs2(c_sub(flat[i], five_tap(flat, i)));
        resid += tone_resid[i];
      end
    end

    // Runs between the guard band's tones
    for (int i = 0; i <= K_MAX; i++) begin
      if (i < K_MAX && !in_guard_band(half_k(upper, i))) continue;
      filter_run(upper, first, i - 1, flat, out);
      if (i < K_MAX) begin
        out[i] = flat[i];
        filter_of[half_k(upper, i)] = FILTER_LS;
      end
      first = i + 1;
    end

    if (apply) foreach (out[i]) hl[half_k(upper, i)] = c_mul(out[i], ramp(half_k(upper, i)));
    return resid;
  endfunction

  static function cplx_r five_tap(ref cplx_r flat[K_MAX], input int i);
    cplx_r inner = c_add(c_add(flat[i-1], flat[i]), flat[i+1]);
    return c_scale(c_add(c_add(flat[i-2], flat[i+2]), c_scale(inner, 2.0)), 0.125);
  endfunction

  // A run of five tones or more takes the one-sided filter that follows a
  // linear slope at both ends, (1 2 1) / 4 next to them and the 5-tap
  // filter inside. A shorter run keeps its least-squares values.
  function void filter_run(bit upper, int first, int last, ref cplx_r flat[K_MAX],
                           ref cplx_r out[K_MAX]);
    for (int i = first; i <= last; i++) begin
      int kind;
      if (last - first < 4) begin
        out[i] = flat[i];
        kind   = FILTER_LS;
      end else if (i == first || i == last) begin
        int    step = (i == first) ? 1 : -1;
        cplx_r near = c_add(c_scale(flat[i], 10.0), c_scale(flat[i+step], 6.0));
        cplx_r far = c_sub(c_scale(flat[i+2*step], 3.0), c_scale(flat[i+4*step], 3.0));
        out[i] = c_scale(c_add(near, far), 1.0 / 16.0);
        kind   = FILTER_EDGE;
      end else if (i == first + 1 || i == last - 1) begin
        out[i] = c_scale(c_add(c_add(flat[i-1], flat[i+1]), c_scale(flat[i], 2.0)), 0.25);
        kind   = FILTER_THREE;
      end else begin
        out[i] = five_tap(flat, i);
        kind   = FILTER_FIVE;
      end
      filter_of[half_k(upper, i)] = kind;
    end
  endfunction

  // LS estimate from the CE symbol. The noise variance comes from the
  // noise ratio of the set in force and the mean LS power over the tones
  // that the preamble pair populates. The choice to smooth rests on the
  // residual and noise variance of the CE symbol stored before this one.
  function void channel_from_ce(amr_model_symbol s, int sf_index);
    cplx_r y[];
    real   power = 0.0;

    fft_corrected(win_start(s), y);
    h.delete();
    foreach (amr_model_seq::active_k[a]) begin
      int k = amr_model_seq::active_k[a];
      h[k] = c_scale(y[bin_of(k)], amr_model_seq::ce_value(a));
    end

    // Mean power over the tones of the preamble pair
    for (int k = 12; k <= 550; k++) power += c_abs2(h[k]);
    power /= 539.0;

    // Noise variance, smoothing choice and the guard band that it keeps. A
    // choice whose ratio r / 2 sigma_n^2 lay within the band of the bound
    // may go either way.
    choice_tied = 0;
    if (sf_index inside {cfg.fresh_sf}) smooth_next = 0;
    else if (cfg.smooth_enable && last_ratio >= 0.0 &&
             r_abs(last_ratio - 1.0) <= cfg.choice_band) begin
      choice_tied = 1;
      if (sf_index inside {cfg.choice_flip}) smooth_next = !smooth_next;
    end
    sigma2 = set_q * power / (1.0 + set_q);
    smoothed = cfg.smooth_enable && smooth_next;
    guard_k0 = guard_centre();
    guard_width = smoothing_band(dc_guard);

    // Residual and distortion, measured whether or not the symbol is
    // smoothed. The distortion is taken in groups of 16 tones of each half.
    distortion.delete();
    resid = 0.0;
    for (int upper = 0; upper <= 1; upper++) begin
      real tone_resid[K_MAX];
      resid += smooth_half(upper, smoothed, h, tone_resid);
      for (int g = 0; g < K_MAX / 16; g++) begin
        real sum = 0.0, d;
        int  count = 0;
        for (int i = 16 * g; i < 16 * g + 16; i++)
        if (i >= 2 && i <= K_MAX - 3) begin
          sum += tone_resid[i];
          count++;
        end
        sum = sum / count / (46.0 / 64.0);
        d = ((sum > sigma2) ? sum - sigma2 : 0.0) * 46.0 / 64.0;
        // A one-sided filter passes a late path's error more strongly, 1.6
        // times at the band's ends and twice beside the guard band
        for (int i = 16 * g; i < 16 * g + 16; i++) begin
          int k = half_k(upper, i);
          if (filter_of[k] != FILTER_EDGE) distortion[k] = d;
          else distortion[k] = (i == 0 || i == K_MAX - 1) ? 1.6 * d : 2.0 * d;
        end
      end
    end
    resid = resid / (2 * (K_MAX - 4)) / (46.0 / 64.0);
    smooth_next = (resid <= 2.0 * sigma2);
    last_ratio = (sigma2 > 0.0) ? resid / (2.0 * sigma2) : -1.0;
  endfunction

  // Error variance of the stored estimate of tone k. The noise factor's
  // prediction takes the smoother's distortion limited to the noise.
  function real estimate_error(int k, bit distortion_limited = 0);
    real d;
    if (!smoothed) return sigma2;
    d = distortion[k];
    if (distortion_limited && d > sigma2) d = sigma2;
    case (filter_of[k])
      FILTER_EDGE:  return 0.60 * sigma2 + d;
      FILTER_THREE: return 0.375 * sigma2 + d;
      FILTER_FIVE:  return 0.22 * sigma2 + d;
      default:      return sigma2;
    endcase
  endfunction

  // Error variance of an equalized tone with noise factor f. A stream
  // without noise gives q = 0 and a variance of 0, so the variance is
  // floored to keep the LLRs finite. They then saturate.
  function real tone_variance(int k, real f = 1.0, bit distortion_limited = 0);
    real g = c_abs2(h[k]);
    real v = f * (sigma2 + estimate_error(k, distortion_limited)) * g / ((g + sigma2) ** 2);
    return (v > 1.0e-200) ? v : 1.0e-200;
  endfunction

  // Variance behind the soft bits of a tone equalized to y, with noise
  // factor f and timing rate r. The estimate's error is the same in every
  // symbol and scales with the point sent, so its share of v(k) is taken at
  // the tone's own power, floored at 1. The noise factor is found on
  // unit-power pilots, so its excess is taken at the peak power of 1024-QAM.
  localparam real PEAK_POWER = 23.0 / 8.0;

  function real llr_variance(int k, cplx_r y, real f, real r);
    real e = estimate_error(k);
    real share = (sigma2 + e > 0.0) ? e / (sigma2 + e) : 0.0;
    real power = c_abs2(y);
    real g = c_abs2(h[k]);
    real leak = 0.0;
    if (power < 1.0) power = 1.0;

    // Sample-clock leakage, taken once as fresh leakage and once at the
    // tone's power for the part frozen into H
    if (g + sigma2 > 0.0)
      leak = (1.0 + power) * clock_leakage(k, r) * g * g / ((g + sigma2) ** 2);

    return (1.0 + share * (power - 1.0) + (f - 1.0) * PEAK_POWER) * tone_variance(k) + leak;
  endfunction

  // Share of a tone's power spread into its neighbours by the rate r
  function real clock_leakage(int k, real r);
    real turn = 2.0 * PI * k * r / N_SLOT;
    return turn * turn / 12.0;
  endfunction

  // MMSE gain on the point sent, y = g s + n
  function real mmse_gain(int k);
    real g = c_abs2(h[k]);
    return (g + sigma2 > 0.0) ? g / (g + sigma2) : 0.0;
  endfunction

  // The demapper measures y against the points scaled by the MMSE gain.
  // The same metric is the distance of y / g from the unit points, weighted
  // by g^2 / sigma^2. A tone without signal then carries no confidence.
  function void soft_bits(int k, cplx_r y, int m, real variance, ref real llr[]);
    real g = mmse_gain(k);
    if (g <= 0.0) begin
      llr = new[m];
      foreach (llr[i]) llr[i] = 0.0;
      return;
    end
    amr_model_seq::llr_tone(c_scale(y, 1.0 / g), m, variance / (g * g), llr);
  endfunction

  // Midamble refresh of the populated half from T1 alone, with the pair's
  // timing ramp removed and smoothed when the CE symbol was, then rotated
  // onto the stored half. The noise figures stay. A pair in a slip interval, or
  // of the epoch of a slip that the equalizer found, does not refresh. A
  // pair whose slope against the stored half shows a slip does not
  // refresh either, and reports the slip.
  function void refresh(amr_model_symbol s, int sf_index);
    cplx_r y1[];
    cplx_r hp[int];
    cplx_r align = c_make(0.0, 0.0), part_a = c_make(0.0, 0.0), part_b = c_make(0.0, 0.0);
    real ramp_tau = predict_published(place[s].slot) - place[s].win_offset;
    real slope;
    real tone_resid[K_MAX];
    int  slip;
    if (ch_lost || place[s].erase || (eq_slip_sf == sf_index && eq_slip_epoch == place[s].epoch))
      return;
    fft_corrected(win_start(s, 0), y1);
    for (int kk = 1; kk <= K_MAX; kk++) begin
      int k = s.lower_half ? -kk : kk;
      hp[k] = c_scale(y1[bin_of(k)], amr_model_seq::train_value(k, s.lower_half));
      hp[k] = c_mul(hp[k], c_expj(2.0 * PI * k * ramp_tau / N_FFT));
    end
    void'(smooth_half(!s.lower_half, smoothed, hp, tone_resid));

    // Slope between the halves of the half band nearer and further from
    // k = -560, 280 tones apart, in 2^-16 turns
    foreach (hp[k]) begin
      cplx_r z = c_mul(hp[k], c_conj(h[k]));
      align = c_add(align, z);
      if (k <= -281 || (k >= 1 && k <= 280)) part_a = c_add(part_a, z);
      else part_b = c_add(part_b, z);
    end
    slope = (c_arg(part_b) - c_arg(part_a)) / (2.0 * PI) * 65536.0;
    if (slope >= 32768.0) slope -= 65536.0;
    if (slope < -32768.0) slope += 65536.0;
    slip = (slope < -4480.0) ? 1 : (slope > 4480.0) ? -1 : 0;
    if (slip != 0) begin
      pair_slip(s, sf_index, slip);
      return;
    end

    foreach (hp[k]) h[k] = c_mul(hp[k], c_expj(-c_arg(align)));
    lost_watch = 1;
    lost_watch_sf = sf_index;
    lost_watch_epoch = place[s].epoch;
  endfunction

  // The equalizer moves tau by the slip when the pair's report arrives and
  // publishes it, and erases the later symbols of the pair's epoch
  function void pair_slip(amr_model_symbol s, int sf_index, int slip);
    amr_model_timing u = new();
    if (!cfg.timing_enable) return;
    tau = saturate(tau + slip, 128.0, 16);
    u.at = cycle_of(slot_start(s)) + DELAY_CYCLES + cfg.pair_report_latency + 1;
    u.sf_index = sf_index;
    u.slot = tau_slot;
    u.tau = tau;
    u.rate = rate;
    u.slip = slip;
    published.push_back(u);
    pub_tau  = u.tau;
    pub_slot = u.slot;
    eq_slip_sf = sf_index;
    eq_slip_epoch = place[s].epoch;
  endfunction

  // ==========================================================================
  // Equalization of a header or data symbol
  // ==========================================================================

  // Pilots equalized with the timing ramp ramp_tau removed, their common
  // phase error and their EVM after it
  function void pilot_phase(ref cplx_r y[], input real ramp_tau, ref cplx_r z[N_PILOT],
                            output real cpe, output real evm);
    cplx_r common = c_make(0.0, 0.0), rot;
    foreach (amr_model_seq::pilot_k[p]) begin
      int k = amr_model_seq::pilot_k[p];
      z[p] = c_mul(mmse(y[bin_of(k)], h[k]), c_expj(2.0 * PI * k * ramp_tau / N_FFT));
      z[p] = c_scale(z[p], amr_model_seq::pilot_value(p));
      common = c_add(common, z[p]);
    end
    cpe = c_arg(common);
    rot = c_expj(-cpe);
    evm = 0.0;
    foreach (z[p]) evm += c_abs2(c_sub(c_mul(z[p], rot), c_make(1.0, 0.0)));
    evm /= N_PILOT;
  endfunction

  // Key of a header (data_index -1) or data symbol's slip test
  static function int slip_key(int sf_index, int data_index);
    return sf_index * 2048 + data_index + 1;
  endfunction

  // Slip test of the slip s1 that a slope past the bound names. The pilots
  // z, with the predicted ramp and their known values removed, fit the
  // ramp moved by s1 better when they sum to more turned by it. Within
  // 2^-8 of |S| either outcome is allowed, so such a test is recorded and
  // a second run takes the other outcome.
  function bit slip_test(int sf_index, int data_index, ref cplx_r z[N_PILOT], input int s1,
                         amr_model_sym_result r);
    cplx_r plain = c_make(0.0, 0.0), moved = c_make(0.0, 0.0);
    real plain_abs, moved_abs;
    bit fits;
    foreach (amr_model_seq::pilot_k[p]) begin
      int k = amr_model_seq::pilot_k[p];
      plain = c_add(plain, z[p]);
      moved = c_add(moved, c_mul(z[p], c_expj(2.0 * PI * k * s1 / N_FFT)));
    end
    plain_abs = $sqrt(c_abs2(plain));
    moved_abs = $sqrt(c_abs2(moved));
    fits = moved_abs > plain_abs;
    r.slip_fit = (plain_abs > 0.0) ? moved_abs / plain_abs : 0.0;
    r.slip_tied = r_abs(moved_abs - plain_abs) < plain_abs / 256.0;
    if (r.slip_tied) begin
      slip_ties.push_back(slip_key(sf_index, data_index));
      if (slip_key(sf_index, data_index) inside {cfg.slip_flip}) fits = !fits;
      $display("model: superframe %0d symbol %0d slip test of %0d tied at |S'| / |S| = %.5f, %s",
               sf_index, data_index, s1, r.slip_fit, fits ? "slip taken" : "no slip");
    end
    return fits;
  endfunction

  // Equalized data tones and their error variance. The pilots, with the
  // predicted timing ramp removed, give the common phase error, the pilot
  // EVM and both slopes, and update the timing loop unless the symbol is
  // erased. The data tones take the ramp of the updated timing. A header
  // whose own pilots show a slip is kept when its moved EVM is within the
  // erasure threshold. Its common phase and tones are then taken again
  // with the moved tau, and the CRC decides.
  function void equalize(amr_model_symbol s, int sf_index, bit erase_in, amr_model_sym_result r,
                         ref real var_eq[], input bit header = 0);
    cplx_r y[], z[N_PILOT];
    cplx_r neighbours = c_make(0.0, 0.0);
    real a_sum = 0.0, b_sum = 0.0, ramp_tau;
    int bound;
    bit slip_erased;
    amr_model_place pl = place[s];

    fft_corrected(win_start(s), y);
    r.slot = pl.slot;
    r.win_offset = pl.win_offset;
    r.tau_p = predict(pl.slot);

    // Pilots
    pilot_phase(y, r.tau_p - pl.win_offset, z, r.cpe, r.pilot_evm);
    for (int p = 1; p < N_PILOT; p++) neighbours = c_add(neighbours, c_mul(z[p], c_conj(z[p-1])));
    erase_in |= pl.erase;
    slip_erased = (eq_slip_sf == sf_index && eq_slip_epoch == pl.epoch);
    r.pilots_valid = !(erase_in || slip_erased);
    r.erased = erase_in || slip_erased || r.pilot_evm > evm_erase;

    // Coarse slope in 2^-16 turns per 20 tones, fine residual in samples.
    // A slope past the bound names the slip s1 that the slip test judges.
    r.slope = c_arg(neighbours) / (2.0 * PI) * 65536.0;
    bound = (r.slope < -320.0) ? 1 : (r.slope > 320.0) ? -1 : 0;
    if (erase_in || slip_erased) bound = 0;
    for (int p = N_PILOT / 2; p < N_PILOT; p++) begin
      int    k = amr_model_seq::pilot_k[p];
      cplx_r pair = c_mul(z[p], c_conj(z[N_PILOT-1-p]));
      a_sum += k * pair.im;
      b_sum += real'(k) * k * pair.re;
    end
    r.fine = (b_sum > 0.0) ? -(N_FFT / (4.0 * PI)) * a_sum / b_sum : 0.0;

    // Slip test
    r.slip = bound;
    if (bound != 0) begin
      bit fits = slip_test(sf_index, s.data_index, z, bound, r);
      if (!fits) begin
        r.slip     = 0;
        r.straddle = 1;
        r.erased   = 1;
      end
    end

    // A residual beyond a quarter sample without a slip comes from a window
    // across a slip. The symbol is erased and the loop holds, so that the
    // next symbol or pair sees the whole slip.
    if (r.slip == 0 && cfg.timing_enable && (r.fine > 0.25 || r.fine < -0.25)) r.erased = 1;

    // A slope past the bound or a quarter-sample residual in the header's
    // pilots gives up the channel taken by its CE symbol, whether the
    // header is kept or not and whether or not the slope passed the test
    if (header && r.pilots_valid &&
        (bound != 0 || cfg.timing_enable && (r.fine > 0.25 || r.fine < -0.25)))
      ch_lost = 1;

    // A header with a slip is judged by its pilot EVM under the moved ramp.
    // Over the erasure threshold it is erased, reports no slip and holds
    // the loop.
    if (header && r.slip != 0) begin
      real moved_cpe, moved_evm;
      cplx_r moved_z[N_PILOT];
      if (cfg.timing_enable)
        pilot_phase(y, r.tau_p + r.slip - pl.win_offset, moved_z, moved_cpe, moved_evm);
      else moved_evm = r.pilot_evm;
      r.moved_evm = moved_evm;
      if (moved_evm > evm_erase) begin
        r.slip   = 0;
        r.erased = 1;
      end
    end

    // A slip moves tau even when the pilot EVM erases its symbol, and erases
    // every later symbol of the superframe until the window moves
    if (r.slip != 0) begin
      timing_update(s, sf_index, r.tau_p, r.fine, r.slip);
      r.erased = 1;
      eq_slip_sf = sf_index;
      eq_slip_epoch = pl.epoch;
      if (header) begin
        pilot_phase(y, tau - pl.win_offset, z, r.cpe, r.pilot_evm);
        r.erased = 0;
      end
    end else if (!r.erased) begin
      timing_update(s, sf_index, r.tau_p, r.fine, 0);
    end
    r.tau = tau;
    r.rate = cfg.timing_enable ? rate : 0.0;
    ramp_tau = (r.erased ? r.tau_p : tau) - pl.win_offset;
    if (!cfg.timing_enable) ramp_tau = 0.0;

    // Noise factor. The pilot error sum less the bias (1 - g)^2 that the
    // MMSE filter leaves on each pilot, against the sum that the CE figures
    // predict.
    r.pilot_error = r.pilot_evm * N_PILOT;
    r.pilot_bias = 0.0;
    r.pilot_predicted = 0.0;
    foreach (amr_model_seq::pilot_k[p]) begin
      int k = amr_model_seq::pilot_k[p];
      r.pilot_bias += (1.0 - mmse_gain(k)) ** 2;
      r.pilot_predicted += tone_variance(k, 1.0, 1);
    end
    r.pilot_evm_pred = r.pilot_predicted / N_PILOT;
    r.noise_factor = 1.0;
    if (!header && !r.erased && r.pilot_error - r.pilot_bias > r.pilot_predicted)
      r.noise_factor = (r.pilot_error - r.pilot_bias) / r.pilot_predicted;

    // Data tones
    r.eq   = new[N_DATA_TONE];
    var_eq = new[N_DATA_TONE];
    foreach (amr_model_seq::data_k[d]) begin
      int k = amr_model_seq::data_k[d];
      r.eq[d]   = clip_tone(c_mul(mmse(y[bin_of(k)], h[k]),
                                  c_expj(2.0 * PI * k * ramp_tau / N_FFT - r.cpe)));
      var_eq[d] = llr_variance(k, r.eq[d], r.noise_factor, r.rate);
    end
  endfunction

  function cplx_r mmse(cplx_r y, cplx_r hk);
    return clip_tone(c_scale(c_mul(y, c_conj(hk)), 1.0 / (c_abs2(hk) + sigma2)));
  endfunction

  // Equalized tones saturate each rail just below 4 (13 fractional bits),
  // after the filter and again after the phase rotation
  static function cplx_r clip_tone(cplx_r y);
    real top = 32767.0 / 8192.0;
    return c_make((y.re > top) ? top : (y.re < -top) ? -top : y.re,
                  (y.im > top) ? top : (y.im < -top) ? -top : y.im);
  endfunction

  // The copies are summed from the 6-bit LLRs that the demapper sends to
  // the frame controller, so saturated tones weigh no more than 31
  function bit decode_header(amr_model_symbol s, int sf_index, amr_model_sf_result res);
    amr_model_sym_result        r = new();
    real                        var_eq    [];
    real                        acc_bit   [64];
    bit                  [63:0] w;
    equalize(s, sf_index, 0, r, var_eq, 1);
    res.hdr = r;
    res.ch_given_up = ch_lost;
    foreach (acc_bit[i]) acc_bit[i] = 0.0;
    for (int d = 0; d < N_DATA_TONE; d++) begin
      int  hbit = (d < 1024) ? (d % 64) : 0;
      real l = 4.0 * mmse_gain(amr_model_seq::data_k[d]) * r.eq[d].re / var_eq[d];
      acc_bit[hbit] += quantize(l) * amr_model_seq::bpsk(amr_model_seq::hdr_scr[d]);
    end
    foreach (acc_bit[i]) w[63-i] = (acc_bit[i] < 0.0);

    // An erased header (pilot EVM, fine residual, a slip earlier in its
    // epoch, or a slot created while a slip waits) carries no soft bits, so
    // every copy sums to zero, each bit decides 1 and the CRC fails
    if (r.erased) w = '1;
    res.n_data = int'(w[63:54]) + 1;
    res.modulation = int'(w[53:51]);
    res.far_seq = int'(w[50:43]);
    return (amr_model_seq::crc16(w[63:16]) == w[15:0]) && res.modulation <= 5;
  endfunction

  // A data symbol passes through both loops. Its soft bits are formed only
  // when the header passed.
  function amr_model_sym_result data_symbol(amr_model_symbol s, amr_model_sf_result res,
                                            int sf_index);
    amr_model_sym_result r = new();
    real var_eq[], l[];
    int     m = amr_model_seq::bits_of(res.modulation);
    int     k0;
    real    err = 0.0;
    longint w = win_start(s);
    bit     flagged;

    r.window_flagged = flagged_in(w, N_FFT);
    r.edge_flagged = !r.window_flagged &&
        (flagged_in(w - N_CP, N_CP) || flagged_in(w + N_FFT, N_CP));
    flagged = r.window_flagged || res.ce_flagged || ch_lost;

    r.sf_index = sf_index;
    r.data_index = s.data_index;
    r.modulation = res.modulation;
    r.bits = s.bits;
    r.est_rejected = res.est_rejected;

    // A flag within the prefix of either edge may fall inside the design's
    // own window, whose start can differ from the model's
    r.dont_care = !flagged && r.edge_flagged;
    if (st.channel.slip_at >= 0 && w + N_FFT > st.channel.slip_at - N_SLOT &&
        w < st.channel.slip_at + cfg.slip_guard * N_SLOT)
      r.dont_care = 1;

    equalize(s, sf_index, flagged, r, var_eq);
    loop_measure(cycle_of(slot_start(s)) + DELAY_CYCLES, r.cpe, r.erased, r.loop_delta);

    // Noise and DC residual of the tones, for the reports near DC
    r.noise_var = new[N_DATA_TONE];
    foreach (amr_model_seq::data_k[d]) r.noise_var[d] = tone_variance(amr_model_seq::data_k[d]);
    for (int k = -DC_REPORT_TONES; k <= DC_REPORT_TONES; k++)
    if (k != 0 && sigma2 > 0.0) r.dc_ratio[k] = dc_residual_power(w, k) / sigma2;
    if (!res.header_ok) return r;

    r.llr        = new[m * N_DATA_TONE];
    r.llr_q      = new[m * N_DATA_TONE];
    r.llr_erased = new[m * N_DATA_TONE];
    // DC guard around the tone nearest -eps_hat of the set in force. The
    // tones just beside it take twice their variance.
    k0 = guard_centre();
    r.dc_centre = k0;
    r.gain = new[N_DATA_TONE];
    r.llr_var = new[N_DATA_TONE];
    foreach (r.eq[d]) begin
      int k = amr_model_seq::data_k[d];
      int from_centre = (k < k0) ? k0 - k : k - k0;
      bit near_dc = from_centre <= dc_guard;
      r.gain[d] = mmse_gain(k);
      r.llr_var[d] = (from_centre == dc_guard + 1) ? 2.0 * var_eq[d] : var_eq[d];
      soft_bits(k, r.eq[d], m, r.llr_var[d], l);
      foreach (l[i]) begin
        r.llr[m*d+i]        = near_dc ? 0.0 : l[i];
        r.llr_q[m*d+i]      = near_dc ? 0 : quantize(l[i]);
        r.llr_erased[m*d+i] = near_dc;
      end
      err += c_abs2(c_sub(r.eq[d], amr_model_seq::map_point(s.bits, m * d, m)));
    end
    r.evm_db = db10(err / N_DATA_TONE);
    return r;
  endfunction

  // Cycle in which a set estimated from a pair is armed
  function longint arm_cycle(amr_model_symbol s);
    return cycle_of(win_start(s, 1) + N_FFT - 1) + cfg.arm_latency;
  endfunction

  function bit armed(amr_model_symbol s);
    return cfg.disable_at < 0 || arm_cycle(s) < cycle_of(cfg.disable_at);
  endfunction

  static function real coarse_format(real eps);
    return round_int(eps * 256.0) / 256.0;
  endfunction

  function int quantize(real l);
    real x = l * llr_scale / 16.0;
    if (x > 31.0) return 31;
    if (x < -31.0) return -31;
    return round_int(x);
  endfunction

  // ==========================================================================
  // EVM of the equalized data tones
  // ==========================================================================

  // Mean of |eq - sent point|^2 over the data tones of every data symbol of
  // a superframe that is neither erased nor left out of the comparison.
  // A positive k_limit keeps the tones with |k| <= k_limit, a negative one
  // the tones with |k| > -k_limit, and zero keeps all. Returns 0 dB when
  // no tone is counted.
  function real evm_db(int sf_index, int k_limit = 0);
    real sum = 0.0;
    int  count = 0;
    evm_sum(sf_index, k_limit, 0, sum, count);
    return (count > 0) ? db10(sum / count) : 0.0;
  endfunction

  // The same for one data tone k over the same symbols
  function real tone_evm_db(int sf_index, int k);
    real sum = 0.0;
    int  count = 0;
    evm_sum(sf_index, 0, k, sum, count);
    return (count > 0) ? db10(sum / count) : 0.0;
  endfunction

  function void evm_sum(int sf_index, int k_limit, int k_only, ref real sum, ref int count);
    amr_model_sf_result res;
    if (sf_index < 0 || sf_index >= result.size()) return;
    res = result[sf_index];
    foreach (res.sym[j]) begin
      amr_model_sym_result r = res.sym[j];
      int m = amr_model_seq::bits_of(r.modulation);
      if (r.erased || r.dont_care) continue;
      foreach (r.eq[d]) begin
        int k = amr_model_seq::data_k[d];
        int ak = (k < 0) ? -k : k;
        if (k_only != 0 && k != k_only) continue;
        if (k_limit > 0 && ak > k_limit) continue;
        if (k_limit < 0 && ak <= -k_limit) continue;
        sum += c_abs2(c_sub(r.eq[d], amr_model_seq::map_point(r.bits, m * d, m)));
        count++;
      end
    end
  endfunction

  // ==========================================================================
  // Whole stream
  // ==========================================================================

  function void run();
    result.delete();
    foreach (st.sf[i]) result.push_back(run_superframe(st.sf[i], i));
  endfunction

  // The detector's report comes at the strongest path's time
  function int strongest_path();
    int  best = 0;
    real power = -1.0;
    foreach (st.channel.tap_delay[t])
    if (c_abs2(st.channel.tap_gain[t]) > power) begin
      power = c_abs2(st.channel.tap_gain[t]);
      best  = st.channel.tap_delay[t];
    end
    return best;
  endfunction

  // The reported sync end is that of the earliest path 8 to 255 samples
  // ahead of the strongest with at least an eighth of its power
  function int first_path();
    int  strongest = strongest_path();
    int  first = strongest;
    real power = 0.0;
    foreach (st.channel.tap_delay[t])
    if (st.channel.tap_delay[t] == strongest) power = c_abs2(st.channel.tap_gain[t]);
    foreach (st.channel.tap_delay[t])
    if (st.channel.tap_delay[t] <= strongest - 8 && st.channel.tap_delay[t] >= strongest - 255 &&
        st.channel.tap_delay[t] < first && c_abs2(st.channel.tap_gain[t]) >= power / 8.0)
      first = st.channel.tap_delay[t];
    return first;
  endfunction

  // First sample of the sync-slot DC mean, placed in the slot as the
  // conditioning places its window relative to the detector's report
  localparam int DC_SAMPLES = 1792;
  function longint dc_window(amr_model_superframe sf);
    longint sync = st.rx_pos(sf.sym[0].start) + strongest_path();
    longint lane = (sync + N_SLOT) % 8;
    return (lane == 0) ? sync + 288 : sync + 296 - lane;
  endfunction

  // DC of the sync-slot window from first, in codes. Within 80/256
  // subcarrier of a multiple of 8 of reported coarse offset the plain mean,
  // otherwise the least-squares fit over the seven period sums that removes
  // the sync and its image, both turning by pi eps_c / 4 a period.
  function cplx_r sync_dc(longint first, real eps_c);
    cplx_r period[7], e[4], s0, sc, d;
    real   c[4];
    real   theta = PI * eps_c / 4.0;
    real   c1, c2, det;

    foreach (period[p]) begin
      period[p] = c_make(0.0, 0.0);
      for (longint n = first + 256 * p; n < first + 256 * (p + 1); n++)
        period[p] = c_add(period[p], c_make(st.adc_i[n], st.adc_q[n]));
    end
    if (r_abs(eps_c) < 80.0 / 256.0 || r_abs(eps_c) > 1968.0 / 256.0)
      d = c_scale(c_add(c_add(c_add(period[0], period[1]), c_add(period[2], period[3])),
                        c_add(c_add(period[4], period[5]), period[6])), 1.0 / DC_SAMPLES);
    else begin
      // Weights rounded to 2^-15, as the conditioning holds them
      c[0] = 1.0;
      for (int q = 1; q <= 3; q++) c[q] = $floor($cos(q * theta) * 32768.0 + 0.5) / 32768.0;
      e[0] = period[3];
      for (int q = 1; q <= 3; q++) e[q] = c_add(period[3+q], period[3-q]);
      c1 = 1.0 + 2.0 * (c[1] + c[2] + c[3]);
      c2 = 1.0 + 2.0 * (c[1] * c[1] + c[2] * c[2] + c[3] * c[3]);
      s0 = c_make(0.0, 0.0);
      sc = c_make(0.0, 0.0);
      foreach (e[q]) begin
        s0 = c_add(s0, e[q]);
        sc = c_add(sc, c_scale(e[q], c[q]));
      end
      det = 7.0 * c2 - c1 * c1;
      d = c_scale(c_sub(c_scale(s0, c2), c_scale(sc, c1)), 1.0 / (256.0 * det));
    end

    // Range of the lane mean
    d.re = (d.re > 2047.0) ? 2047.0 : (d.re < -2048.0) ? -2048.0 : d.re;
    d.im = (d.im > 2047.0) ? 2047.0 : (d.im < -2048.0) ? -2048.0 : d.im;
    return d;
  endfunction

  function amr_model_sf_result run_superframe(amr_model_superframe sf, int sf_index);
    amr_model_sf_result res = new();
    amr_model_est       e;
    real                eps_c;
    int                 first_slot;
    longint             window_beat;
    longint             report_beat;
    longint             reset_beat;
    bit                 from_reset;
    bit                 from_search;
    bit                 keep;

    // A superframe's own boundary sets the fields that the units behind the
    // delay line use for every symbol of it
    if (cfg.staged_llr_scale.exists(sf_index)) llr_scale = cfg.staged_llr_scale[sf_index];
    if (cfg.staged_dc_guard.exists(sf_index)) dc_guard = cfg.staged_dc_guard[sf_index];
    if (cfg.staged_evm_erase.exists(sf_index)) evm_erase = cfg.staged_evm_erase[sf_index];

    // The report comes 295 beats after the first beat of its window. A
    // reset since the last report, or no lock, means the report ends a
    // search period.
    res.dc_first = dc_window(sf);
    window_beat = cycle_of(res.dc_first);
    report_beat = window_beat + 295;
    from_reset = reset_in(last_report, report_beat, reset_beat);
    hold_until(sf_index, report_beat, from_reset ? reset_beat : -1);
    if (loss_waits) late_verdict(sf, report_beat);
    from_search = !locked || from_reset;

    // The IIR holds outside SEARCH, so after a loss of lock that the model
    // places it runs again from the entry to SEARCH
    if (from_search && !from_reset && search_from > iir_beat) iir_beat = search_from;
    if (from_search)
      search_until(report_beat,
                   from_reset ? reset_beat : (search_from >= 0) ? search_from : last_report + 1,
                   from_reset);
    search_from = -1;
    if (from_reset) begin
      dc_est = c_make(0.0, 0.0);
      dc_beat = reset_beat;
    end

    // A report less than 290 cycles after the conditioned stream restarts,
    // whose DC window therefore begins before the restart, is not made. The
    // superframe is not received, and the search goes on to the next sync.
    if (from_reset && window_beat < reset_beat) begin
      res.unreported = 1;
      res.acquired = 0;
      locked = 0;
      return res;
    end
    last_report = report_beat;

    // Coarse offset from the sync as the conditioning passed it, before
    // this report's load. Then DC from seven sync periods of converter
    // codes. A step that lands from the window's second beat up to 310
    // beats after its first keeps the estimate held, the IIR's in search.
    eps_c = coarse(sf, from_search);
    keep  = step_lands_in(window_beat + 1, window_beat + 310);
    if (keep && from_search) begin
      dc_est  = iir;
      dc_beat = report_beat;
    end
    if (!keep) begin
      dc_est  = sync_dc(res.dc_first, eps_c);
      dc_beat = window_beat;
    end

    // The conditioning subtracts the estimate rounded half up to whole
    // output units (1/16 code). The rounding error lands near DC after
    // derotation, where it moves the soft bits of the 1024-QAM points.
    res.dc = dc_at(report_beat * LANES);

    // Sync and pair on the schedule. A sync slot that the schedule creates
    // in lock returns e to 0 from the beat floor(P / 8) + 7 on.
    res.lock_first = follow_sync(st.rx_pos(sf.sym[0].start) + first_path(), sf_index);
    first_slot = slot_next;
    place_symbol(sf.sym[0], sf_index);
    if (!from_search) begin
      zero_beat.push_back(cycle_of(grid + longint'(place[sf.sym[0]].slot) * N_SLOT) + 7);
      comp_stale = 1;
    end
    place_symbol(sf.sym[1], sf_index);

    // Preamble estimate, armed after the pair and taken at the CE slot. The
    // pair of an acquisition from SEARCH is estimated with a zero rate.
    e = estimate(sf.sym[1], eps_c,
                 res.lock_first ? 0.0 : rate_at(cycle_of(capture_start(sf.sym[1]))),
                 capture_start(sf.sym[1]));
    e.eps_c_tied = coarse_tied;
    e.eps_c_missing = coarse_missing;
    e.eps_c_note = coarse_note;
    res.est.push_back(e);
    res.est_rejected = e.rejected;
    if (e.rejected && !set_valid) begin
      res.acquired = 0;
      locked = 0;
      return res;
    end
    res.acquired = 1;
    place_symbol(sf.sym[2], sf_index);
    res.ce_w = place[sf.sym[2]].w;
    if (!e.rejected) begin
      loop_clear(arm_cycle(sf.sym[1]));
      swap(slot_start(sf.sym[2]), e);
      last_eps = coarse_format(e.eps_hat);
    end

    // A flagged CE leaves the stored estimate in place, and the header is
    // equalized with it
    res.ce_flagged = flagged_in(win_start(sf.sym[2]), N_FFT);
    ch_lost = 0;
    lost_watch = 0;
    if (!res.ce_flagged || h.size() == 0) channel_from_ce(sf.sym[2], sf_index);
    timing_rebase(place[sf.sym[2]].slot, res.lock_first);
    res.sigma2 = sigma2;
    res.noise_ratio = set_q;
    res.resid = resid;
    res.distortion = 0.0;
    foreach (distortion[k]) res.distortion += distortion[k] / distortion.size();
    res.smoothed = smoothed;
    res.choice_tied = choice_tied;
    place_symbol(sf.sym[3], sf_index);
    res.header_ok = decode_header(sf.sym[3], sf_index, res);
    header_step(sf.sym[3], res);
    res.slip_tied = res.hdr.slip_tied;

    receive_data(sf, res, sf_index);

    // A far end that stopped early leaves slots that the schedule still
    // creates
    while (slot_next < first_slot + int'(sf.slots())) begin
      int extra;
      void'(create_slot(1, sf_index, extra));
    end

    // The symbols after an EVM loss are still formed above, because the
    // design may deliver the few already in flight. The next sync then
    // decides whether the lock is given up.
    if (res.lock_lost) loss_waits = 1;
    if (res.est[0].eps_c_missing) foreach (res.sym[j]) res.sym[j].dont_care = 1;
    return res;
  endfunction

  // Data symbols. A midamble set is taken at the next DATA slot, and a
  // loop delta at every other one. After a failed header they still pass
  // through both loops but give no soft bits. With stop given, no slot
  // whose marker would be issued from that cycle on is received.
  function void receive_data(amr_model_superframe sf, amr_model_sf_result res, int sf_index,
                             longint stop = -1);
    amr_model_est pending = null;
    amr_model_est e;
    for (int i = 4; i < sf.sym.size(); i++) begin
      amr_model_symbol     s = sf.sym[i];
      amr_model_sym_result r;
      if (stop >= 0 && !issued_before(stop)) break;
      place_symbol(s, sf_index);
      if (s.kind == KIND_PAIR) begin
        e = estimate(s, last_eps, rate_at(cycle_of(capture_start(s))), capture_start(s));
        res.est.push_back(e);
        if (!flagged_in(win_start(s), 2 * N_FFT) && !res.ce_flagged) refresh(s, sf_index);
        pending = null;
        if (!armed(s) || stop >= 0 && arm_cycle(s) >= stop) continue;
        if (e.rejected) res.est_rejected = 1;
        else begin
          pending = e;
          loop_clear(arm_cycle(s));
        end
      end else begin
        if (pending != null) begin
          swap(slot_start(s), pending);
          last_eps = coarse_format(pending.eps_hat);
          pending  = null;
        end else begin
          take_delta(cycle_of(slot_start(s)) + DELAY_CYCLES);
          retune(slot_start(s));
        end
        r = data_symbol(s, res, sf_index);
        res.slip_tied |= r.slip_tied;
        if (res.header_ok) res.sym.push_back(r);
        if ((res.header_ok || cfg.hdr_fail_max == 0) && !res.lock_lost) evm_loss_step(s, r, res);
        if (lost_watch && r.slip != 0 && lost_watch_sf == sf_index &&
            lost_watch_epoch == place[s].epoch)
          ch_lost = 1;
        lost_watch = 0;
        if (stop >= 0 && res.lock_lost && loss_cycle < stop) stop = loss_cycle;
      end
    end
  endfunction

  // ==========================================================================
  // Holdover
  // ==========================================================================

  // Whether the marker of the next slot is issued before cycle stop
  function bit issued_before(longint stop);
    return cycle_of(grid + longint'(slot_next) * N_SLOT + wpos) + MARKER_CYCLES < stop;
  endfunction

  // LOST, and SEARCH within 16 cycles, where the DC IIR runs again
  function void lose_lock(longint at);
    locked = 0;
    search_from = at;
  endfunction

  // Predictions that no sync confirms before the report at report_beat.
  // Each one whose confirmation window closes carries a superframe forward
  // on the predicted slots, up to holdover_max of them, and the next one
  // loses the lock. A reset, a disable or a pending loss-of-lock verdict
  // ends the walk at its cycle. A sync reported while a superframe is
  // carried ends that superframe and is then judged as any sync in lock.
  function void hold_until(int next_index, longint report_beat, longint reset_beat);
    longint stop = report_beat;
    longint off = -1;
    int     carried = 0;

    if (cfg.disabled_to.size() != cfg.disabled_from.size())
      $fatal(1, "model: %0d disables and %0d enables given", cfg.disabled_from.size(),
             cfg.disabled_to.size());
    foreach (cfg.disabled_from[i]) begin
      longint from = cycle_of(cfg.disabled_from[i]);
      longint to = cycle_of(cfg.disabled_to[i]);
      if (report_beat >= from && report_beat < to)
        $fatal(1, "model: the sync of superframe %0d is reported while the receiver is disabled",
               next_index);
      if (from > last_report && from < report_beat && (off < 0 || from < off)) off = from;
    end
    if (off >= 0 && off < stop) stop = off;
    if (reset_beat >= 0 && reset_beat < stop) stop = reset_beat;
    if (loss_waits && loss_cycle < stop) stop = loss_cycle;

    while (locked) begin
      longint predicted = grid + longint'(slot_next) * N_SLOT + wpos;
      longint closes = cycle_of(predicted + N_SLOT) + CONFIRM_CYCLES;
      if (stop <= closes) break;
      if (carried == cfg.holdover_max) begin
        lose_lock(closes);
        holdover_losses++;
        break;
      end
      carried++;
      hold_superframe(next_index, stop);
    end

    if (locked && off >= 0 && off == stop) begin
      lose_lock(off);
      disable_losses++;
    end
  endfunction

  // A superframe carried forward on the predicted slots, with N_DATA of the
  // active copy. No sync is reported, so the DC estimate and the coarse
  // offset stay as they are, and the pair is captured with the last
  // accepted offset, as a midamble is. The CE symbol is stored with the
  // noise ratio of the set in force when the pair's estimate is rejected,
  // and its residual sets the next smoothing choice. A slot whose marker
  // is not issued by cycle stop is never received.
  function void hold_superframe(int next_index, longint stop);
    amr_model_superframe hf = new();
    amr_model_sf_result  res = new();
    amr_model_symbol     pair;
    amr_model_symbol     ce;
    amr_model_symbol     hdr;
    amr_model_est        e;
    int                  index = HELD_INDEX + held.size();
    longint              position = 0;

    hf.n_data = amr_model_seq::framed_n_data(cfg.n_data);
    amr_model_tx::build(hf);
    foreach (hf.sym[i]) begin
      hf.sym[i].start = position;
      position += longint'(hf.sym[i].n_slots) * N_SLOT;
    end
    pair = hf.sym[1];
    ce   = hf.sym[2];
    hdr  = hf.sym[3];
    held.push_back(res);
    held_before.push_back(next_index);
    res.n_data = hf.n_data;

    // Sync and pair
    if (!issued_before(stop)) return;
    place_symbol(hf.sym[0], index);
    zero_beat.push_back(cycle_of(grid + longint'(place[hf.sym[0]].slot) * N_SLOT) + 7);
    comp_stale = 1;
    if (!issued_before(stop)) return;
    place_symbol(pair, index);
    e = estimate(pair, last_eps, rate_at(cycle_of(capture_start(pair))), capture_start(pair));
    res.est.push_back(e);
    res.est_rejected = e.rejected;

    // CE symbol
    if (!issued_before(stop)) return;
    place_symbol(ce, index);
    res.ce_w = place[ce].w;
    if (!e.rejected && armed(pair) && arm_cycle(pair) < stop) begin
      loop_clear(arm_cycle(pair));
      swap(slot_start(ce), e);
      last_eps = coarse_format(e.eps_hat);
    end
    res.ce_flagged = flagged_in(win_start(ce), N_FFT);
    ch_lost = 0;
    lost_watch = 0;
    if (!res.ce_flagged || h.size() == 0) begin
      channel_from_ce(ce, index);
      res.ce_stored = 1;
    end
    timing_rebase(place[ce].slot, 0);
    res.sigma2 = sigma2;
    res.noise_ratio = set_q;
    res.resid = resid;
    res.smoothed = smoothed;
    res.choice_tied = choice_tied;

    // Header, whose failure counts towards hdr_fail_max
    if (!issued_before(stop)) return;
    place_symbol(hdr, index);
    res.header_ok = decode_header(hdr, index, res);
    header_step(hdr, res);
    if (res.lock_lost && loss_cycle < stop) stop = loss_cycle;

    receive_data(hf, res, index, stop);
    if (res.lock_lost) lose_lock(loss_cycle);
  endfunction

  // A loss-of-lock verdict, of the EVM-loss or the header-failure rule,
  // that arrives after the next sync was confirmed or re-timed it keeps the
  // schedule, and the superframe is acquired on the slots already created
  // for it, with the rate and the set kept and both counts restarted. An
  // earlier verdict returns to SEARCH, and that sync starts an acquisition.
  function void late_verdict(amr_model_superframe sf, longint report_beat);
    longint det = st.rx_pos(sf.sym[0].start) + first_path();
    longint predicted = grid + longint'(slot_next) * N_SLOT + wpos;
    longint miss = (det > predicted) ? det - predicted : predicted - det;
    loss_waits = 0;
    if (locked && miss <= N_CP && loss_cycle > report_beat) begin
      late_losses++;
      evm_run = 0;
      header_run = 0;
    end else locked = 0;
  endfunction

  // Header-failure count. A passing header restarts it, and the last of
  // hdr_fail_max failed headers in a row loses the lock at its verdict.
  function void header_step(amr_model_symbol s, amr_model_sf_result res);
    if (res.header_ok) begin
      header_run = 0;
      return;
    end
    if (cfg.hdr_fail_max == 0 || ++header_run < cfg.hdr_fail_max) return;
    res.lock_lost = 1;
    loss_cycle = cycle_of(slot_start(s)) + DELAY_CYCLES + cfg.verdict_latency;
    lock_losses++;
    header_run = 0;
  endfunction

  // EVM-loss count over the data symbols of superframes whose header
  // passed, or of every superframe while the header-failure rule is off.
  // A symbol without valid pilots has no pilot EVM and leaves the count as
  // it is.
  function void evm_loss_step(amr_model_symbol s, amr_model_sym_result r,
                              amr_model_sf_result res);
    if (!r.pilots_valid) return;
    evm_run = (r.pilot_evm > cfg.evm_loss) ? evm_run + 1 : 0;
    if (cfg.evm_loss_count == 0 || evm_run < cfg.evm_loss_count) return;
    res.lock_lost = 1;
    res.lost_index = r.data_index;
    loss_cycle = cycle_of(slot_start(s)) + DELAY_CYCLES + cfg.publish_latency;
    lock_losses++;
    evm_run = 0;
  endfunction
endclass
