// ============================================================================
// tb.sv : each estimate check rejects as the model does
// ============================================================================

module tb;

  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_est_tb_pkg::*;

  localparam longint WATCHDOG = 200_000;
  localparam int COMB_PATHS = 16;
  localparam int COMB_SPACING = 10;
  localparam int RANGE_PAIRS = 24;
  localparam int EDGE_PAIRS = 48;
  localparam int BRANCH_OFFSETS[4] = '{-4450, 4450, -3450, 3450};

  `include "amr_est_tb_harness.svh"

  // Test environment
  est_env env;

  function automatic est_stimulus make_case(string name, int irr_x10, int psi_x10, int snr_db,
                                            int coarse_error_x1000);
    est_case     c = new();
    est_stimulus s;
    if (!c.randomize()) $fatal(1, "randomize failed");
    c.irr_x10 = irr_x10;
    c.psi_x10 = psi_x10;
    c.snr_db = snr_db;
    c.coarse_error_x1000 = coarse_error_x1000;
    c.name = name;
    c.seed = $urandom();
    s = new(c, env.thr);
    s.build();
    return s;
  endfunction

  // Run a case with one threshold changed and expect exactly the named check
  task automatic expect_reject(est_stimulus s, string reason);
    est_observed o;
    env.run_pair(s, o);
    $display("est_checks: %s: reject%s", s.c.describe(), env.sb.reject_text(o.result.reject));
    if (env.sb.reject_text(o.result.reject) != reason) begin
      env.sb.fail(
          $sformatf(
          "%s: reject%s, expected%s", s.c.describe(), env.sb.reject_text(o.result.reject), reason));
    end
  endtask

  // Run a correct coarse offset, drawn within +-spread of the true one, and
  // expect the branch test to pass it
  task automatic expect_branch_kept(string name, int eps_x1000, int spread, bit lower, bit window,
                                    inout int passed);
    est_stimulus s;
    est_observed o;
    s = make_case(name, 60, 50, 10, 0);
    s.c.eps_int = eps_x1000 / 1000;
    s.c.eps_frac_x1000 = eps_x1000 % 1000;
    s.c.coarse_error_x1000 = $urandom_range(2 * spread) - spread;
    s.c.lower = lower;
    s.c.taps = 1;
    s.c.window_enable = window;
    s.build();
    env.run_pair(s, o, 0, 0, 0);
    if (o.result.reject.branch) begin
      env.sb.fail($sformatf(
                  "%s: correct coarse %.4f fails the branch test", s.c.describe(), s.coarse));
    end else begin
      passed++;
    end
  endtask

  initial begin
    est_stimulus s;
    est_observed o;

    env = new(bus);
    env.start();
    env.reset(4);
    env.idle(8);

    // |Im beta| above its bound: psi near 12 deg gives |Im beta| near 0.21
    env.thr = new();
    env.thr.im_beta_max = 0.15;
    expect_reject(make_case("im_beta", 103, 150, 35, 100), " im_beta");

    // |beta|^2 above its bound at 6 dB rejection
    env.thr = new();
    env.thr.image_max = 0.15;
    expect_reject(make_case("image", 60, 50, 35, -100), " image");

    // Spread above a bound far below the noise at 25 dB SNR
    env.thr = new();
    env.thr.spread_max = 2.0 / 65536.0;
    expect_reject(make_case("spread", 150, 20, 25, 0), " spread");

    // Coarse offset 0.45 away from the estimate
    env.thr = new();
    expect_reject(make_case("offset", 150, 20, 35, 450), " offset");
    expect_reject(make_case("offset", 150, 20, 35, -450), " offset");

    // Sixteen equal paths 10 samples apart leave three narrow lobes in the
    // band and deep notches between them. About 41 candidate tones reach the
    // mean T1 power and about 76 reach half of it, on either side of the 64
    // tones that the check needs.
    env.thr = new();
    env.thr.weak_shift = 0;
    s = make_case("weak_tones, comb of 16 paths, weak_shift 0", 150, 20, 35, 100);
    for (int p = 0; p < COMB_PATHS; p++) s.c.fixed_delays.push_back(COMB_SPACING * p);
    s.c.taps = COMB_PATHS;
    s.c.window_enable = 1'b0;
    s.build();
    expect_reject(s, " weak_tones");
    env.thr = new();
    env.thr.weak_shift = 1;
    s = make_case("weak_tones, comb of 16 paths, weak_shift 1", 150, 20, 35, 100);
    for (int p = 0; p < COMB_PATHS; p++) s.c.fixed_delays.push_back(COMB_SPACING * p);
    s.c.taps = COMB_PATHS;
    s.c.window_enable = 1'b0;
    s.build();
    expect_reject(s, "");

    // Coarse offset a whole branch off. The detector's format holds only
    // the error toward the far side of zero, so that one is taken on both
    // halves at each offset, at 10 and 35 dB SNR and 6 dB image rejection.
    // The other checks cannot see it, so only the branch bit is compared.
    env.thr = new();
    foreach (BRANCH_OFFSETS[i]) begin
      for (int draw = 0; draw < 4; draw++) begin
        s = make_case("branch", 60, 50, draw[1] ? 35 : 10, BRANCH_OFFSETS[i] > 0 ? -8000 : 8000);
        s.c.eps_int = BRANCH_OFFSETS[i] / 1000;
        s.c.eps_frac_x1000 = BRANCH_OFFSETS[i] % 1000;
        s.c.lower = draw[0];
        s.c.taps = 1;
        s.c.window_enable = i[0];
        s.build();
        env.run_pair(s, o, 0, 0, 0);
        $display("est_checks: %s: reject%s", s.c.describe(), env.sb.reject_text(o.result.reject));
        if (!o.result.reject.branch) begin
          env.sb.fail($sformatf("%s: coarse %.4f passes the branch test", s.c.describe(), s.coarse
                      ));
        end
      end
    end

    // Correct coarse offsets across the range at 10 dB SNR and 6 dB image
    // rejection must never fail the branch test.
    begin
      int passed = 0;
      for (int n = 0; n < RANGE_PAIRS; n++) begin
        expect_branch_kept("branch range", -4490 + (8980 * n) / (RANGE_PAIRS - 1), 250, n[0], n[1],
                           passed);
      end
      // The test runs only beyond 3.5 subcarriers, so most pairs go there
      for (int n = 0; n < EDGE_PAIRS; n++) begin
        int eps_x1000 = $urandom_range(4490, 3600);
        if (n[0]) eps_x1000 = -eps_x1000;
        expect_branch_kept("branch edge", eps_x1000, 50, n[1], n[2], passed);
      end
      $display("est_checks: branch test passed %0d of %0d correct estimates", passed,
               RANGE_PAIRS + EDGE_PAIRS);
    end

    // Default bounds accept again
    env.thr = new();
    s = make_case("accepted", 120, 40, 35, 200);
    env.run_pair(s, o);
    if (o.rejected())
      env.sb.fail($sformatf("%s: rejected%s", s.c.describe(), env.sb.reject_text(o.result.reject)));

    if (env.sb.errors == 0) $display("TEST PASSED");
    else $error("est_checks: %0d errors", env.sb.errors);
    $finish;
  end

endmodule
