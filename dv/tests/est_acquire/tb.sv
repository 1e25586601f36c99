// ============================================================================
// tb.sv : estimates across a lock lost and acquired again
// ============================================================================

module tb;

  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_est_tb_pkg::*;

  localparam real TARGET_IMAGE_DB = 35.0;
  localparam real PPM = 20.0;
  localparam real DRIFT_EPS_TOL = 0.0025;
  localparam int WHOLE_LIST[3] = '{0, 4, -4};
  localparam longint WATCHDOG = 200_000;

  `include "amr_est_tb_harness.svh"

  // ==========================================================================
  // Cases
  // ==========================================================================

  est_env env;
  real    worst_image_db = 1000.0;
  real    worst_acquire_error = 0.0;
  real    worst_track_error = 0.0;

  function automatic est_stimulus make_case(string name, int eps_int, int eps_frac_x1000, bit lower,
                                            real ppm, bit acquire);
    est_case     c = new();
    est_stimulus s;
    if (!c.randomize() with {taps == 3;}) $fatal(1, "randomize failed");
    c.snr_db = 40;
    c.eps_int = eps_int;
    c.eps_frac_x1000 = eps_frac_x1000;
    c.lower = lower;
    c.irr_x10 = 103;
    c.psi_x10 = 150;
    c.eta = 0.15;
    c.window_enable = 1'b0;
    c.ppm = ppm;
    c.acquire = acquire;
    c.name = name;
    c.seed = $urandom();
    s = new(c, env.thr);
    s.build();
    return s;
  endfunction

  // Step bias of the fractional offset that no rate term removes
  function automatic real step_bias(est_stimulus s);
    real mean_bin = (s.c.lower ? -280.5 : 280.5) + real'(s.c.eps_int);
    return abs_real(mean_bin * s.c.rate() / 2304.0);
  endfunction

  // The case's own draw, to repeat it in a directed test
  function automatic string draw(est_stimulus s);
    return $sformatf("case seed %0d, coarse error %.3f", s.c.seed, s.c.coarse_error());
  endfunction

  // Residual image against the target, and the offset against the true one
  task automatic run_checked(est_stimulus s);
    est_observed o;
    real         image_db;
    real         error;
    real         limit;
    real         c        [4];

    env.run_pair(s, o);
    if (o.rejected()) begin
      env.sb.fail($sformatf(
                  "%s: estimate rejected by%s (model%s), %s",
                  s.c.describe(),
                  env.sb.reject_text(
                      o.result.reject
                  ),
                  s.expected.reason,
                  draw(
                      s
                  )
                  ));
      return;
    end

    for (int i = 0; i < 4; i++) c[i] = o.coef(i);
    image_db = residual_image_db(c, s.channel.alpha(), s.channel.beta());
    if (image_db < worst_image_db) worst_image_db = image_db;
    error = abs_real(o.eps_hat() - s.c.eps());
    limit = s.c.acquire ? step_bias(s) + DRIFT_EPS_TOL : DRIFT_EPS_TOL;
    if (s.c.acquire && error > worst_acquire_error) worst_acquire_error = error;
    if (!s.c.acquire && error > worst_track_error) worst_track_error = error;
    $display(
        "est_acquire: %s: residual image %.1f dB, eps_hat %.4f for %.4f (model %.4f), limit %.4f",
        s.c.describe(), image_db, o.eps_hat(), s.c.eps(), s.expected.eps_hat, limit);

    if (image_db < TARGET_IMAGE_DB) begin
      env.sb.fail($sformatf(
                  "%s: residual image %.1f dB, target %.1f dB, %s",
                  s.c.describe(),
                  image_db,
                  TARGET_IMAGE_DB,
                  draw(
                      s
                  )
                  ));
    end
    if (error > limit) begin
      env.sb.fail($sformatf(
                  "%s: eps_hat %.4f for %.4f, limit %.4f, %s",
                  s.c.describe(),
                  o.eps_hat(),
                  s.c.eps(),
                  limit,
                  draw(
                      s
                  )
                  ));
    end
  endtask

  initial begin
    int n;

    n   = 0;
    env = new(bus);
    env.start();
    env.reset(4);
    env.idle(8);

    // A lock at one clock offset, its preamble and a tracked pair, then a
    // lock acquired again at the opposite offset while the estimator still
    // holds the rate that the first lock published
    foreach (WHOLE_LIST[w]) begin
      for (int lower = 0; lower < 2; lower++) begin
        real first_ppm;
        int  frac;
        first_ppm = (n % 2 == 0) ? PPM : -PPM;
        frac = (n % 2 == 0) ? 300 : -300;
        n++;
        run_checked(make_case("first lock", WHOLE_LIST[w], frac, 1'(lower), first_ppm, 1'b1));
        run_checked(make_case("first lock", WHOLE_LIST[w], frac, 1'(lower), first_ppm, 1'b0));
        run_checked(make_case("second lock", WHOLE_LIST[w], -frac, 1'(lower), -first_ppm, 1'b1));
        run_checked(make_case("second lock", WHOLE_LIST[w], -frac, 1'(lower), -first_ppm, 1'b0));
      end
    end

    $display(
        "est_acquire: worst residual image %.1f dB, eps_hat error up to %.4f at an acquisition and %.4f while tracking, over %0d pairs",
        worst_image_db, worst_acquire_error, worst_track_error, 4 * n);
    if (env.sb.errors == 0) $display("TEST PASSED");
    else $error("est_acquire: %0d errors", env.sb.errors);
    $finish;
  end

endmodule
