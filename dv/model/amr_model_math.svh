// ============================================================================
// amr_model_math.svh : complex arithmetic, random source and FFT
// ============================================================================

// ============================================================================
// Complex numbers
// ============================================================================

typedef struct {
  real re;
  real im;
} cplx_r;

localparam real PI = 3.14159265358979323846;

function automatic cplx_r c_make(real re, real im);
  c_make.re = re;
  c_make.im = im;
endfunction

function automatic cplx_r c_add(cplx_r a, cplx_r b);
  c_add.re = a.re + b.re;
  c_add.im = a.im + b.im;
endfunction

function automatic cplx_r c_sub(cplx_r a, cplx_r b);
  c_sub.re = a.re - b.re;
  c_sub.im = a.im - b.im;
endfunction

function automatic cplx_r c_mul(cplx_r a, cplx_r b);
  c_mul.re = a.re * b.re - a.im * b.im;
  c_mul.im = a.re * b.im + a.im * b.re;
endfunction

function automatic cplx_r c_conj(cplx_r a);
  c_conj.re = a.re;
  c_conj.im = -a.im;
endfunction

function automatic cplx_r c_scale(cplx_r a, real s);
  c_scale.re = a.re * s;
  c_scale.im = a.im * s;
endfunction

function automatic real c_abs2(cplx_r a);
  return a.re * a.re + a.im * a.im;
endfunction

function automatic real c_arg(cplx_r a);
  return $atan2(a.im, a.re);
endfunction

function automatic cplx_r c_expj(real phase);
  c_expj.re = $cos(phase);
  c_expj.im = $sin(phase);
endfunction

function automatic cplx_r c_div(cplx_r a, cplx_r b);
  real d = c_abs2(b);
  c_div = c_scale(c_mul(a, c_conj(b)), 1.0 / d);
endfunction

function automatic real db10(real x);
  return 10.0 * $log10(x);
endfunction

function automatic real r_abs(real x);
  return (x < 0.0) ? -x : x;
endfunction

// Chance that a soft bit of this LLR has the wrong sign
function automatic real wrong_sign_odds(real llr);
  return 1.0 / (1.0 + $exp(r_abs(llr)));
endfunction

function automatic int round_int(real x);
  return (x >= 0.0) ? int'($floor(x + 0.5)) : -int'($floor(-x + 0.5));
endfunction

// Tone k lives in bin k mod N
function automatic int bin_of(int k, int n = 2048);
  return ((k % n) + n) % n;
endfunction

// ============================================================================
// Random source
// ============================================================================

// Own xorshift generator, so that a stimulus depends only on its seed and not
// on the order in which the simulator schedules processes.
class amr_rng;
  longint unsigned state;
  bit              have_spare;
  real             spare;

  function new(longint unsigned seed = 1);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h2545_F491_4F6C_DD1D;
    have_spare = 0;
    repeat (4) void'(next());
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // Uniform in (0, 1)
  function real uniform();
    longint unsigned v = next() >> 11;
    return (real'(v) + 0.5) / 9007199254740992.0;
  endfunction

  function int unsigned range(int unsigned lo, int unsigned hi);
    return lo + int'(next() % (hi - lo + 1));
  endfunction

  function bit bit_();
    return next() >> 63;
  endfunction

  // Box-Muller, unit variance
  function real gauss();
    real u1, u2, r;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    u1 = uniform();
    u2 = uniform();
    r = $sqrt(-2.0 * $ln(u1));
    spare = r * $sin(2.0 * PI * u2);
    have_spare = 1;
    return r * $cos(2.0 * PI * u2);
  endfunction

  // Circular complex Gaussian with the given total variance
  function cplx_r cgauss(real variance);
    real s = $sqrt(variance / 2.0);
    cgauss.re = s * gauss();
    cgauss.im = s * gauss();
  endfunction
endclass

// ============================================================================
// FFT
// ============================================================================

// In-place radix-2 decimation in time. Forward is X(k) = sum x(n)
// exp(-j 2 pi k n / N), inverse the same with +j and no 1/N scaling.
class amr_fft;
  static real tw_re[];
  static real tw_im[];
  static int tw_n = 0;

  static function void twiddles(int n);
    if (tw_n == n) return;
    tw_re = new[n / 2];
    tw_im = new[n / 2];
    for (int i = 0; i < n / 2; i++) begin
      tw_re[i] = $cos(2.0 * PI * i / n);
      tw_im[i] = -$sin(2.0 * PI * i / n);
    end
    tw_n = n;
  endfunction

  static function void transform(ref cplx_r x[], input bit inverse = 0);
    int n = x.size();
    int j = 0;
    twiddles(n);

    // Bit reversal
    for (int i = 1; i < n; i++) begin
      int b = n >> 1;
      while (j & b) begin
        j ^= b;
        b >>= 1;
      end
      j |= b;
      if (i < j) begin
        cplx_r t = x[i];
        x[i] = x[j];
        x[j] = t;
      end
    end

    // Butterflies
    for (int len = 2; len <= n; len <<= 1) begin
      int step = n / len;
      for (int i = 0; i < n; i += len) begin
        for (int k = 0; k < len / 2; k++) begin
          cplx_r w, t, u;
          w.re = tw_re[k*step];
          w.im = inverse ? -tw_im[k*step] : tw_im[k*step];
          u = x[i+k];
          t = c_mul(x[i+k+len/2], w);
          x[i+k] = c_add(u, t);
          x[i+k+len/2] = c_sub(u, t);
        end
      end
    end
  endfunction
endclass
