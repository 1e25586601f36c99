// ============================================================================
// amr_fft_tb_pkg.sv : FFT reference model and window generator
// ============================================================================

package amr_fft_tb_pkg;

  import amr_pkg::*;

  localparam int N = FFT_N;
  localparam int WIN = WIN_CYCLES;
  localparam real PI = 3.14159265358979323846;
  localparam real FULL_SCALE = 32768.0;

  // Core output scale and the stated per-component tolerance in its LSBs
  localparam real CORE_SCALE = 8.0;
  localparam real CORE_TOL = 96.0;

  typedef real vec_t[N];

  // ==========================================================================
  // Double-precision transform
  // ==========================================================================

  class fft_model;

    // X(k) = sum x(n) exp(sign j 2 pi k n / N), iterative radix-2
    static function void transform(input vec_t in_re, input vec_t in_im, input int sign,
                                   output vec_t out_re, output vec_t out_im);
      int j;
      int bits;
      bits = $clog2(N);
      for (int i = 0; i < N; i++) begin
        j = 0;
        for (int b = 0; b < bits; b++) begin
          j |= ((i >> b) & 1) << (bits - 1 - b);
        end
        out_re[j] = in_re[i];
        out_im[j] = in_im[i];
      end
      for (int size = 2; size <= N; size *= 2) begin
        for (int start = 0; start < N; start += size) begin
          for (int m = 0; m < size / 2; m++) begin
            real angle;
            real wr;
            real wi;
            real tr;
            real ti;
            int  a;
            int  c;
            angle = sign * 2.0 * PI * m / size;
            wr = $cos(angle);
            wi = $sin(angle);
            a = start + m;
            c = a + size / 2;
            tr = out_re[c] * wr - out_im[c] * wi;
            ti = out_re[c] * wi + out_im[c] * wr;
            out_re[c] = out_re[a] - tr;
            out_im[c] = out_im[a] - ti;
            out_re[a] = out_re[a] + tr;
            out_im[a] = out_im[a] + ti;
          end
        end
      end
    endfunction

    // One bin by the direct sum, to cross-check the fast transform
    static function void direct_bin(input vec_t in_re, input vec_t in_im, input int k,
                                    output real bin_re, output real bin_im);
      bin_re = 0.0;
      bin_im = 0.0;
      for (int n = 0; n < N; n++) begin
        real angle;
        int  phase;
        phase = (k * n) % N;
        angle = -2.0 * PI * real'(phase) / real'(N);
        bin_re += in_re[n] * $cos(angle) - in_im[n] * $sin(angle);
        bin_im += in_re[n] * $sin(angle) + in_im[n] * $cos(angle);
      end
    endfunction

  endclass

  // ==========================================================================
  // Tone sets
  // ==========================================================================

  function automatic int signed_k(input int k);
    return (k >= N / 2) ? k - N : k;
  endfunction

  function automatic bit is_active(input int k);
    int s;
    s = signed_k(k);
    return s != 0 && s >= -int'(ACTIVE_MAX) && s <= int'(ACTIVE_MAX);
  endfunction

  function automatic bit is_pilot(input int k);
    int s;
    s = signed_k(k);
    if (!is_active(k)) return 1'b0;
    if (s < 0) s = -s;
    return (s % 20) == 10;
  endfunction

  // ==========================================================================
  // Windows
  // ==========================================================================

  typedef enum int {
    WIN_RANDOM,
    WIN_OFDM_FULL,
    WIN_OFDM_M12,
    WIN_TONE_FULL,
    WIN_CONST_FULL,
    WIN_TRAIN
  } win_kind_e;

  class window;

    win_kind_e kind;
    int        id;
    int        sample_re       [N];
    int        sample_im       [N];
    vec_t      bin_re;
    vec_t      bin_im;
    bit        expect_overflow;
    bit        check_values;

    function new(input win_kind_e kind, input int id);
      this.kind = kind;
      this.id   = id;
      build();
    endfunction

    local function int clip(input real value);
      int rounded;
      rounded = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
      if (rounded > 32767) begin
        return 32767;
      end
      if (rounded < -32768) begin
        return -32768;
      end
      return rounded;
    endfunction

    // Random points of a 16-QAM grid on the active tones, or BPSK on the
    // upper half for a training-like symbol
    local function void ofdm(input real target, input bit by_peak, input bit upper_only);
      vec_t fre;
      vec_t fim;
      vec_t tre;
      vec_t tim;
      real  peak;
      real  power;
      real  gain;
      for (int k = 0; k < N; k++) begin
        fre[k] = 0.0;
        fim[k] = 0.0;
        if (is_active(k) && (!upper_only || signed_k(k) > 0)) begin
          if (upper_only) begin
            fre[k] = ($urandom_range(1) != 0) ? 1.0 : -1.0;
          end else begin
            fre[k] = real'(2 * int'($urandom_range(3)) - 3) / $sqrt(10.0);
            fim[k] = real'(2 * int'($urandom_range(3)) - 3) / $sqrt(10.0);
          end
        end
      end
      fft_model::transform(fre, fim, 1, tre, tim);
      peak  = 0.0;
      power = 0.0;
      for (int n = 0; n < N; n++) begin
        if (tre[n] > peak) peak = tre[n];
        if (-tre[n] > peak) peak = -tre[n];
        if (tim[n] > peak) peak = tim[n];
        if (-tim[n] > peak) peak = -tim[n];
        power += tre[n] * tre[n] + tim[n] * tim[n];
      end
      gain = by_peak ? target / peak : target / $sqrt(power / N);
      for (int n = 0; n < N; n++) begin
        sample_re[n] = clip(tre[n] * gain);
        sample_im[n] = clip(tim[n] * gain);
      end
    endfunction

    function void build();
      int  amplitude;
      int  k0;
      real phase;
      expect_overflow = 1'b0;
      check_values    = 1'b1;
      case (kind)
        WIN_RANDOM: begin
          amplitude = $urandom_range(8192, 256);
          for (int n = 0; n < N; n++) begin
            sample_re[n] = int'($urandom_range(2 * amplitude)) - amplitude;
            sample_im[n] = int'($urandom_range(2 * amplitude)) - amplitude;
          end
        end
        WIN_OFDM_FULL: ofdm(32767.0 * (0.9 + 0.1 * $urandom_range(1000) / 1000.0), 1'b1, 1'b0);
        WIN_OFDM_M12: ofdm(FULL_SCALE * $pow(10.0, -12.0 / 20.0), 1'b0, 1'b0);
        WIN_TRAIN: ofdm(32767.0 * 0.95, 1'b1, 1'b1);
        WIN_TONE_FULL: begin
          k0 = $urandom_range(N - 1);
          phase = 2.0 * PI * $urandom_range(1000) / 1000.0;
          for (int n = 0; n < N; n++) begin
            sample_re[n] = clip(32767.0 * $cos(2.0 * PI * k0 * n / N + phase));
            sample_im[n] = clip(32767.0 * $sin(2.0 * PI * k0 * n / N + phase));
          end
          expect_overflow = 1'b1;
          check_values    = 1'b0;
        end
        default: begin
          amplitude = ($urandom_range(1) != 0) ? 32767 : -32768;
          for (int n = 0; n < N; n++) begin
            sample_re[n] = amplitude;
            sample_im[n] = amplitude;
          end
          expect_overflow = 1'b1;
          check_values    = 1'b0;
        end
      endcase
      reference();
    endfunction

    function void reference();
      vec_t xre;
      vec_t xim;
      for (int n = 0; n < N; n++) begin
        xre[n] = real'(sample_re[n]);
        xim[n] = real'(sample_im[n]);
      end
      fft_model::transform(xre, xim, -1, bin_re, bin_im);
    endfunction

  endclass

endpackage
