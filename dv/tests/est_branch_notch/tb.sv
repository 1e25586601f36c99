// ============================================================================
// tb.sv : branch test of a correct offset over an edge notch
// ============================================================================

module tb;

  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_est_tb_pkg::*;

  localparam longint WATCHDOG = 200_000;

  // The tracked pair of est_acquire's first lock at eps -4.300 on the lower
  // half, as the coverage build drew it. Its three paths put a notch of
  // -25 dB on tones -557 and -558, inside the inner group of the branch
  // test, so both the design and the model reject the correct offset.
  localparam longint unsigned CASE_SEED = 64'd2260184484;
  localparam int COARSE_ERROR_X1000 = -147;

  `include "amr_est_tb_harness.svh"

  est_env env;

  function automatic est_stimulus make_case(bit acquire);
    est_case     c = new();
    est_stimulus s;
    c.name = "notch";
    c.seed = CASE_SEED;
    c.snr_db = 40;
    c.eps_int = -4;
    c.eps_frac_x1000 = -300;
    c.coarse_error_x1000 = COARSE_ERROR_X1000;
    c.lower = 1'b1;
    c.irr_x10 = 103;
    c.psi_x10 = 150;
    c.eta = 0.15;
    c.backoff = 0;
    c.taps = 3;
    c.window_enable = 1'b0;
    c.ppm = -20.0;
    c.acquire = acquire;
    s = new(c, env.thr);
    s.build();
    return s;
  endfunction

  // Group powers of the branch test against the mean candidate bin
  function automatic string levels(est_stimulus s);
    cplx_r r1[], r2[];
    int     mc = round_int(s.coarse);
    int     edge_bin = -K_MAX + mc;
    longint first = s.rx.win_start(s.pair, 0);
    real inner = 0.0, deep = 0.0, mean = 0.0;
    real inner_db, deep_db;
    s.rx.fft_raw(first, r1);
    s.rx.fft_raw(first + N_FFT, r2);
    for (int k = 1; k <= K_MAX; k++)
    if (-k + mc <= -12 && -k + mc >= -550) mean += c_abs2(r1[bin_of(-k+mc)]) / 539.0;
    for (int d = 2; d <= 6; d++) begin
      inner += (c_abs2(r1[bin_of(edge_bin+d)]) + c_abs2(r2[bin_of(edge_bin+d)])) / 10.0;
      deep += (c_abs2(r1[bin_of(edge_bin+d+8)]) + c_abs2(r2[bin_of(edge_bin+d+8)])) / 10.0;
    end
    inner_db = db10(inner / mean);
    deep_db  = db10(deep / mean);
    return $sformatf("inner group %.1f dB, deep group %.1f dB of the mean bin", inner_db, deep_db);
  endfunction

  initial begin
    est_stimulus s;
    est_observed o;
    string       rejected;

    env = new(bus);
    env.start();
    env.reset(4);
    env.idle(8);

    // The same channel as an acquisition and as a tracked pair
    for (int acquire = 1; acquire >= 0; acquire--) begin
      s = make_case(1'(acquire));
      env.run_pair(s, o);
      rejected = env.sb.reject_text(o.result.reject);
      $display("est_branch_notch: %s: eps_hat %.4f (model %.4f), reject%s (model%s), %s",
               s.c.describe(), o.eps_hat(), s.expected.eps_hat, rejected, s.expected.reason,
               levels(s));
    end

    if (env.sb.errors == 0) $display("TEST PASSED");
    else $error("est_branch_notch: %0d errors", env.sb.errors);
    $finish;
  end

endmodule
