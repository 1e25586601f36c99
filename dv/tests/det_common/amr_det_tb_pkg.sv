// ============================================================================
// amr_det_tb_pkg.sv : preamble generator, channel and scoreboard
// ============================================================================

`timescale 1ns / 1ps

package amr_det_tb_pkg;
  import amr_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam real PI = 3.14159265358979323846;
  localparam int FFT_SIZE = 2048;
  localparam int SEG = 256;
  localparam int SLOT = 2304;
  localparam int SYNC_TONES = 70;
  localparam int TRAIN_TONES = 560;
  localparam int ACTIVE = 560;
  localparam int ADC_FULL = 2047;
  localparam int SEED_SYNC = 'h0F3A;
  localparam int SEED_TRAIN = 'h2B51;

  typedef struct {
    real re;
    real im;
  } cplx_r;

  function automatic cplx_r c_make(real re, real im);
    cplx_r c;
    c.re = re;
    c.im = im;
    return c;
  endfunction

  function automatic cplx_r c_add(cplx_r a, cplx_r b);
    return c_make(a.re + b.re, a.im + b.im);
  endfunction

  function automatic cplx_r c_mul(cplx_r a, cplx_r b);
    return c_make(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
  endfunction

  function automatic cplx_r c_conj(cplx_r a);
    return c_make(a.re, -a.im);
  endfunction

  function automatic cplx_r c_scale(cplx_r a, real s);
    return c_make(a.re * s, a.im * s);
  endfunction

  function automatic cplx_r c_expj(real turns);
    return c_make($cos(2.0 * PI * turns), $sin(2.0 * PI * turns));
  endfunction

  function automatic real abs_real(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  function automatic real rand_unit();
    return ($urandom() + 0.5) / 4294967296.0;
  endfunction

  function automatic real rand_range(real low, real high);
    return low + (high - low) * rand_unit();
  endfunction

  function automatic real rand_gauss();
    return $sqrt(-2.0 * $ln(rand_unit())) * $cos(2.0 * PI * rand_unit());
  endfunction

  // ==========================================================================
  // Known sequences
  // ==========================================================================

  class det_sequences;
    static cplx_r sync_seg [SEG];
    static cplx_r train_sym[FFT_SIZE];
    static bit    ready = 0;

    static function void prbs15(int seed, int count, ref int bits[$]);
      int state = seed;
      bits.delete();
      for (int i = 0; i < count; i++) begin
        int b = ((state >> 14) ^ (state >> 13)) & 1;
        state = ((state << 1) | b) & 'h7FFF;
        bits.push_back(b);
      end
    endfunction

    // In-place radix-2 transform, sign -1 forward and +1 inverse, unscaled
    static function void fft(ref cplx_r x[FFT_SIZE], input int sign);
      int j = 0;
      for (int i = 1; i < FFT_SIZE; i++) begin
        int bit_mask = FFT_SIZE >> 1;
        while (j & bit_mask) begin
          j ^= bit_mask;
          bit_mask >>= 1;
        end
        j |= bit_mask;
        if (i < j) begin
          cplx_r t = x[i];
          x[i] = x[j];
          x[j] = t;
        end
      end
      for (int len = 2; len <= FFT_SIZE; len <<= 1) begin
        for (int start = 0; start < FFT_SIZE; start += len) begin
          for (int k = 0; k < len / 2; k++) begin
            cplx_r w = c_expj(sign * real'(k) / real'(len));
            cplx_r a = x[start+k];
            cplx_r b = c_mul(x[start+k+len/2], w);
            x[start+k] = c_add(a, b);
            x[start+k+len/2] = c_add(a, c_scale(b, -1.0));
          end
        end
      end
    endfunction

    static function void build();
      int bits[$];
      cplx_r spec[FFT_SIZE];
      if (ready) return;

      // Sync segment: tones 8m, m = 1 to 70
      prbs15(SEED_SYNC, SYNC_TONES, bits);
      for (int n = 0; n < SEG; n++) begin
        cplx_r acc = c_make(0.0, 0.0);
        for (int m = 1; m <= SYNC_TONES; m++) begin
          acc = c_add(acc, c_scale(c_expj(real'(8 * m * n) / FFT_SIZE), 1.0 - 2.0 * bits[m-1]));
        end
        sync_seg[n] = acc;
      end

      // Training symbol, upper half
      prbs15(SEED_TRAIN, TRAIN_TONES, bits);
      foreach (spec[k]) spec[k] = c_make(0.0, 0.0);
      for (int k = 1; k <= TRAIN_TONES; k++) spec[k] = c_make(1.0 - 2.0 * bits[k-1], 0.0);
      fft(spec, 1);
      train_sym = spec;
      ready = 1;
    endfunction

    // One data slot with QPSK on every active tone and its prefix
    static function void data_slot(ref cplx_r out[$]);
      cplx_r spec[FFT_SIZE];
      real a = 1.0 / $sqrt(2.0);
      foreach (spec[k]) spec[k] = c_make(0.0, 0.0);
      for (int k = 1; k <= ACTIVE; k++) begin
        spec[k] = c_make($urandom_range(1) ? a : -a, $urandom_range(1) ? a : -a);
        spec[FFT_SIZE-k] = c_make($urandom_range(1) ? a : -a, $urandom_range(1) ? a : -a);
      end
      fft(spec, 1);
      for (int m = 0; m < SLOT; m++) out.push_back(spec[(m-256+FFT_SIZE)%FFT_SIZE]);
    endfunction
  endclass

  // ==========================================================================
  // Scene: impairments of one stretch of signal
  // ==========================================================================

  // SNR is the power of a data symbol over the noise power, per complex
  // sample at the converter. The unboosted sync has 70 of the 1,120 tones,
  // so its own SNR is 12 dB lower.
  class det_scene;
    rand real eps;
    real      psi_deg;
    real      eta;
    real      snr_db;
    real      level_db;
    int       tap_delay[$];
    cplx_r    tap_gain [$];
    real      phase0;

    function new();
      eps      = 0.0;
      psi_deg  = 0.0;
      eta      = 0.0;
      snr_db   = 300.0;
      level_db = -12.0;
      phase0   = 0.0;
      tap_delay.push_back(0);
      tap_gain.push_back(c_make(1.0, 0.0));
    endfunction

    // Picks psi and eta for the image rejection, split between gain and
    // phase by the given share of the image amplitude
    function void set_image(real irr_db, real phase_share);
      real g = $pow(10.0, -irr_db / 20.0);
      real gp = g * phase_share;
      real ge = $sqrt(g * g - gp * gp);
      psi_deg = $atan(gp) * 180.0 / PI;
      eta     = ge;
    endfunction

    function void image_free();
      psi_deg = 0.0;
      eta     = 0.0;
    endfunction

    function cplx_r alpha();
      return c_make($cos(psi_deg * PI / 180.0), eta * $sin(psi_deg * PI / 180.0));
    endfunction

    function cplx_r beta();
      return c_make(eta * $cos(psi_deg * PI / 180.0), -$sin(psi_deg * PI / 180.0));
    endfunction

    // First path strongest, then up to three echoes at least 9 dB weaker
    function void random_multipath();
      int count = $urandom_range(3, 1);
      tap_delay.delete();
      tap_gain.delete();
      tap_delay.push_back(0);
      tap_gain.push_back(c_make(1.0, 0.0));
      for (int i = 0; i < count; i++) begin
        tap_delay.push_back($urandom_range(200, 6));
        tap_gain.push_back(c_scale(c_expj(rand_unit()), rand_range(0.05, 0.35)));
      end
    endfunction

    // Converter codes of the clean samples, with every impairment applied.
    // Sample n of the stretch has absolute index start + n for the offset.
    function void apply(ref cplx_r clean[$], input longint start, ref int code_i[$],
                        ref int code_q[$]);
      real   gain = $pow(10.0, level_db / 20.0) * (ADC_FULL + 1) / $sqrt(ACTIVE);
      real   sigma = gain * $sqrt(2.0 * ACTIVE / $pow(10.0, snr_db / 10.0) / 2.0);
      cplx_r a = alpha();
      cplx_r b = beta();
      code_i.delete();
      code_q.delete();
      for (int n = 0; n < clean.size(); n++) begin
        cplx_r y = c_make(0.0, 0.0);
        cplx_r z;
        cplx_r r;
        real   re;
        real   im;
        for (int t = 0; t < tap_delay.size(); t++) begin
          if (n - tap_delay[t] >= 0) y = c_add(y, c_mul(clean[n-tap_delay[t]], tap_gain[t]));
        end
        z  = c_mul(c_scale(y, gain), c_expj(phase0 + eps * real'(start + n) / FFT_SIZE));
        r  = c_add(c_mul(a, z), c_mul(b, c_conj(z)));
        re = r.re + sigma * rand_gauss();
        im = r.im + sigma * rand_gauss();
        code_i.push_back(clip_round(re));
        code_q.push_back(clip_round(im));
      end
    endfunction

    static function int clip_round(real value);
      int v = int'($floor(value + 0.5));
      if (v > ADC_FULL) v = ADC_FULL;
      if (v < -ADC_FULL - 1) v = -ADC_FULL - 1;
      return v;
    endfunction
  endclass

  // ==========================================================================
  // Stimulus builder
  // ==========================================================================

  // Builds stretches of slots and records where each sync ends
  class det_stimulus;
    int     code_i  [$];
    int     code_q  [$];
    longint sync_end[$];
    real    sync_eps[$];

    function new();
      det_sequences::build();
    endfunction

    // Data slots and the tail of one more (lead samples, so the sync end
    // falls in any lane), then the sync and the first samples of the pair
    function void add_preamble(det_scene scene, int data_slots, int pair_samples, int lead = 0);
      cplx_r  clean                 [$];
      cplx_r  extra                 [$];
      int     ci                    [$];
      int     cq                    [$];
      longint start = code_i.size();
      if (lead > 0) begin
        det_sequences::data_slot(extra);
        for (int m = SLOT - lead; m < SLOT; m++) clean.push_back(extra[m]);
      end
      for (int s = 0; s < data_slots; s++) det_sequences::data_slot(clean);
      for (int m = 0; m < SLOT; m++) clean.push_back(det_sequences::sync_seg[m%SEG]);
      sync_end.push_back(start + clean.size());
      sync_eps.push_back(scene.eps);
      for (int m = 0; m < pair_samples; m++) begin
        clean.push_back(det_sequences::train_sym[(m-512+2*FFT_SIZE)%FFT_SIZE]);
      end
      scene.apply(clean, start, ci, cq);
      foreach (ci[n]) begin
        code_i.push_back(ci[n]);
        code_q.push_back(cq[n]);
      end
    endfunction

    // A midamble: data slots, then the pair on the upper or lower half
    function void add_midamble(det_scene scene, int data_slots, bit lower);
      cplx_r  clean                 [$];
      int     ci                    [$];
      int     cq                    [$];
      longint start = code_i.size();
      for (int s = 0; s < data_slots; s++) det_sequences::data_slot(clean);
      for (int m = 0; m < 2 * SLOT; m++) begin
        cplx_r v = det_sequences::train_sym[(m-512+2*FFT_SIZE)%FFT_SIZE];
        clean.push_back(lower ? c_conj(v) : v);
      end
      for (int s = 0; s < data_slots; s++) det_sequences::data_slot(clean);
      scene.apply(clean, start, ci, cq);
      foreach (ci[n]) begin
        code_i.push_back(ci[n]);
        code_q.push_back(cq[n]);
      end
    endfunction

    // Data slots only, or noise alone
    function void add_slots(det_scene scene, int slots, bit noise_only);
      cplx_r  clean                 [$];
      int     ci                    [$];
      int     cq                    [$];
      longint start = code_i.size();
      for (int s = 0; s < slots; s++) begin
        if (noise_only) for (int m = 0; m < SLOT; m++) clean.push_back(c_make(0.0, 0.0));
        else det_sequences::data_slot(clean);
      end
      scene.apply(clean, start, ci, cq);
      foreach (ci[n]) begin
        code_i.push_back(ci[n]);
        code_q.push_back(cq[n]);
      end
    endfunction

    // Pads to whole beats
    function void pad();
      while (code_i.size() % LANES != 0) begin
        code_i.push_back(0);
        code_q.push_back(0);
      end
    endfunction
  endclass

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  class det_scoreboard;
    longint expect_end    [$];
    real    expect_eps    [$];
    bit     expect_must   [$];
    bit     expect_seen   [$];
    longint seen_end      [$];
    real    seen_coarse   [$];
    longint reported_end  [$];
    int     found;
    int     exact;
    int     near;
    int     missed;
    int     false_alarm;
    int     late;
    real    worst_coarse;
    int     worst_latency;
    int     max_latency;
    int     coarse_over;
    bit     verbose;

    function new(int max_latency = 48);
      this.max_latency = max_latency;
      worst_coarse = 0.0;
      worst_latency = 0;
    endfunction

    function void expect_sync(longint sample_end, real eps, bit must);
      expect_end.push_back(sample_end);
      expect_eps.push_back(eps);
      expect_must.push_back(must);
      expect_seen.push_back(0);
      seen_end.push_back(-1);
      seen_coarse.push_back(0.0);
    endfunction

    // A report is matched to the expected sync end within one segment
    function bit accepts(int i, longint sample_end);
      return sample_end > expect_end[i] - SEG && sample_end < expect_end[i] + SEG;
    endfunction

    function void report(longint sample_end, real coarse, int latency, bit quiet);
      int hit = -1;
      reported_end.push_back(sample_end);
      foreach (expect_end[i]) begin
        if (accepts(i, sample_end)) hit = i;
      end
      if (hit < 0) begin
        false_alarm++;
        if (!quiet) $display("  false report at sample %0d", sample_end);
        return;
      end
      if (expect_seen[hit]) begin
        false_alarm++;
        $display("  second report for the sync ending at %0d", expect_end[hit]);
        return;
      end
      expect_seen[hit] = 1;
      seen_end[hit] = sample_end;
      seen_coarse[hit] = coarse;
      found++;
      if (verbose) begin
        $display("  sync end %0d (lane %0d): offset %0d, coarse %.3f for %.3f, latency %0d",
                 expect_end[hit], sample_end % LANES, sample_end - expect_end[hit], coarse,
                 expect_eps[hit], latency);
      end
      if (sample_end >= expect_end[hit] - 1 && sample_end <= expect_end[hit] + 1) near++;
      if (sample_end == expect_end[hit]) exact++;
      else
        $display(
            "  timing error %0d samples, sync end %0d",
            sample_end - expect_end[hit],
            expect_end[hit]
        );
      if (abs_real(coarse - expect_eps[hit]) > worst_coarse)
        worst_coarse = abs_real(coarse - expect_eps[hit]);
      if (abs_real(coarse - expect_eps[hit]) > 0.25) begin
        coarse_over++;
        $display("  coarse %.3f against %.3f", coarse, expect_eps[hit]);
      end
      if (latency > worst_latency) worst_latency = latency;
      if (latency > max_latency) late++;
    endfunction

    function void finish();
      foreach (expect_end[i]) begin
        if (expect_must[i] && !expect_seen[i]) begin
          missed++;
          $display("  missed the sync ending at %0d (eps %.3f)", expect_end[i], expect_eps[i]);
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // Driver and monitor
  // ==========================================================================

  // Drives the stimulus as conditioned 16-bit samples (converter code in
  // bits 15 to 4) and keeps the cycle stamp of every beat, so a report can
  // be turned back into a sample index.
  class det_env;
    virtual amr_det_tb_if               vif;
    det_stimulus                        stim;
    det_scoreboard                      board;
    longint                             beat_pos;
    logic                 [CYCLE_W-1:0] stamp;
    logic                 [CYCLE_W-1:0] beat_stamp[$];
    longint                             beat_time [$];
    longint                             now;
    longint                             reset_at;
    int                                 reset_len;
    longint                             gap_at;
    int                                 gap_len;
    bit                                 quiet;
    int                                 reports;

    function new(virtual amr_det_tb_if vif, det_stimulus stim, det_scoreboard board);
      this.vif   = vif;
      this.stim  = stim;
      this.board = board;
      beat_pos   = 0;
      stamp      = CYCLE_W'($urandom());
      now        = 0;
      reset_at   = -1;
      reset_len  = 0;
      gap_at     = -1;
      gap_len    = 0;
      quiet      = 0;
      reports    = 0;
    endfunction

    task automatic drive_beat(longint beat);
      for (int l = 0; l < LANES; l++) begin
        vif.beat.sample[l].re <= 16'(stim.code_i[8*beat+l] <<< 4);
        vif.beat.sample[l].im <= 16'(stim.code_q[8*beat+l] <<< 4);
      end
      vif.beat.sat <= '0;
      vif.beat.unc <= '0;
    endtask

    // Cycle i starts at the i-th rising edge. The monitor looks at what the
    // design showed in cycle i - 1, then the beat of cycle i is driven with
    // its stamp. Beats that fall in the reset are skipped.
    task automatic step();
      @(posedge vif.clk);
      monitor();
      stamp++;
      vif.cycle <= stamp;
      now++;
    endtask

    task automatic run();
      longint beats = stim.code_i.size() / LANES;
      while (beat_pos < beats) begin
        step();
        if (gap_at >= 0 && beat_pos == gap_at && gap_len > 0) begin
          // Input valid low for a few cycles; no beat is taken
          vif.rst_n <= 1'b1;
          vif.valid <= 1'b0;
          gap_len--;
          continue;
        end
        if (reset_at >= 0 && beat_pos >= reset_at && reset_len > 0) begin
          vif.rst_n <= 1'b0;
          vif.valid <= 1'b0;
          reset_len--;
          beat_stamp.push_back(stamp);
          beat_time.push_back(-1);
        end else begin
          vif.rst_n <= 1'b1;
          vif.valid <= 1'b1;
          drive_beat(beat_pos);
          beat_stamp.push_back(stamp);
          beat_time.push_back(now);
        end
        beat_pos++;
      end
      step();
      vif.valid <= 1'b0;
      repeat (64) step();
    endtask

    // The stamp names a beat driven at most a few dozen cycles earlier.
    function void monitor();
      longint hit = -1;
      if (vif.det_valid !== 1'b1) return;
      reports++;
      for (longint b = beat_stamp.size() - 1; b >= 0 && b >= beat_stamp.size() - 200; b--) begin
        if (beat_stamp[b] == vif.det_sync.cycle && beat_time[b] >= 0) begin
          hit = b;
          break;
        end
      end
      if (hit < 0) begin
        $error("report with a stamp %0d that names no recent beat", vif.det_sync.cycle);
        return;
      end
      board.report(8 * hit + vif.det_sync.lane, real'(vif.det_sync.coarse) / 256.0,
                   int'(now - beat_time[hit]), quiet);
    endfunction
  endclass

endpackage
