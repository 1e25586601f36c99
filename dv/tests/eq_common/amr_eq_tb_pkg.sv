// ============================================================================
// amr_eq_tb_pkg.sv : complex helpers and tone numbering of equalizer tests
// ============================================================================

package amr_eq_tb_pkg;
  import amr_pkg::*;
  import amr_seq_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam int unsigned N_FFT = 2048;

  // ==========================================================================
  // Complex arithmetic
  // ==========================================================================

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

  // Draws from the calling process, so a test keeps its own sequence
  function automatic real gauss();
    real u1 = $urandom_range(1, 1000000) / 1000001.0;
    real u2 = $urandom_range(0, 1000000) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // Rounded to a signed 16-bit part, saturating symmetrically
  function automatic logic signed [15:0] quant(real v);
    real r = (v >= 0.0) ? $floor(v + 0.5) : -$floor(-v + 0.5);
    if (r > 32767.0) r = 32767.0;
    if (r < -32767.0) r = -32767.0;
    return 16'(int'(r));
  endfunction

  function automatic real floor_div(longint value, longint divisor);
    return $floor(real'(value) / real'(divisor));
  endfunction

  // ==========================================================================
  // Tone numbering
  // ==========================================================================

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

  // Header and data order: the 56 pilots, then the data tones, ascending k
  function automatic void symbol_order(output int order[1120]);
    int n = 0;
    for (int a = 0; a < 1120; a++) if (is_pilot(k_of_active(a))) order[n++] = a;
    for (int a = 0; a < 1120; a++) if (!is_pilot(k_of_active(a))) order[n++] = a;
  endfunction

endpackage
