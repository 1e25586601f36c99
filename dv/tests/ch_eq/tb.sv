// ============================================================================
// tb.sv : channel estimator and equalizer against a double model
// ============================================================================

`timescale 1ns / 1ps

module tb;
  import amr_pkg::*;
  import amr_seq_pkg::*;
  import amr_ch_guard_pkg::*;
  import amr_eq_tb_pkg::*;

  localparam int unsigned BACKOFF = 16;
  localparam int unsigned WATCHDOG = 150000;
  localparam int unsigned E_CE = 4;
  localparam real AMP = 6000.0;

  // The pilot EVM is a 16-bit fraction, so it saturates below one
  localparam real EVM_TOP = 65535.0 / 65536.0;

  // Bound on each part of a stored tone against the exact estimate, in LSB,
  // for a CE symbol and for a refreshed half
  localparam real STORE_BOUND = 0.75;
  localparam real REFRESH_BOUND = 0.875;

  logic                            clk;
  logic                            rst_n;
  cfg_eq_t                         cfg;
  logic                            fft_ch_valid = 1'b0;
  tone_beat_t                      fft_ch_beat;
  logic                            ch_eq_valid;
  ch_beat_t                        ch_eq_beat;
  logic                            ch_regs_corrected;
  logic                            ch_regs_uncorrectable;
  logic                            ch_regs_refresh_skipped;
  timing_t                         eq_timing;
  timing_t                         eq_timing_unused;
  logic                            ch_status_valid;
  ch_status_t                      ch_status;
  logic                            ctrl_eq_loop_clear;
  logic                            eq_dmp_valid;
  eq_beat_t                        eq_dmp_beat;
  logic                            eq_corr_delta_valid;
  logic        [        NCO_W-1:0] eq_corr_delta;
  logic                            eq_ctrl_valid;
  eq_status_t                      eq_ctrl_status;

  logic                            ctrl_ch_set_valid;
  logic        [NOISE_RATIO_W-1:0] ctrl_ch_noise_ratio;
  logic signed [        EPS_W-1:0] ctrl_ch_eps_hat = '0;
  logic        [   DC_GUARD_W-1:0] cfg_dc_guard = '0;
  guard_band_t                     ch_eq_guard;

  amr_channel_est u_ch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sf_cfg                 ({SF_CFGS{cfg}}),
      .sf_dmp                 ({SF_CFGS{cfg_dmp_t'{dc_guard: cfg_dc_guard, llr_scale: 8'd0}}}),
      .fft_ch_valid           (fft_ch_valid),
      .fft_ch_beat            (fft_ch_beat),
      .ch_eq_valid            (ch_eq_valid),
      .ch_eq_beat             (ch_eq_beat),
      .ch_eq_guard            (ch_eq_guard),
      .ch_regs_corrected      (ch_regs_corrected),
      .ch_regs_uncorrectable  (ch_regs_uncorrectable),
      .ch_regs_refresh_skipped(ch_regs_refresh_skipped),
      .eq_timing              (eq_timing),
      .ctrl_ch_set_valid      (ctrl_ch_set_valid),
      .ctrl_ch_set_id         (2'd0),
      .ctrl_ch_noise_ratio    (ctrl_ch_noise_ratio),
      .ctrl_ch_eps_hat        (ctrl_ch_eps_hat),
      .eq_ctrl_valid          (eq_ctrl_valid),
      .eq_ctrl_status         (eq_ctrl_status),
      .eq_ch_ce_lost          (eq_ch_ce_lost),
      .ch_status_valid        (ch_status_valid),
      .ch_status              (ch_status)
  );

  logic eq_ch_ce_lost;

  amr_equalizer u_eq (
      .clk                (clk),
      .rst_n              (rst_n),
      .sf_cfg             ({SF_CFGS{cfg}}),
      .ch_eq_valid        (ch_eq_valid),
      .ch_eq_beat         (ch_eq_beat),
      .ch_eq_guard        (ch_eq_guard),
      .ctrl_eq_loop_clear (ctrl_eq_loop_clear),
      .eq_dmp_valid       (eq_dmp_valid),
      .eq_dmp_beat        (eq_dmp_beat),
      .eq_corr_delta_valid(eq_corr_delta_valid),
      .eq_corr_delta      (eq_corr_delta),
      .eq_ctrl_valid      (eq_ctrl_valid),
      .eq_ctrl_status     (eq_ctrl_status),
      .ch_eq_status_valid (ch_status_valid),
      .ch_eq_status       (ch_status),
      .eq_ch_ce_lost      (eq_ch_ce_lost),
      .eq_timing          (eq_timing_unused)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Model state
  // ==========================================================================

  cplx_r       channel            [1120];
  cplx_r       h_model            [1120];
  bit          h_bad_model        [1120];
  real         dist_model         [1120];
  real         h_bound            [1120];
  cplx_r       ce_est_queue       [   $] [1120];
  real         store_worst = 0.0;
  real         noise_model;
  real         noise_sigma;
  real         ratio_model;
  bit          smooth_ce = 1'b0;
  bit          smooth_next = 1'b0;
  bit          edge_watch = 1'b0;
  int          order              [1120];
  int unsigned errors = 0;
  int unsigned sf_seq = 0;

  typedef struct {
    int         slip;
    cplx_r      y[DATA_TONES];
    real        y_share[DATA_TONES];
    real        weight[DATA_TONES];
    real        gain[DATA_TONES];
    real        bias[DATA_TONES];
    real        h_rel[DATA_TONES];
    bit         erase[DATA_TONES];
    bit         sym_erase;
    bit         evm_none;
    real        evm;
    real        cpe;
    slot_desc_t desc;
  } expect_t;

  expect_t expect_queue[$];
  expect_t status_queue[$];
  bit      smooth_queue[$];

  function automatic void fail(string text);
    errors++;
    if (errors < 25) $error("%s", text);
  endfunction

  // Multipath within a short delay spread, random per call
  function automatic void new_channel(real gain);
    real   delay[3];
    cplx_r tap  [3];
    for (int i = 0; i < 3; i++) begin
      delay[i] = (i == 0) ? 0.0 : $urandom_range(1, 6) + $urandom_range(0, 99) / 100.0;
      tap[i]   = cscale(cexpj(2.0 * PI * $urandom_range(0, 999) / 1000.0), (i == 0) ? 1.0 : 0.3);
    end
    for (int a = 0; a < 1120; a++) begin
      int k = k_of_active(a);
      channel[a] = '{0.0, 0.0};
      for (int i = 0; i < 3; i++) begin
        channel[a] = cadd(channel[a], cmul(tap[i], cexpj(-2.0 * PI * k * delay[i] / N_FFT)));
      end
      channel[a] = cscale(channel[a], gain);
    end
  endfunction

  // Received mantissa of value x on active tone a: channel, back-off ramp,
  // common phase, noise, and the symbol's exponent
  int  slip_samples = 0;
  real late_samples = 0.0;

  function automatic cplx_r receive(int a, cplx_r x, real phase, int exponent);
    int    k = k_of_active(a);
    cplx_r v;
    v = cmul(
        cmul(
            x, channel[a]
        ),
        cexpj(
            -2.0 * PI * k * ($signed(BACKOFF) - slip_samples + late_samples) / N_FFT + phase)
    );
    v.re += noise_sigma * gauss();
    v.im += noise_sigma * gauss();
    return cscale(v, 2.0 ** ($signed(E_CE) - exponent));
  endfunction

  // The store keeps 16-bit parts of H
  function automatic cplx_r clip_h(cplx_r h);
    clip_h.re = (h.re > 32767.0) ? 32767.0 : (h.re < -32767.0) ? -32767.0 : h.re;
    clip_h.im = (h.im > 32767.0) ? 32767.0 : (h.im < -32767.0) ? -32767.0 : h.im;
  endfunction

  // Larger of the two part differences
  function automatic real part_error(cplx_r seen, cplx_r expected);
    real error_re = (seen.re > expected.re) ? seen.re - expected.re : expected.re - seen.re;
    real error_im = (seen.im > expected.im) ? seen.im - expected.im : expected.im - seen.im;
    return (error_re > error_im) ? error_re : error_im;
  endfunction

  // Power of H as stored, rounded to whole LSB. The weight of a tone faded
  // to a few LSB moves by tens of percent with that rounding, while the
  // equalized value keeps the exact H that its tolerance was set for.
  function automatic real stored_power(cplx_r h);
    return cabs2('{real'(quant(h.re)), real'(quant(h.im))});
  endfunction

  // Equalized tones are Q2.13 with each part saturated, both out of the
  // MMSE stage and after the phase rotation
  function automatic cplx_r clip_tone_model(cplx_r y);
    real top = 32767.0 / 8192.0;
    clip_tone_model.re = (y.re > top) ? top : (y.re < -top) ? -top : y.re;
    clip_tone_model.im = (y.im > top) ? top : (y.im < -top) ? -top : y.im;
  endfunction

  // ==========================================================================
  // Model estimator: LS, ramp, smoothing, noise
  // ==========================================================================

  // DC guard band of the stored estimate, latched at each clean CE
  int band_low = 0;
  int band_high = -1;

  typedef enum int {
    KIND_NONE,
    KIND_UP,
    KIND_DOWN,
    KIND_NEAR,
    KIND_FIVE
  } kind_e;

  // Each half is split at the band into runs. A run of five or more has
  // one-sided filters at its ends and (1 2 1) / 4 next to them, and a
  // shorter run and the band keep their least-squares values.
  function automatic kind_e tone_kind(int a);
    int k = k_of_active(a);
    int half_low = (k < 0) ? -560 : 1;
    int half_high = (k < 0) ? -1 : 560;
    int run_low = half_low;
    int run_high = half_high;
    if (k >= band_low && k <= band_high) return KIND_NONE;
    if (k > band_high && band_high + 1 > run_low) run_low = band_high + 1;
    if (k < band_low && band_low - 1 < run_high) run_high = band_low - 1;
    if (run_high - run_low + 1 < 5) return KIND_NONE;
    if (k == run_low) return KIND_UP;
    if (k == run_high) return KIND_DOWN;
    if (k == run_low + 1 || k == run_high - 1) return KIND_NEAR;
    return KIND_FIVE;
  endfunction

  function automatic bit band_edge(int a);
    return a == 0 || a == 559 || a == 560 || a == 1119;
  endfunction

  // The extra ramp is removed before smoothing and not put back. The 5-tap
  // residual is summed per group of 16 tones whether or not the tones are
  // smoothed.
  function automatic void smooth_model(input cplx_r ls[1120], input int a_low, input int a_high,
                                       input bit smooth, output cplx_r est[1120],
                                       output real group_sum[70], output int group_count[70],
                                       input real extra = 0.0);
    cplx_r d[1120];
    for (int g = 0; g < 70; g++) begin
      group_sum[g]   = 0.0;
      group_count[g] = 0;
    end
    for (int a = a_low; a <= a_high; a++) begin
      d[a] = cmul(ls[a], cexpj(2.0 * PI * k_of_active(a) * ($signed(BACKOFF) + extra) / N_FFT));
    end
    for (int a = a_low; a <= a_high; a++) begin
      cplx_r s;
      kind_e kind = tone_kind(a);
      bit    edge_tone = band_edge(a);
      bit    near_edge = (a == 1 || a == 558 || a == 561 || a == 1118);
      if (!smooth || kind == KIND_NONE) begin
        s = d[a];
      end else if (kind == KIND_UP || kind == KIND_DOWN) begin
        // One-sided (10 6 3 0 -3) / 16 over the tone and the four inward
        int step = (kind == KIND_UP) ? 1 : -1;
        s = cscale(
            cadd(
                cadd(
                    cscale(d[a], 10.0), cscale(d[a+step], 6.0)
                ),
                cscale(
                    cadd(d[a+2*step], cscale(d[a+4*step], -1.0)), 3.0)
            ),
            1.0 / 16.0
        );
      end else if (kind == KIND_NEAR) begin
        s = cscale(cadd(cadd(d[a-1], d[a+1]), cscale(d[a], 2.0)), 0.25);
      end else begin
        s = cscale(cadd(cadd(d[a-2], d[a+2]), cscale(cadd(cadd(d[a-1], d[a]), d[a+1]), 2.0)),
                   0.125);
      end
      if (!edge_tone && !near_edge) begin
        cplx_r five;
        five = cscale(cadd(cadd(d[a-2], d[a+2]), cscale(cadd(cadd(d[a-1], d[a]), d[a+1]), 2.0)),
                      0.125);
        group_sum[a/16] += cabs2('{d[a].re - five.re, d[a].im - five.im});
        group_count[a/16]++;
      end
      est[a] = cmul(s, cexpj(-2.0 * PI * k_of_active(a) * $signed(BACKOFF) / N_FFT));
    end
  endfunction

  // Share of white noise that the tone's smoother filter keeps
  function automatic real noise_share(int a);
    kind_e kind = tone_kind(a);
    if (kind == KIND_UP || kind == KIND_DOWN) return 154.0 / 256.0;
    if (kind == KIND_NEAR) return 96.0 / 256.0;
    return 56.0 / 256.0;
  endfunction

  // LLR noise variance v, sigma_n^2 plus the estimate error e
  function automatic real tone_variance(int a);
    if (!smooth_ce || tone_kind(a) == KIND_NONE) return 2.0 * noise_model;
    return (1.0 + noise_share(a)) * noise_model + dist_model[a];
  endfunction

  // A pilot's prediction takes the distortion at most sigma_n^2
  function automatic real pilot_variance(int a);
    if (!smooth_ce || tone_kind(a) == KIND_NONE) return 2.0 * noise_model;
    return (1.0 + noise_share(
        a
    )) * noise_model + ((dist_model[a] > noise_model) ? noise_model : dist_model[a]);
  endfunction

  // Factor of the point's variance: 1 + s (Q - 1) + (f - 1) 23/8
  function automatic real point_factor(int a, cplx_r y, real f);
    real q = cabs2(y);
    real v = tone_variance(a);
    real share = (v > 0.0) ? (v - noise_model) / v : 0.0;
    if (q < 1.0) q = 1.0;
    return 1.0 + share * (q - 1.0) + (f - 1.0) * 2.875;
  endfunction

  // The testbench has no training pair, so the ratio is the one the
  // estimator would measure on this channel: the injected noise over the
  // mean channel power of k = 12 to 550, in the estimator's ratio format.
  function automatic logic [NOISE_RATIO_W-1:0] channel_ratio();
    real power = 0.0;
    real q;
    int  exponent = 0;
    int  mantissa;
    for (int k = 12; k <= 550; k++) power += cabs2(channel[active_of_k(k)]) / 539.0;
    q = 2.0 * noise_sigma * noise_sigma / power;
    while (exponent < 31 && $floor(
        q * 2.0 ** (exponent + NOISE_RATIO_BIAS) + 0.5
    ) < 1024.0) begin
      exponent++;
    end
    mantissa = int'($floor(q * 2.0 ** (exponent + NOISE_RATIO_BIAS) + 0.5));
    if (mantissa > 2047) mantissa = 2047;
    return {NOISE_RATIO_EXP_W'(exponent), NOISE_RATIO_MANT_W'(mantissa)};
  endfunction

  function automatic real ratio_value(logic [NOISE_RATIO_W-1:0] field);
    return real'(field[NOISE_RATIO_MANT_W-1:0]) *
        2.0 ** (-1.0 * (field[NOISE_RATIO_W-1:NOISE_RATIO_MANT_W] + NOISE_RATIO_BIAS));
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================

  tone_beat_t beat_queue[$];

  // Returns at the falling edge before the last beat is taken, so that a
  // symbol queued at once follows with no gap
  task automatic send_symbol(slot_desc_t desc, int exponent, bit flagged, cplx_r tone[1120],
                             bit pilots_first);
    int stream[1120];
    if (pilots_first) begin
      stream = order;
    end else begin
      for (int a = 0; a < 1120; a++) stream[a] = a;
    end
    for (int b = 0; b < TONE_BEATS; b++) begin
      tone_beat_t beat = '0;
      beat.first = (b == 0);
      beat.last  = (b == TONE_BEATS - 1);
      if (b == 0) begin
        beat.info.desc     = desc;
        beat.info.exponent = EXP_W'(exponent);
        beat.info.flagged  = flagged;
      end
      for (int l = 0; l < 4; l++) begin
        int a = stream[4*b+l];
        int k = k_of_active(a);
        beat.tone[l].re = quant(tone[a].re);
        beat.tone[l].im = quant(tone[a].im);
        beat.k[l]       = TONE_IDX_W'(k);
        beat.pilot[l]   = pilots_first && is_pilot(k);
      end
      beat_queue.push_back(beat);
    end
    do @(negedge clk); while (beat_queue.size() != 0);
  endtask

  int slot_count = 0;
  int epoch_count = 0;

  // Latest slip that the equalizer reports, by superframe and epoch, and
  // the latest from either unit, whose epoch the equalizer erases
  bit model_slip = 1'b0;
  int model_slip_sf = 0;
  int model_slip_epoch = 0;
  bit erase_slip = 1'b0;
  int erase_sf = 0;
  int erase_epoch = 0;

  function automatic slot_desc_t make_desc(slot_type_e slot, int data_index);
    slot_desc_t d = '0;
    d.slot_num = SLOT_NUM_W'(slot_count);
    slot_count++;
    d.sf_seq     = 8'(sf_seq);
    d.epoch      = EPOCH_W'(epoch_count);
    d.slot_type  = slot;
    d.backoff    = 8'(BACKOFF);
    d.data_index = 10'(data_index);
    return d;
  endfunction

  // Loop state as the estimator keeps it: the CE rebases it, and a
  // published update of the same superframe replaces it
  real timing_tau = 0.0;
  real timing_rate = 0.0;
  int  timing_slot = 0;
  int  timing_sf = 0;

  task automatic publish_timing(real tau, real rate, int slot);
    eq_timing          <= '0;
    eq_timing.valid    <= 1'b1;
    eq_timing.sf_seq   <= SF_SEQ_W'(sf_seq);
    eq_timing.slot_num <= SLOT_NUM_W'(slot);
    eq_timing.tau      <= TAU_W'(longint'($floor(tau * 2.0 ** TAU_FRAC + 0.5)));
    eq_timing.rate     <= RATE_W'(longint'($floor(rate * 2.0 ** RATE_FRAC + 0.5)));
    @(posedge clk);
    eq_timing.valid <= 1'b0;
    if (sf_seq == timing_sf) begin
      timing_tau  = $floor(tau * 2.0 ** TAU_FRAC + 0.5) / 2.0 ** TAU_FRAC;
      timing_rate = $floor(rate * 2.0 ** RATE_FRAC + 0.5) / 2.0 ** RATE_FRAC;
      timing_slot = slot;
    end
  endtask

  // Half-width of the smoothing band for a guard half-width g
  function automatic int smooth_width_model(int g);
    return (g > 2) ? g - 2 : 0;
  endfunction

  // Set 0 with a new offset, whose nearest tone to -eps_hat centres the
  // guard band of the next CE
  int guard_centre_model = 0;

  task automatic arm_offset(int eps);
    ctrl_ch_eps_hat   <= EPS_W'(eps);
    ctrl_ch_set_valid <= 1'b1;
    @(posedge clk);
    ctrl_ch_set_valid <= 1'b0;
    guard_centre_model = int'($floor(-real'(eps) / 4096.0 + 0.5));
  endtask

  // Arm set 0 with the channel's noise ratio when it changes
  task automatic arm_ratio();
    logic [NOISE_RATIO_W-1:0] field = channel_ratio();
    if (field != ctrl_ch_noise_ratio) begin
      ctrl_ch_noise_ratio <= field;
      ctrl_ch_set_valid   <= 1'b1;
      @(posedge clk);
      ctrl_ch_set_valid <= 1'b0;
    end
  endtask

  // CE symbol: stream, and the model's new estimate and noise figures
  // unless flagged
  task automatic send_ce(bit flagged);
    slot_desc_t ce_desc;
    cplx_r tone[1120];
    cplx_r ls[1120];
    cplx_r est[1120];
    real   group_sum[70];
    int    group_count[70];
    real   residual = 0.0;
    int    count = 0;
    real   mean = 0.0;
    arm_ratio();
    ratio_model = ratio_value(ctrl_ch_noise_ratio);
    for (int a = 0; a < 1120; a++) begin
      cplx_r c = '{CE_SIGN[a] ? -1.0 : 1.0, 0.0};
      tone[a] = receive(a, c, 0.0, E_CE);
      ls[a] =
          cscale('{real'(quant(tone[a].re)), real'(quant(tone[a].im))}, CE_SIGN[a] ? -1.0 : 1.0);
    end
    if (!flagged) begin
      smooth_ce = cfg.smooth_enable && smooth_next;
      band_low  = guard_centre_model - smooth_width_model(int'(cfg_dc_guard));
      band_high = guard_centre_model + smooth_width_model(int'(cfg_dc_guard));
      smooth_model(ls, 0, 1119, smooth_ce, est, group_sum, group_count);
      for (int a = 0; a < 1120; a++) begin
        h_model[a]     = est[a];
        h_bad_model[a] = 1'b0;
        h_bound[a]     = STORE_BOUND;
      end
      ce_est_queue.push_back(est);

      // Noise variance from the pair's ratio and the CE power
      for (int k = 12; k <= 550; k++) mean += cabs2(ls[active_of_k(k)]) / 539.0;
      noise_model = ratio_model * mean / (1.0 + ratio_model);

      // Smoothing choice for the next CE
      for (int g = 0; g < 70; g++) begin
        residual += group_sum[g];
        count += group_count[g];
      end
      residual = residual / (count * 46.0 / 64.0);
      smooth_next = residual <= 2.0 * noise_model;
      if (!edge_watch) begin
        $display("ch_eq: CE at slot %0d, smoothed %0b, sigma_n^2 %.1f, r %.2f sigma_n^2",
                 slot_count, smooth_ce, noise_model, residual / noise_model);
      end

      // Distortion per group of 16 tones
      for (int a = 0; a < 1120; a++) begin
        automatic int  g = a / 16;
        automatic real r = group_sum[g] / group_count[g] / (46.0 / 64.0);
        dist_model[a] = ((r > noise_model) ? r - noise_model : 0.0) * 46.0 / 64.0;
        if (band_edge(a)) dist_model[a] *= 1.6;
        else if (tone_kind(a) == KIND_UP || tone_kind(a) == KIND_DOWN) dist_model[a] *= 2.0;
      end
    end
    ce_desc = make_desc(SLOT_CE, 0);
    timing_tau = 0.0;
    timing_slot = ce_desc.slot_num;
    timing_sf = sf_seq;
    send_symbol(ce_desc, E_CE, flagged, tone, 1'b0);
  endtask

  // Status reports expected from the pairs
  typedef struct {
    slot_desc_t desc;
    int         slip;
  } report_t;

  report_t report_queue     [$];
  int      reports_seen = 0;
  int      slips_found = 0;

  // Midamble pair: T1 refreshes the model half unless a window is flagged
  // or its slope against the stored half shows a slip
  task automatic send_pair(bit lower, bit flagged_t1, bit flagged_t2, real phase, bit ce_ok,
                           int exponent = E_CE, int window_offset = 0, int intended_slip = 0);
    cplx_r      tone                          [1120];
    cplx_r      ls                            [1120];
    cplx_r      est                           [1120];
    real        group_sum                     [  70];
    int         group_count                   [  70];
    int         a_low = lower ? 0 : 560;
    int         a_high = lower ? 559 : 1119;
    slot_desc_t d1 = make_desc(SLOT_PAIR, 0);
    slot_desc_t d2 = make_desc(SLOT_PAIR2, 0);
    cplx_r      corr = '{0.0, 0.0};
    cplx_r      part                          [   2] = '{'{0.0, 0.0}, '{0.0, 0.0}};
    real        tau_p = 0.0;
    real        slope;
    int         distance;
    int         slip = 0;
    bit         in_interval;
    report_t    report;
    d1.midamble = 1'b1;
    d1.lower_half = lower;
    d1.win_offset = WIN_OFS_W'(window_offset);
    d2.midamble = 1'b1;
    d2.lower_half = lower;
    d2.win_offset = WIN_OFS_W'(window_offset);
    distance = d1.slot_num;
    distance = (distance - timing_slot + 256) % 256;
    if (cfg.timing_enable) begin
      tau_p = timing_tau + timing_rate * distance;
      tau_p = $floor(tau_p * 2.0 ** TAU_FRAC + 0.5) / 2.0 ** TAU_FRAC;
    end
    for (int a = 0; a < 1120; a++) begin
      int  k = k_of_active(a);
      int  m = (k < 0) ? -k : k;
      real t = TRAIN_SIGN[m-1] ? -1.0 : 1.0;
      if (a >= a_low && a <= a_high) begin
        tone[a] = receive(a, '{t, 0.0}, phase, exponent);
        ls[a] = cscale(
            '{real'(quant(tone[a].re)), real'(quant(tone[a].im))},
            t * 2.0 ** (exponent - $signed(
                E_CE))
        );
      end else begin
        tone[a] = receive(a, '{0.0, 0.0}, 0.0, exponent);
      end
    end
    smooth_model(ls, a_low, a_high, smooth_ce, est, group_sum, group_count, tau_p - window_offset);
    for (int a = a_low; a <= a_high; a++) begin
      if (!h_bad_model[a]) begin
        corr = cadd(corr, cmul(clip_h(est[a]), cconj(h_model[a])));
        part[(a-a_low)/280] = cadd(part[(a-a_low)/280], cmul(clip_h(est[a]), cconj(h_model[a])));
      end
    end

    // Slope between the two parts in 2^-16 turns, half a sample is 4,480
    slope = ($atan2(part[1].im, part[1].re) - $atan2(part[0].im, part[0].re)) / (2.0 * PI);
    slope = (slope - $floor(slope + 0.5)) * 65536.0;
    in_interval = model_slip && model_slip_sf == sf_seq && model_slip_epoch == epoch_count;
    if (!flagged_t1 && ce_ok) slip = (slope < -4480.0) ? 1 : (slope > 4480.0) ? -1 : 0;
    if (slip != intended_slip) begin
      fail($sformatf(
           "stimulus gives slip %0d (slope %.0f), intended %0d", slip, slope, intended_slip));
    end
    report.desc = d1;
    report.slip = in_interval ? 0 : slip;
    if (report.slip != 0) begin
      erase_slip  = 1'b1;
      erase_sf    = sf_seq;
      erase_epoch = epoch_count;
    end
    report_queue.push_back(report);

    if (!flagged_t1 && !flagged_t2 && ce_ok && slip == 0 && !in_interval) begin
      real theta;
      theta = $atan2(corr.im, corr.re);
      for (int a = a_low; a <= a_high; a++) begin
        h_model[a]     = clip_h(cmul(est[a], cexpj(-theta)));
        h_bad_model[a] = 1'b0;
        h_bound[a]     = REFRESH_BOUND;
      end
    end
    send_symbol(d1, exponent, flagged_t1, tone, 1'b0);
    send_symbol(d2, exponent, flagged_t2, tone, 1'b0);
  endtask

  // Header or data symbol with its model output
  task automatic send_data(slot_type_e slot, int index, int exponent, real phase, bit erased_ch,
                           bit flagged = 1'b0);
    cplx_r      tone                       [1120];
    cplx_r      y                          [1120];
    real        y_share                    [1120];
    cplx_r      x                          [1120];
    cplx_r      s = '{0.0, 0.0};
    real        power = 0.0;
    real        predicted = 0.0;
    real        bias = 0.0;
    real        factor = 1.0;
    int         n = 0;
    expect_t    e;
    bit         epoch_erased;
    slot_desc_t d = make_desc(slot, index);
    real        level = 1.0 / $sqrt(42.0);
    for (int a = 0; a < 1120; a++) begin
      int k = k_of_active(a);
      if (is_pilot(k)) begin
        x[a] = '{0.0, 0.0};
      end else if (slot == SLOT_HDR) begin
        x[a] = '{$urandom_range(0, 1) ? 1.0 : -1.0, 0.0};
      end else begin
        x[a] = '{
            (7 - 2 * $signed($urandom_range(0, 7))) * level,
            (7 - 2 * $signed($urandom_range(0, 7))) * level
        };
      end
    end
    for (int p = 0; p < 56; p++) x[order[p]] = '{pilot_value(p), 0.0};
    for (int a = 0; a < 1120; a++) begin
      cplx_r q;
      tone[a] = receive(a, x[a], phase, exponent);
      q = '{real'(quant(tone[a].re)), real'(quant(tone[a].im))};
      y[a] = cscale(
          cmul(
              q, cconj(h_model[a])
          ),
          (2.0 ** (exponent - $signed(
              E_CE
          ))) / (cabs2(
              h_model[a]) + noise_model)
      );
      // A stored H within h_bound of the exact one in each part, so |dH| <=
      // sqrt(2) h_bound, moves Y H* / (|H|^2 + sigma^2) by at most
      // |Y| |dH| / (|H|^2 + sigma^2).
      y_share[a] = $sqrt(cabs2(q)) * $sqrt(2.0) * h_bound[a] * 2.0 ** (exponent - $signed(E_CE)) /
          (cabs2(h_model[a]) + noise_model);
    end
    for (int p = 0; p < 56; p++) begin
      int a = order[p];
      if (!h_bad_model[a] && !erased_ch) begin
        cplx_r z = cscale(y[a], pilot_value(p));
        s = cadd(s, z);
        power += cabs2(y[a]);
        predicted += pilot_variance(
            a
        ) * stored_power(
            h_model[a]
        ) / (stored_power(
            h_model[a]
        ) + noise_model) ** 2;
        bias += (noise_model / (stored_power(h_model[a]) + noise_model)) ** 2;
        n++;
      end
    end
    e.cpe = (n >= cfg.min_pilots) ? $atan2(s.im, s.re) : 0.0;
    e.evm = (n > 0) ? (power - 2.0 * $sqrt(cabs2(s)) + n) / n : 0.0;
    if (e.evm > EVM_TOP) e.evm = EVM_TOP;
    epoch_erased = erase_slip && erase_sf == sf_seq && erase_epoch == epoch_count;
    e.desc = d;
    // A window one sample late means the far end's symbols came one early.
    // A slip erases its own symbol and the rest of its epoch, and a symbol
    // that the epoch already erases reports none. A header keeps its own
    // slip when its pilot EVM under the moved ramp passes the erasure
    // threshold. With the timing loop off the ramp does not move, so the
    // plain EVM decides, and a header that fails it reports no slip.
    e.slip = (erased_ch || n < cfg.min_pilots || epoch_erased) ? 0 : -slip_samples;
    if (slot == SLOT_HDR && e.slip != 0 && !cfg.timing_enable && e.evm * 65536.0 > cfg.evm_erase)
      e.slip = 0;
    e.evm_none = erased_ch || n < cfg.min_pilots || epoch_erased;
    e.sym_erase = erased_ch || n < cfg.min_pilots || epoch_erased ||
        (n >= cfg.min_pilots && e.evm * 65536.0 > cfg.evm_erase &&
         !(slot == SLOT_HDR && e.slip != 0)) || (e.slip != 0 && slot != SLOT_HDR);
    if (e.slip != 0) begin
      model_slip       = 1'b1;
      model_slip_sf    = sf_seq;
      model_slip_epoch = epoch_count;
      erase_slip       = 1'b1;
      erase_sf         = sf_seq;
      erase_epoch      = epoch_count;
    end
    // Noise factor of a data symbol from its pilot error before rounding,
    // less the pilots' MMSE bias
    if (slot == SLOT_DATA && !e.sym_erase && predicted > 0.0) begin
      factor = (power - 2.0 * $sqrt(cabs2(s)) + n - bias) / predicted;
      if (factor < 1.0) factor = 1.0;
    end
    for (int j = 0; j < DATA_TONES; j++) begin
      int a = order[56+j];
      e.y[j] = clip_tone_model(cmul(clip_tone_model(y[a]), cexpj(-e.cpe)));
      e.y_share[j] = y_share[a];
      e.erase[j] = e.sym_erase || h_bad_model[a];
      e.weight[j] = stored_power(h_model[a]) / (point_factor(a, e.y[j], factor) * tone_variance(a));
      e.gain[j] = (stored_power(h_model[a]) + noise_model) / stored_power(h_model[a]);
      e.bias[j] = noise_model / (stored_power(h_model[a]) + noise_model);
      e.h_rel[j] = power_spread(a);
    end
    smooth_queue.push_back(smooth_ce);
    expect_queue.push_back(e);
    status_queue.push_back(e);
    send_symbol(d, exponent, flagged, tone, 1'b1);
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================

  int  out_beat = 0;
  int  symbols_checked = 0;
  real worst_diff = 0.0;
  real err_power = 0.0;
  real ref_power = 0.0;

  always @(posedge clk) begin
    if (rst_n && eq_dmp_valid) begin
      if (expect_queue.size() == 0) begin
        fail("equalized beat with nothing expected");
      end else begin
        automatic expect_t e = expect_queue[0];
        if (eq_dmp_beat.first != (out_beat == 0)) fail("first bit wrong");
        if (eq_dmp_beat.last != (out_beat == DATA_TONES / 4 - 1)) fail("last bit wrong");
        if (eq_dmp_beat.desc.slot_type != e.desc.slot_type ||
            eq_dmp_beat.desc.data_index != e.desc.data_index) begin
          fail("descriptor out of order");
        end
        if (eq_dmp_beat.sym_erase != e.sym_erase) begin
          fail($sformatf(
               "symbol %0d erase %0b, expected %0b",
               symbols_checked,
               eq_dmp_beat.sym_erase,
               e.sym_erase
               ));
        end
        for (int l = 0; l < 4; l++) begin
          automatic int j = 4 * out_beat + l;
          automatic
          cplx_r
          seen = '{eq_dmp_beat.tone[l].re / 8192.0, eq_dmp_beat.tone[l].im / 8192.0};
          automatic real diff = $sqrt(cabs2('{seen.re - e.y[j].re, seen.im - e.y[j].im}));
          if (eq_dmp_beat.erase[l] != e.erase[j]) begin
            fail($sformatf("symbol %0d tone %0d erase %0b", symbols_checked, j, eq_dmp_beat.erase[l]
                 ));
          end
          if (!e.sym_erase && !e.erase[j]) begin
            check_weight(j, eq_dmp_beat.snr[l], e.weight[j]);
            check_gain(j, eq_dmp_beat.inverse_gain[l], e.gain[j], e.bias[j], e.h_rel[j]);
            if (diff > worst_diff) worst_diff = diff;
            err_power += diff * diff;
            ref_power += cabs2(e.y[j]);
            if (diff > 4.0e-3 + 0.01 * $sqrt(cabs2(e.y[j])) + e.y_share[j]) begin
              fail($sformatf(
                   "symbol %0d tone %0d: (%f, %f), expected (%f, %f)",
                   symbols_checked,
                   j,
                   seen.re,
                   seen.im,
                   e.y[j].re,
                   e.y[j].im
                   ));
            end
          end
        end
        if (eq_dmp_beat.last) begin
          void'(expect_queue.pop_front());
          out_beat = 0;
          symbols_checked++;
        end else begin
          out_beat++;
        end
      end
    end
  end

  // Smoothing choice carried with every header and data symbol
  always @(posedge clk) begin
    if (rst_n && ch_eq_valid && ch_eq_beat.tones.first &&
        ch_eq_beat.tones.info.desc.slot_type inside {SLOT_HDR, SLOT_DATA}) begin
      if (smooth_queue.size() == 0) begin
        fail("header or data symbol with nothing expected");
      end else begin
        automatic bit smoothed = smooth_queue.pop_front();
        if (ch_eq_beat.smoothed != smoothed) begin
          fail($sformatf(
               "slot %0d smoothed %0b, expected %0b",
               ch_eq_beat.tones.info.desc.slot_num,
               ch_eq_beat.smoothed,
               smoothed
               ));
        end
      end
    end
  end

  // SNR weight field, (16 + m) x 2^(e - 18), from 2^-14 up to 253,952. Every
  // cut of the weight and the noise factor rounds down, by up to 8 % in all.
  real worst_weight = 0.0;
  real top_weight = 0.0;

  function automatic void check_weight(int j, logic [SNR_W-1:0] field, real expected);
    real seen = (16.0 + field[3:0]) * (2.0 ** ($signed({1'b0, field[8:4]}) - 18));
    real bound = (expected > 253952.0) ? 253952.0 :
        ((expected < 2.0 ** -14) ? 2.0 ** -14 : expected);
    real ratio = seen / bound;
    real spread = (ratio > 1.0) ? ratio - 1.0 : 1.0 - ratio;
    if (spread > worst_weight) worst_weight = spread;
    if (expected > top_weight) top_weight = expected;
    if (ratio < 0.88 || ratio > 1.06) begin
      fail($sformatf(
           "symbol %0d tone %0d: weight %f, expected %f", symbols_checked, j, seen, expected));
    end
  endfunction

  // Inverse gain field, (1 + m / 4096) x 2^e, against the rounded model H
  // and the model's sigma_n^2. The field carries 2^-11 of itself. The unit
  // holds sigma_n^2 in its own 11-bit format and its H within the store's
  // bound of the model's, which move 1 / g = 1 + sigma^2 / |H|^2 by their
  // relative errors times the noise's share 1 - g.
  real worst_gain = 0.0;
  int  gains_checked = 0;

  // Relative bound on |H|^2 of the unit's store against the rounded model,
  // from the store's bound plus the rounding in each part
  function automatic real power_spread(int a);
    real magnitude = $sqrt(stored_power(h_model[a]));
    real slack = $sqrt(2.0) * (h_bound[a] + 0.5);
    if (magnitude <= slack) return -1.0;
    return (2.0 * magnitude * slack + slack * slack) / (magnitude * magnitude);
  endfunction

  function automatic void check_gain(int j, eq_gain_t field, real expected, real share, real h_rel);
    real seen = (1.0 + field.mantissa / 4096.0) * (2.0 ** field.exponent);
    real spread = (seen > expected) ? seen / expected - 1.0 : 1.0 - seen / expected;
    if (h_rel < 0.0 || expected * (1.0 - share * h_rel) >= 2.0 ** 16) return;
    gains_checked++;
    if (spread > worst_gain) worst_gain = spread;
    if (spread > 2.0 ** -11 + share * (2.0 ** -10 + h_rel)) begin
      fail($sformatf(
           "symbol %0d tone %0d: inverse gain %f, expected %f", symbols_checked, j, seen, expected
           ));
    end
  endfunction

  // Residual offset loop, in 2^-32 turns
  real loop_integ = 0.0;
  int  loop_checks = 0;

  function automatic void check_loop(expect_t e);
    real err = e.cpe / (2.0 * PI) * (2.0 ** 32);
    real delta;
    real seen = real'($signed(eq_corr_delta));
    real tol;
    loop_integ += err / (2.0 ** cfg.loop_ki);
    delta = -(err / (2.0 ** cfg.loop_kp) + loop_integ);
    tol   = 2.0e-3 / (2.0 * PI) * (2.0 ** 32) * (2.0 ** (-1.0 * cfg.loop_kp) + 2.0 ** (-1.0 * cfg.loop_ki) * (loop_checks + 1)) + 64.0;
    if (seen - delta > tol || delta - seen > tol) begin
      fail($sformatf("loop delta %0.0f, expected %0.0f", seen, delta));
    end
    loop_checks++;
  endfunction

  int status_seen = 0;
  int refresh_skips = 0;
  int uncorrectable_events = 0;
  int corrected_events = 0;
  int delta_events = 0;

  always @(posedge clk) begin
    if (rst_n && eq_ctrl_valid) begin
      if (status_queue.size() == 0) begin
        fail("status with nothing expected");
      end else begin
        automatic expect_t e = status_queue.pop_front();
        automatic real     evm_seen = eq_ctrl_status.evm / 65536.0;
        if (!e.sym_erase && (evm_seen - e.evm > 0.1 * e.evm + 2.0e-4 || e.evm - evm_seen > 0.1 * e.evm + 2.0e-4)) begin
          fail($sformatf("EVM %f, expected %f", evm_seen, e.evm));
        end
        if (!e.sym_erase && eq_ctrl_status.pilots_short) fail("pilots_short set");
        if (eq_ctrl_status.evm_none != e.evm_none) begin
          fail($sformatf("evm_none %0b, expected %0b", eq_ctrl_status.evm_none, e.evm_none));
        end
        if (eq_ctrl_status.slip != e.slip) begin
          fail($sformatf("slip %0d, expected %0d", eq_ctrl_status.slip, e.slip));
        end
        if (e.desc.slot_type == SLOT_DATA && !eq_corr_delta_valid)
          fail("no loop update on a data symbol");
        if (e.desc.slot_type == SLOT_DATA && !e.sym_erase) check_loop(e);
        status_seen++;
      end
    end
    if (rst_n && ch_regs_refresh_skipped) refresh_skips++;
    if (rst_n && ch_regs_uncorrectable) uncorrectable_events++;
    if (rst_n && ch_regs_corrected) corrected_events++;
    if (rst_n && eq_corr_delta_valid) delta_events++;
  end

  // One report per midamble pair, ahead of the next symbol's first beat
  always @(posedge clk) begin
    if (rst_n && ch_status_valid) begin
      if (report_queue.size() == 0) begin
        fail("slip report with none expected");
      end else begin
        automatic report_t r = report_queue.pop_front();
        if (ch_status.desc.slot_type != SLOT_PAIR || ch_status.desc.slot_num != r.desc.slot_num) begin
          fail($sformatf(
               "report for slot %0d, expected slot %0d", ch_status.desc.slot_num, r.desc.slot_num));
        end
        if (ch_status.slip != r.slip) begin
          fail($sformatf(
               "pair at slot %0d reports slip %0d, expected %0d",
               ch_status.desc.slot_num,
               ch_status.slip,
               r.slip
               ));
        end
        if (ch_status.slip != 0) slips_found++;
        reports_seen++;
      end
    end
    if (rst_n && ch_eq_valid && ch_eq_beat.tones.first && report_queue.size() != 0) begin
      automatic logic [SLOT_NUM_W-1:0] ahead;
      ahead = ch_eq_beat.tones.info.desc.slot_num - report_queue[0].desc.slot_num;
      if (ahead != 0 && !ahead[SLOT_NUM_W-1]) fail("slip report after the next symbol");
    end
  end

  // Stored estimate against the exact channel, per tone, over CE symbols
  real tone_err [1120];
  int  tone_hits[1120];

  always @(posedge clk) begin
    if (rst_n && edge_watch) begin
      for (int l = 0; l < 4; l++) begin
        if (u_ch.u_store.wr_valid[l] && !u_ch.u_store.wr_pilot[l]) begin
          automatic int    a = u_ch.u_store.wr_index[l];
          automatic cplx_r exact;
          automatic cplx_r seen;
          exact = cmul(channel[a], cexpj(-2.0 * PI * k_of_active(a) * $signed(BACKOFF) / N_FFT));
          seen = '{
              real'($signed(u_ch.u_store.wr_h[l].re)),
              real'($signed(u_ch.u_store.wr_h[l].im))
          };
          tone_err[a] += cabs2('{seen.re - exact.re, seen.im - exact.im});
          tone_hits[a]++;
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic wait_idle();
    while (expect_queue.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  initial begin
    rst_n               = 1'b1;
    ctrl_eq_loop_clear  = 1'b0;
    ctrl_ch_set_valid   = 1'b0;
    ctrl_ch_noise_ratio = '0;
    eq_timing           = '0;
    cfg                 = '0;
    cfg.smooth_enable   = 1'b1;
    cfg.min_pilots      = 6'd40;
    cfg.evm_erase       = 16'hFFFF;
    cfg.evm_loss        = 16'hFFFF;
    cfg.loop_kp         = 5'd11;
    cfg.loop_ki         = 5'd16;
    symbol_order(order);
    noise_sigma = AMP * 0.02;
    new_channel(AMP);
    #0.2 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // CE, then the header and data back to back (header pilots right after
    // the last CE tone)
    send_ce(1'b0);
    send_data(SLOT_HDR, 0, E_CE, 0.05, 1'b0);
    send_data(SLOT_DATA, 0, E_CE + 1, 0.2, 1'b0);
    send_data(SLOT_DATA, 1, E_CE, -0.3, 1'b0);
    send_data(SLOT_DATA, 2, E_CE - 1, 0.1, 1'b0);

    // Midamble right behind the data, with its own phase and a changed
    // channel on the lower half. The change turns by 0.17 rad between the
    // two parts of the half, below the slip bound of 0.43 rad.
    for (int a = 0; a < 560; a++) channel[a] = cmul(channel[a], cexpj(0.0006 * a));
    send_pair(1'b1, 1'b0, 1'b0, 0.7, 1'b1);
    send_data(SLOT_DATA, 3, E_CE, 0.15, 1'b0);
    send_data(SLOT_DATA, 4, E_CE, -0.15, 1'b0);
    wait_idle();
    $display("ch_eq: midamble refresh checked, worst %f", worst_diff);

    // A flagged midamble does not refresh
    for (int a = 560; a < 1120; a++) channel[a] = cmul(channel[a], cexpj(0.001 * (a - 560)));
    send_pair(1'b0, 1'b1, 1'b0, -0.4, 1'b1);
    send_data(SLOT_DATA, 5, E_CE, 0.0, 1'b0);
    wait_idle();
    if (refresh_skips != 1) fail($sformatf("%0d refresh skips, expected 1", refresh_skips));

    // Store faults: two bits on the top pilot, two on a data tone, one on
    // another data tone
    u_ch.u_store.pilot_q[55] = u_ch.u_store.pilot_q[55] ^ 39'h11;
    h_bad_model[order[55]]   = 1'b1;
    u_ch.u_store.g_bank[4].u_ram.g_macro.g_row[1].g_col[0].u_tile.g_macro.u_macro.flip_bit(5, 3);
    u_ch.u_store.g_bank[4].u_ram.g_macro.g_row[1].g_col[0].u_tile.g_macro.u_macro.flip_bit(5, 20);
    h_bad_model[300] = 1'b1;
    u_ch.u_store.g_bank[5].u_ram.g_macro.g_row[2].g_col[0].u_tile.g_macro.u_macro.flip_bit(23, 7);
    send_data(SLOT_DATA, 6, E_CE, 0.25, 1'b0);
    wait_idle();
    if (uncorrectable_events == 0) fail("no uncorrectable event");
    if (corrected_events == 0) fail("no corrected event");

    // An upper-half refresh rewrites the broken pilot word
    send_pair(1'b0, 1'b0, 1'b0, 0.2, 1'b1);
    send_data(SLOT_DATA, 7, E_CE, -0.05, 1'b0);
    wait_idle();

    // Loop clear
    @(posedge clk);
    ctrl_eq_loop_clear <= 1'b1;
    @(posedge clk);
    ctrl_eq_loop_clear <= 1'b0;
    loop_integ = 0.0;

    // A flagged CE erases the data that follows. The header is still
    // equalized, with the previous estimate.
    sf_seq++;
    send_ce(1'b1);
    send_data(SLOT_HDR, 0, E_CE, 0.0, 1'b0);
    send_data(SLOT_DATA, 0, E_CE, 0.0, 1'b1);
    wait_idle();

    // A clean CE restores the channel
    sf_seq++;
    new_channel(AMP * 0.7);
    send_ce(1'b0);
    send_data(SLOT_HDR, 0, E_CE, -0.1, 1'b0);
    send_data(SLOT_DATA, 0, E_CE, 0.3, 1'b0);
    wait_idle();

    // A flagged header is still equalized, a flagged data symbol is erased
    send_data(SLOT_HDR, 0, E_CE, 0.1, 1'b0, 1'b1);
    send_data(SLOT_DATA, 1, E_CE, 0.0, 1'b1, 1'b1);
    wait_idle();

    // A window one sample late, then one sample early, each in an epoch of
    // its own as the frame controller's moves would give
    slip_samples = 1;
    send_data(SLOT_DATA, 3, E_CE, 0.0, 1'b0);
    epoch_count++;
    slip_samples = -1;
    send_data(SLOT_DATA, 4, E_CE, 0.0, 1'b0);
    epoch_count++;
    slip_samples = 0;
    wait_idle();

    // Erasure by pilot EVM, then by too few pilots (the loop holds)
    cfg.evm_erase = 16'd10;
    send_data(SLOT_DATA, 1, E_CE, 0.1, 1'b0);
    wait_idle();
    cfg.evm_erase  = 16'hFFFF;
    cfg.min_pilots = 6'd57;
    send_data(SLOT_DATA, 2, E_CE, 0.1, 1'b0);
    wait_idle();
    cfg.min_pilots = 6'd40;

    // A group of tones faded at the CE returns at the next midamble above
    // half the range of the 18-bit estimate, with the pair and the data two
    // exponents up. Tones with a = 692 to 706 hold no pilot, and neither do
    // the two tones on each side that the smoother mixes them into. The
    // faded CE keeps their weight in theta small.
    sf_seq++;
    new_channel(AMP);
    for (int a = 692; a <= 706; a++) channel[a] = cscale(channel[a], 0.02);
    send_ce(1'b0);
    send_data(SLOT_HDR, 0, E_CE, 0.0, 1'b0);
    send_data(SLOT_DATA, 0, E_CE, 0.1, 1'b0);
    wait_idle();
    for (int a = 692; a <= 706; a++) channel[a] = cscale(cexpj(-0.3), 72000.0);
    send_pair(1'b0, 1'b0, 1'b0, 0.3, 1'b1, E_CE + 2);
    send_data(SLOT_DATA, 1, E_CE + 2, 0.3, 1'b0);
    send_data(SLOT_DATA, 2, E_CE + 2, -0.2, 1'b0);
    wait_idle();
    $display("ch_eq: strong tones after a midamble checked");

    // A midamble whose window sits one sample after the CE's, with the
    // far end 0.254 samples late by the loop's prediction. The refreshed
    // half must stay in the CE's reference, which the data behind checks.
    sf_seq++;
    new_channel(AMP);
    send_ce(1'b0);
    send_data(SLOT_HDR, 0, E_CE, 0.0, 1'b0);
    send_data(SLOT_DATA, 0, E_CE, 0.1, 1'b0);
    wait_idle();
    publish_timing(0.3, -0.046, slot_count - 1);
    cfg.timing_enable = 1'b1;
    late_samples = 0.254 - 1.0;
    send_pair(1'b1, 1'b0, 1'b0, 0.4, 1'b1, E_CE, 1);
    late_samples = 0.0;
    cfg.timing_enable = 1'b0;
    send_data(SLOT_DATA, 1, E_CE, -0.2, 1'b0);
    send_data(SLOT_DATA, 2, E_CE, 0.2, 1'b0);
    wait_idle();
    $display("ch_eq: midamble ramp checked");

    // A slip in the last data slot before a midamble, far end one sample
    // late. The equalizer reports it and publishes tau moved by the whole
    // sample, so the pair's ramp removes it and its slope shows nothing.
    // The pair lies in the slip interval all the same, keeps the stored
    // half and reports no second slip. The data behind come from the moved
    // window, in the next epoch.
    slip_samples = -1;
    send_data(SLOT_DATA, 3, E_CE, 0.0, 1'b0);
    wait_idle();
    publish_timing(1.0, 0.0, slot_count - 1);
    cfg.timing_enable = 1'b1;
    send_pair(1'b0, 1'b0, 1'b0, 0.3, 1'b1, E_CE, 0, 0);
    cfg.timing_enable = 1'b0;
    slip_samples = 0;
    epoch_count++;
    send_data(SLOT_DATA, 4, E_CE, -0.1, 1'b0);
    wait_idle();

    // A slip in a midamble's prefix, far end one sample early, found only
    // by the pair's slope
    send_data(SLOT_DATA, 5, E_CE, 0.1, 1'b0);
    slip_samples = 1;
    send_pair(1'b1, 1'b0, 1'b0, -0.2, 1'b1, E_CE, 0, -1);
    slip_samples = 0;
    epoch_count++;
    send_data(SLOT_DATA, 6, E_CE, 0.2, 1'b0);
    wait_idle();
    if (refresh_skips != 3) fail($sformatf("%0d refresh skips, expected 3", refresh_skips));
    if (slips_found != 1) fail($sformatf("%0d pair slips reported, expected 1", slips_found));
    $display("ch_eq: pair slips checked");

    // A header one sample late keeps its tones and reports the slip while
    // its pilot EVM passes the erasure threshold. The data symbol behind it
    // in the same epoch is erased.
    cfg.evm_erase = 16'hFFFF;
    slip_samples  = 1;
    send_data(SLOT_HDR, 0, E_CE, 0.05, 1'b0);
    send_data(SLOT_DATA, 7, E_CE, 0.0, 1'b0);
    epoch_count++;
    slip_samples = 0;
    wait_idle();
    cfg.evm_erase = 16'hFFFF;

    // The same header under a tight erasure threshold is erased and reports
    // no slip. It still gives up the channel of its superframe.
    sf_seq++;
    send_ce(1'b0);
    cfg.evm_erase = 16'd10;
    slip_samples  = 1;
    send_data(SLOT_HDR, 0, E_CE, 0.05, 1'b0);
    slip_samples = 0;
    wait_idle();
    cfg.evm_erase = 16'hFFFF;

    // Smoothing bands that follow the offset, two tones narrower than the
    // guard. A band beside DC leaves a run of one to four tones unsmoothed,
    // and the tones beside the band take the one-sided filter, also for the
    // refresh. The bands lie in either half, at the DC gap and across it. A
    // write to the guard after the CE does not move the band of its
    // superframe.
    begin
      localparam int BANDS = 8;
      automatic int eps_list  [BANDS] = '{-10240, 18432, 1229, -4096, -18432, 11264, -13312, 2048};
      automatic int width_list[BANDS] = '{1, 2, 3, 15, 0, 4, 3, 4};
      for (int i = 0; i < BANDS; i++) begin
        sf_seq++;
        new_channel(AMP);
        arm_offset(eps_list[i]);
        cfg_dc_guard = DC_GUARD_W'(width_list[i]);
        send_ce(1'b0);
        cfg_dc_guard = DC_GUARD_W'(width_list[(i+1)%BANDS]);
        send_data(SLOT_HDR, 0, E_CE, 0.05, 1'b0);
        send_data(SLOT_DATA, 0, E_CE, 0.1, 1'b0);
        send_pair(i % 2 == 0, 1'b0, 1'b0, 0.2, 1'b1);
        send_data(SLOT_DATA, 1, E_CE, -0.1, 1'b0);
        wait_idle();
        $display("ch_eq: guard band %0d to %0d checked", band_low, band_high);
      end
      arm_offset(0);
      cfg_dc_guard = '0;
    end

    // Band-edge tones against the exact channel over 48 CE symbols, in
    // units of the least-squares noise 2 sigma^2
    edge_watch = 1'b1;
    for (int i = 0; i < 48; i++) send_ce(1'b0);
    repeat (100) @(posedge clk);
    edge_watch = 1'b0;
    begin
      automatic int edges[4] = '{0, 559, 560, 1119};
      automatic int nears[4] = '{1, 558, 561, 1118};
      automatic real edge_mean = 0.0;
      automatic real near_mean = 0.0;
      automatic real inner_mean = 0.0;
      automatic real ls_noise = 2.0 * noise_sigma * noise_sigma;
      for (int i = 0; i < 4; i++) begin
        automatic real e = tone_err[edges[i]] / tone_hits[edges[i]] / ls_noise;
        automatic real n = tone_err[nears[i]] / tone_hits[nears[i]] / ls_noise;
        $display("ch_eq: edge tone a = %0d error %.2f, next tone a = %0d error %.2f", edges[i], e,
                 nears[i], n);
        edge_mean += e / 4.0;
        near_mean += n / 4.0;
      end
      for (int a = 100; a < 460; a++) if (!is_pilot(k_of_active(a))) inner_mean += tone_err[a];
      inner_mean = inner_mean / (360 - 18) / 48 / ls_noise;
      $display("ch_eq: band-edge error %.2f, next tones %.2f, inner tones %.2f", edge_mean,
               near_mean, inner_mean);
      if (edge_mean > 0.8) fail($sformatf("band-edge error %.2f above 0.8", edge_mean));
    end

    $display("ch_eq: stored CE tones within %.3f LSB of the exact estimate", store_worst);
    if (ce_est_queue.size() != 0) fail("CE tones missing from the store");
    if (status_queue.size() != 0) fail("status missing");
    if (smooth_queue.size() != 0) fail("header or data symbol missing on the channel stream");
    if (report_queue.size() != 0) fail("slip report missing");
    if (loop_checks < 8) fail($sformatf("only %0d loop updates checked", loop_checks));
    $display("ch_eq: %0d symbols, worst error %f, error power %.1f dB below the signal",
             symbols_checked, worst_diff, 10.0 * $log10(ref_power / (err_power + 1.0e-30)));
    $display("ch_eq: worst SNR weight error %.1f%%, largest weight %.0f", 100.0 * worst_weight,
             top_weight);
    $display("ch_eq: %0d inverse gains checked, worst error %.2e", gains_checked, worst_gain);
    if (errors == 0) $display("TEST PASSED");
    else $error("ch_eq: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  // One process drives the stream, one beat a cycle from a queue, so that
  // back-to-back symbols never write the valid twice in one time step. It
  // is declared last to keep the random streams of the processes above.
  always @(posedge clk) begin
    if (beat_queue.size() != 0) begin
      fft_ch_valid <= 1'b1;
      fft_ch_beat  <= beat_queue.pop_front();
    end else begin
      fft_ch_valid <= 1'b0;
    end
  end

  // Every tone written from a CE symbol against the model's exact estimate.
  // Declared after the stream driver, to keep the random streams above.
  always @(posedge clk) begin
    if (rst_n && u_ch.back_valid[0] && u_ch.back_side.kind == amr_ch_pkg::PASS_CE) begin
      if (ce_est_queue.size() == 0) begin
        fail("CE tones stored with no estimate expected");
      end else begin
        for (int l = 0; l < 4; l++) begin
          automatic int a = u_ch.back_side.active + l;
          automatic cplx_r exact = clip_h(ce_est_queue[0][a]);
          automatic
          cplx_r
          seen = '{real'($signed(u_ch.back_h[l].re)), real'($signed(u_ch.back_h[l].im))};
          automatic real error = part_error(seen, exact);
          if (error > store_worst) store_worst = error;
          if (error > STORE_BOUND) begin
            fail($sformatf(
                 "tone a = %0d stored (%.0f, %.0f), exact (%f, %f)",
                 a,
                 seen.re,
                 seen.im,
                 exact.re,
                 exact.im
                 ));
          end
        end
        if (u_ch.back_side.last) void'(ce_est_queue.pop_front());
      end
    end
  end

endmodule
