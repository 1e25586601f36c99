// ============================================================================
// tb.sv : channel estimator and equalizer against a double model
// ============================================================================

`timescale 1ns / 1ps

package ch_eq_pkg;
  import amr_pkg::*;
  import amr_seq_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam int unsigned N_FFT = 2048;

  typedef struct {
    real re;
    real im;
  } cplx_r;

  function automatic cplx_r cmul(cplx_r a, cplx_r b);
    cmul.re = a.re * b.re - a.im * b.im;
    cmul.im = a.re * b.im + a.im * b.re;
  endfunction

  function automatic cplx_r cconj(cplx_r a);
    cconj.re = a.re;
    cconj.im = -a.im;
  endfunction

  function automatic cplx_r cscale(cplx_r a, real s);
    cscale.re = a.re * s;
    cscale.im = a.im * s;
  endfunction

  function automatic cplx_r cadd(cplx_r a, cplx_r b);
    cadd.re = a.re + b.re;
    cadd.im = a.im + b.im;
  endfunction

  function automatic cplx_r cexpj(real phase);
    cexpj.re = $cos(phase);
    cexpj.im = $sin(phase);
  endfunction

  function automatic real cabs2(cplx_r a);
    return a.re * a.re + a.im * a.im;
  endfunction

  function automatic real gauss();
    real u1 = $urandom_range(1, 1000000) / 1000001.0;
    real u2 = $urandom_range(0, 1000000) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // Tone numbering
  function automatic int k_of_active(int a);
    return (a < 560) ? a - 560 : a - 559;
  endfunction

  function automatic int active_of_k(int k);
    return (k < 0) ? k + 560 : k + 559;
  endfunction

  function automatic bit is_pilot(int k);
    int m = (k < 0) ? -k : k;
    return (m >= 10) && (m <= 550) && ((m - 10) % 20 == 0);
  endfunction

  function automatic real pilot_value(int p);
    return PILOT_SIGN[p] ? -1.0 : 1.0;
  endfunction

  // Header and data symbol order: pilots, then data tones, ascending k
  function automatic void symbol_order(output int order[1120]);
    int n = 0;
    for (int a = 0; a < 1120; a++) if (is_pilot(k_of_active(a))) order[n++] = a;
    for (int a = 0; a < 1120; a++) if (!is_pilot(k_of_active(a))) order[n++] = a;
  endfunction

endpackage

module tb;
  import amr_pkg::*;
  import amr_seq_pkg::*;
  import ch_eq_pkg::*;

  localparam int unsigned BACKOFF = 16;
  localparam int unsigned WATCHDOG = 60000;
  localparam int unsigned E_CE = 4;
  localparam real AMP = 6000.0;

  logic                   clk;
  logic                   rst_n;
  cfg_eq_t                cfg;
  logic                   fft_ch_valid;
  tone_beat_t             fft_ch_beat;
  logic                   ch_eq_valid;
  ch_beat_t               ch_eq_beat;
  logic                   ch_regs_corrected;
  logic                   ch_regs_uncorrectable;
  logic                   ch_regs_refresh_skipped;
  logic                   ctrl_eq_loop_clear;
  logic                   eq_dmp_valid;
  eq_beat_t               eq_dmp_beat;
  logic                   eq_corr_delta_valid;
  logic       [NCO_W-1:0] eq_corr_delta;
  logic                   eq_ctrl_valid;
  eq_status_t             eq_ctrl_status;

  amr_channel_est u_ch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .fft_ch_valid           (fft_ch_valid),
      .fft_ch_beat            (fft_ch_beat),
      .ch_eq_valid            (ch_eq_valid),
      .ch_eq_beat             (ch_eq_beat),
      .ch_regs_corrected      (ch_regs_corrected),
      .ch_regs_uncorrectable  (ch_regs_uncorrectable),
      .ch_regs_refresh_skipped(ch_regs_refresh_skipped)
  );

  amr_equalizer u_eq (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .ch_eq_valid        (ch_eq_valid),
      .ch_eq_beat         (ch_eq_beat),
      .ctrl_eq_loop_clear (ctrl_eq_loop_clear),
      .eq_dmp_valid       (eq_dmp_valid),
      .eq_dmp_beat        (eq_dmp_beat),
      .eq_corr_delta_valid(eq_corr_delta_valid),
      .eq_corr_delta      (eq_corr_delta),
      .eq_ctrl_valid      (eq_ctrl_valid),
      .eq_ctrl_status     (eq_ctrl_status)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ==========================================================================
  // Model state
  // ==========================================================================

  cplx_r       channel     [1120];
  cplx_r       h_model     [1120];
  bit          h_bad_model [1120];
  real         noise_model;
  real         noise_sigma;
  int          order       [1120];
  int unsigned errors = 0;
  int unsigned sf_seq = 0;

  typedef struct {
    int         slip;
    cplx_r      y[DATA_TONES];
    real        weight[DATA_TONES];
    bit         erase[DATA_TONES];
    bit         sym_erase;
    real        evm;
    real        cpe;
    slot_desc_t desc;
  } expect_t;

  expect_t expect_queue[$];
  expect_t status_queue[$];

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
  int slip_samples = 0;

  function automatic cplx_r receive(int a, cplx_r x, real phase, int exponent);
    int    k = k_of_active(a);
    cplx_r v;
    v = cmul(cmul(x, channel[a]),
             cexpj(-2.0 * PI * k * ($signed(BACKOFF) - slip_samples) / N_FFT + phase));
    v.re += noise_sigma * gauss();
    v.im += noise_sigma * gauss();
    return cscale(v, 2.0 ** ($signed(E_CE) - exponent));
  endfunction

  function automatic logic signed [15:0] quant(real v);
    real r = (v >= 0.0) ? $floor(v + 0.5) : -$floor(-v + 0.5);
    if (r > 32767.0) r = 32767.0;
    if (r < -32767.0) r = -32767.0;
    return 16'(int'(r));
  endfunction

  // The store keeps 16-bit parts of H
  function automatic cplx_r clip_h(cplx_r h);
    clip_h.re = (h.re > 32767.0) ? 32767.0 : (h.re < -32767.0) ? -32767.0 : h.re;
    clip_h.im = (h.im > 32767.0) ? 32767.0 : (h.im < -32767.0) ? -32767.0 : h.im;
  endfunction

  // ==========================================================================
  // Model estimator: LS, ramp, smoothing, noise
  // ==========================================================================

  function automatic void smooth_model(input cplx_r ls[1120], input int a_low, input int a_high,
                                       output cplx_r est[1120], output real residual,
                                       output int count);
    cplx_r d[1120];
    residual = 0.0;
    count    = 0;
    for (int a = a_low; a <= a_high; a++) begin
      d[a] = cmul(ls[a], cexpj(2.0 * PI * k_of_active(a) * $signed(BACKOFF) / N_FFT));
    end
    for (int a = a_low; a <= a_high; a++) begin
      cplx_r s;
      bit    edge_tone = (a == 0 || a == 559 || a == 560 || a == 1119);
      bit    near_edge = (a == 1 || a == 558 || a == 561 || a == 1118);
      if (edge_tone || !cfg.smooth_enable) begin
        s = d[a];
      end else if (near_edge) begin
        s = cscale(cadd(cadd(d[a-1], d[a+1]), cscale(d[a], 2.0)), 0.25);
      end else begin
        s = cscale(cadd(cadd(d[a-2], d[a+2]), cscale(cadd(cadd(d[a-1], d[a]), d[a+1]), 2.0)),
                   0.125);
      end
      if (!edge_tone && !near_edge) begin
        cplx_r five;
        five = cscale(cadd(cadd(d[a-2], d[a+2]), cscale(cadd(cadd(d[a-1], d[a]), d[a+1]), 2.0)),
                      0.125);
        residual += cabs2('{d[a].re - five.re, d[a].im - five.im});
        count++;
      end
      est[a] = cmul(s, cexpj(-2.0 * PI * k_of_active(a) * $signed(BACKOFF) / N_FFT));
    end
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================

  task automatic send_symbol(slot_desc_t desc, int exponent, bit flagged, cplx_r tone[1120],
                             bit pilots_first);
    int stream[1120];
    if (pilots_first) begin
      stream = order;
    end else begin
      for (int a = 0; a < 1120; a++) stream[a] = a;
    end
    for (int b = 0; b < TONE_BEATS; b++) begin
      fft_ch_valid <= 1'b1;
      fft_ch_beat <= '0;
      fft_ch_beat.first <= (b == 0);
      fft_ch_beat.last <= (b == TONE_BEATS - 1);
      if (b == 0) begin
        fft_ch_beat.info.desc     <= desc;
        fft_ch_beat.info.exponent <= EXP_W'(exponent);
        fft_ch_beat.info.flagged  <= flagged;
      end
      for (int l = 0; l < 4; l++) begin
        int a = stream[4*b+l];
        int k = k_of_active(a);
        fft_ch_beat.tone[l].re <= quant(tone[a].re);
        fft_ch_beat.tone[l].im <= quant(tone[a].im);
        fft_ch_beat.k[l]       <= TONE_IDX_W'(k);
        fft_ch_beat.pilot[l]   <= pilots_first && is_pilot(k);
      end
      @(posedge clk);
    end
    fft_ch_valid <= 1'b0;
  endtask

  function automatic slot_desc_t make_desc(slot_type_e slot, int data_index);
    slot_desc_t d = '0;
    d.sf_seq     = 8'(sf_seq);
    d.slot_type  = slot;
    d.backoff    = 8'(BACKOFF);
    d.data_index = 10'(data_index);
    return d;
  endfunction

  // CE symbol: stream, and the model's new estimate unless flagged
  task automatic send_ce(bit flagged);
    cplx_r tone[1120];
    cplx_r ls[1120];
    cplx_r est[1120];
    real   residual;
    int    count;
    for (int a = 0; a < 1120; a++) begin
      cplx_r c = '{CE_SIGN[a] ? -1.0 : 1.0, 0.0};
      tone[a] = receive(a, c, 0.0, E_CE);
      ls[a] =
          cscale('{real'(quant(tone[a].re)), real'(quant(tone[a].im))}, CE_SIGN[a] ? -1.0 : 1.0);
    end
    if (!flagged) begin
      smooth_model(ls, 0, 1119, est, residual, count);
      for (int a = 0; a < 1120; a++) begin
        h_model[a]     = est[a];
        h_bad_model[a] = 1'b0;
      end
      noise_model = residual / (count * 46.0 / 64.0);
    end
    send_symbol(make_desc(SLOT_CE, 0), E_CE, flagged, tone, 1'b0);
  endtask

  // Midamble pair: T1 refreshes the model half unless a window is flagged
  task automatic send_pair(bit lower, bit flagged_t1, bit flagged_t2, real phase, bit ce_ok,
                           int exponent = E_CE);
    cplx_r      tone                          [1120];
    cplx_r      ls                            [1120];
    cplx_r      est                           [1120];
    real        residual;
    int         count;
    int         a_low = lower ? 0 : 560;
    int         a_high = lower ? 559 : 1119;
    slot_desc_t d1 = make_desc(SLOT_PAIR, 0);
    slot_desc_t d2 = make_desc(SLOT_PAIR2, 0);
    cplx_r      corr = '{0.0, 0.0};
    d1.midamble   = 1'b1;
    d1.lower_half = lower;
    d2.midamble   = 1'b1;
    d2.lower_half = lower;
    for (int a = 0; a < 1120; a++) begin
      int  k = k_of_active(a);
      int  m = (k < 0) ? -k : k;
      real t = TRAIN_SIGN[m-1] ? -1.0 : 1.0;
      if (a >= a_low && a <= a_high) begin
        tone[a] = receive(a, '{t, 0.0}, phase, exponent);
        ls[a] = cscale('{real'(quant(tone[a].re)), real'(quant(tone[a].im))},
                       t * 2.0 ** (exponent - $signed(E_CE)));
      end else begin
        tone[a] = receive(a, '{0.0, 0.0}, 0.0, exponent);
      end
    end
    if (!flagged_t1 && !flagged_t2 && ce_ok) begin
      real theta;
      smooth_model(ls, a_low, a_high, est, residual, count);
      for (int a = a_low; a <= a_high; a++) begin
        if (!h_bad_model[a]) corr = cadd(corr, cmul(est[a], cconj(h_model[a])));
      end
      theta = $atan2(corr.im, corr.re);
      for (int a = a_low; a <= a_high; a++) begin
        h_model[a]     = clip_h(cmul(est[a], cexpj(-theta)));
        h_bad_model[a] = 1'b0;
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
    cplx_r      x                          [1120];
    cplx_r      s = '{0.0, 0.0};
    real        power = 0.0;
    int         n = 0;
    expect_t    e;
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
          (2.0 ** (exponent - $signed(E_CE))) / (cabs2(
              h_model[a]) + noise_model)
      );
    end
    for (int p = 0; p < 56; p++) begin
      int a = order[p];
      if (!h_bad_model[a] && !erased_ch) begin
        cplx_r z = cscale(y[a], pilot_value(p));
        s = cadd(s, z);
        power += cabs2(y[a]);
        n++;
      end
    end
    e.cpe = (n >= cfg.min_pilots) ? $atan2(s.im, s.re) : 0.0;
    e.evm = (n > 0) ? (power - 2.0 * $sqrt(cabs2(s)) + n) / n : 0.0;
    e.sym_erase = erased_ch || n < cfg.min_pilots || (n >= cfg.min_pilots && e.evm * 65536.0 > cfg.evm_erase);
    e.desc = d;
    // A window one sample late means the far end's symbols came one early
    e.slip = e.sym_erase ? 0 : -slip_samples;
    for (int j = 0; j < DATA_TONES; j++) begin
      int a = order[56+j];
      e.y[j]      = cmul(y[a], cexpj(-e.cpe));
      e.erase[j]  = e.sym_erase || h_bad_model[a];
      // 1 / sigma_eq^2 of the MMSE output
      e.weight[j] = (cabs2(h_model[a]) + noise_model) ** 2 / (noise_model * cabs2(h_model[a]));
    end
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
            if (diff > worst_diff) worst_diff = diff;
            err_power += diff * diff;
            ref_power += cabs2(e.y[j]);
            if (diff > 4.0e-3 + 0.01 * $sqrt(cabs2(e.y[j]))) begin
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

  // SNR weight field, (16 + f) x 2^(e - 2), from 4 up to 253,952. The field
  // truncates to five bits, and the estimates of sigma^2 differ slightly.
  real worst_weight = 0.0;
  real top_weight = 0.0;

  function automatic void check_weight(int j, logic [SNR_W-1:0] field, real expected);
    real seen = (16.0 + field[3:0]) * (2.0 ** ($signed({1'b0, field[7:4]}) - 2));
    real bound = (expected > 253952.0) ? 253952.0 : ((expected < 4.0) ? 4.0 : expected);
    real ratio = seen / bound;
    real spread = (ratio > 1.0) ? ratio - 1.0 : 1.0 - ratio;
    if (spread > worst_weight) worst_weight = spread;
    if (expected > top_weight) top_weight = expected;
    if (ratio < 0.88 || ratio > 1.06) begin
      fail($sformatf("symbol %0d tone %0d: weight %f, expected %f", symbols_checked, j, seen,
                     expected));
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

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic wait_idle();
    while (expect_queue.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  initial begin
    rst_n              = 1'b1;
    fft_ch_valid       = 1'b0;
    fft_ch_beat        = '0;
    ctrl_eq_loop_clear = 1'b0;
    cfg                = '0;
    cfg.smooth_enable  = 1'b1;
    cfg.min_pilots     = 6'd40;
    cfg.evm_erase      = 16'hFFFF;
    cfg.evm_loss       = 16'hFFFF;
    cfg.loop_kp        = 5'd11;
    cfg.loop_ki        = 5'd16;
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
    // channel on the lower half
    for (int a = 0; a < 560; a++) channel[a] = cmul(channel[a], cexpj(0.002 * a));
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

    // A window one sample late, then one sample early
    slip_samples = 1;
    send_data(SLOT_DATA, 3, E_CE, 0.0, 1'b0);
    slip_samples = -1;
    send_data(SLOT_DATA, 4, E_CE, 0.0, 1'b0);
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
    // exponents up. Tones with a = 691 to 706 hold no pilot. The faded CE
    // keeps their weight in theta small.
    sf_seq++;
    new_channel(AMP);
    for (int a = 691; a <= 706; a++) channel[a] = cscale(channel[a], 0.02);
    send_ce(1'b0);
    send_data(SLOT_HDR, 0, E_CE, 0.0, 1'b0);
    send_data(SLOT_DATA, 0, E_CE, 0.1, 1'b0);
    wait_idle();
    for (int a = 691; a <= 706; a++) channel[a] = cscale(cexpj(-0.3), 72000.0);
    send_pair(1'b0, 1'b0, 1'b0, 0.3, 1'b1, E_CE + 2);
    send_data(SLOT_DATA, 1, E_CE + 2, 0.3, 1'b0);
    send_data(SLOT_DATA, 2, E_CE + 2, -0.2, 1'b0);
    wait_idle();
    $display("ch_eq: strong tones after a midamble checked");

    if (status_queue.size() != 0) fail("status missing");
    if (loop_checks < 8) fail($sformatf("only %0d loop updates checked", loop_checks));
    $display("ch_eq: %0d symbols, worst error %f, error power %.1f dB below the signal",
             symbols_checked, worst_diff, 10.0 * $log10(ref_power / (err_power + 1.0e-30)));
    $display("ch_eq: worst SNR weight error %.1f%%, largest weight %.0f", 100.0 * worst_weight,
             top_weight);
    if (errors == 0) $display("TEST PASSED");
    else $error("ch_eq: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
