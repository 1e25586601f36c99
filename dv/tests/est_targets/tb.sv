// ============================================================================
// tb.sv : residual image, beta error and offset corners
// ============================================================================

module tb;

  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_est_tb_pkg::*;

  localparam real TARGET_IMAGE_DB = 35.0;
  localparam real MSE_MARGIN_DB = 1.0;
  localparam int MSE_PAIRS = 8;
  localparam longint WATCHDOG = 200_000;

  // Rejection settings: 6 and 24.4 dB at a small psi, 10.3 dB at psi 15 deg, eta 15 %
  localparam real IRR_LIST[3] = '{6.0, 10.3, 24.4};
  localparam real PSI_LIST[3] = '{5.0, 15.0, 2.0};
  localparam real ETA_LIST[3] = '{-1.0, 0.15, -1.0};
  localparam int FRAC_LIST[2] = '{50, 450};
  localparam int WHOLE_LIST[3] = '{0, 4, -4};
  localparam real PPM_LIST[2] = '{20.0, -20.0};
  localparam real DRIFT_EPS_TOL = 0.0025;

  `include "amr_est_tb_harness.svh"

  // ==========================================================================
  // Cases
  // ==========================================================================

  est_env env;
  real    worst_image_db          [2] = '{1000.0, 1000.0};
  real    worst_drift_db = 1000.0;
  bit     window;

  function automatic est_stimulus make_case(string name, real irr_db, real psi_deg, real eta,
                                            int eps_int, int eps_frac_x1000, bit lower, int snr_db,
                                            real ppm = 0.0);
    est_case     c = new();
    est_stimulus s;
    if (!c.randomize() with {taps == 3;}) $fatal(1, "randomize failed");
    c.snr_db = snr_db;
    c.eps_int = eps_int;
    c.eps_frac_x1000 = eps_frac_x1000;
    c.lower = lower;
    c.irr_x10 = $rtoi(irr_db * 10.0 + 0.5);
    c.psi_x10 = $rtoi(psi_deg * 10.0 + (psi_deg >= 0.0 ? 0.5 : -0.5));
    c.eta = eta;
    c.window_enable = window;
    c.ppm = ppm;
    c.name = name;
    c.seed = $urandom();
    s = new(c, env.thr);
    s.build();
    return s;
  endfunction

  // Image left by the hardware's coefficients against the true alpha and beta
  function automatic real hw_image_db(est_stimulus s, est_observed o);
    real c[4];
    for (int i = 0; i < 4; i++) c[i] = o.coef(i);
    return residual_image_db(c, s.channel.alpha(), s.channel.beta());
  endfunction

  initial begin
    est_stimulus s;
    est_observed o;
    real         image_db;
    real         model_db;
    real         mse_hw;
    real         mse_model;
    real         mse_ratio_db;
    int          n;

    mse_hw = 0.0;
    mse_model = 0.0;
    n = 0;
    env = new(bus);
    env.start();
    env.reset(4);
    env.idle(8);

    // Residual image over rejection, fractional and whole offsets, 40 dB SNR,
    // without the window and with it
    for (int pass = 0; pass < 2; pass++) begin
      window = 1'(pass);
      foreach (IRR_LIST[i]) begin
        foreach (FRAC_LIST[f]) begin
          foreach (WHOLE_LIST[w]) begin
            int frac;
            frac = (n % 2 == 0) ? FRAC_LIST[f] : -FRAC_LIST[f];
            s = make_case("target", IRR_LIST[i], PSI_LIST[i], ETA_LIST[i], WHOLE_LIST[w], frac,
                          1'(n % 2), 40);
            n++;
            env.run_pair(s, o);
            if (o.rejected()) begin
              env.sb.fail($sformatf("%s: estimate rejected", s.c.describe()));
              continue;
            end
            image_db = hw_image_db(s, o);
            model_db =
                amr_model_rx::residual_image_db(s.expected, s.channel.alpha(), s.channel.beta());
            if (image_db < worst_image_db[pass]) worst_image_db[pass] = image_db;
            $display("est_targets: %s: residual image %.1f dB (model %.1f dB), ready %0d cycles",
                     s.c.describe(), image_db, model_db, o.ready_cycles);
            if (image_db < TARGET_IMAGE_DB) begin
              env.sb.fail($sformatf(
                          "%s: residual image %.1f dB, target %.1f dB",
                          s.c.describe(),
                          image_db,
                          TARGET_IMAGE_DB
                          ));
            end
          end
        end
      end
    end
    window = 1'b0;

    // The same targets with a sample-clock offset of +-20 ppm, the rate
    // given to the estimator as the loop holds it
    foreach (PPM_LIST[p]) begin
      foreach (IRR_LIST[i]) begin
        foreach (WHOLE_LIST[w]) begin
          int frac;
          frac = (n % 2 == 0) ? FRAC_LIST[w%2] : -FRAC_LIST[w%2];
          s = make_case(
              "drift",
              IRR_LIST[i],
              PSI_LIST[i],
              ETA_LIST[i],
              WHOLE_LIST[w],
              frac,
              1'(n % 2),
              40,
              PPM_LIST[p]
          );
          n++;
          env.run_pair(s, o);
          if (o.rejected()) begin
            env.sb.fail($sformatf("%s: estimate rejected", s.c.describe()));
            continue;
          end
          image_db = hw_image_db(s, o);
          if (image_db < worst_drift_db) worst_drift_db = image_db;
          $display("est_targets: %s: residual image %.1f dB, eps_hat %.4f for %.4f",
                   s.c.describe(), image_db, o.eps_hat(), s.c.eps());
          if (image_db < TARGET_IMAGE_DB) begin
            env.sb.fail($sformatf(
                        "%s: residual image %.1f dB, target %.1f dB",
                        s.c.describe(),
                        image_db,
                        TARGET_IMAGE_DB
                        ));
          end

          // Without the rate term the offset would be about 0.0056 off.
          if (abs_real(o.eps_hat() - s.c.eps()) > DRIFT_EPS_TOL) begin
            env.sb.fail($sformatf(
                        "%s: eps_hat %.4f for %.4f", s.c.describe(), o.eps_hat(), s.c.eps()));
          end
        end
      end
    end

    // Mean square error of beta-hat over repeated pairs at one setting
    for (int p = 0; p < MSE_PAIRS; p++) begin
      s = make_case("beta mse", 10.3, 15.0, 0.15, 2, 300, 1'b0, 40);
      env.run_pair(s, o);
      mse_hw += c_abs2(c_sub(o.beta(), s.channel.beta())) / MSE_PAIRS;
      mse_model += c_abs2(c_sub(s.expected.beta, s.channel.beta())) / MSE_PAIRS;
    end
    mse_ratio_db = db10(mse_hw / mse_model);
    $display("est_targets: beta-hat MSE over %0d pairs %.2e (model %.2e), %.2f dB from the model",
             MSE_PAIRS, mse_hw, mse_model, mse_ratio_db);
    if (mse_ratio_db > MSE_MARGIN_DB || mse_ratio_db < -MSE_MARGIN_DB) begin
      env.sb.fail($sformatf("beta-hat MSE %.2f dB from the model's", mse_ratio_db));
    end

    // 0.49 subcarrier beside a whole step, coarse offset off by up to 0.25
    foreach (WHOLE_LIST[w]) begin
      s = make_case("offset 0.49", 10.3, 15.0, 0.15, WHOLE_LIST[w], (w == 1) ? -490 : 490,
                    1'(w % 2), 40);
      env.run_pair(s, o);
      $display("est_targets: %s: eps_hat %.4f, true %.4f, coarse %.4f, residual image %.1f dB",
               s.c.describe(), o.eps_hat(), s.c.eps(), s.coarse, hw_image_db(s, o));
      if (o.rejected() || abs_real(o.eps_hat() - s.c.eps()) > 0.01) begin
        env.sb.fail($sformatf(
                    "%s: eps_hat %.4f for %.4f, reject%s",
                    s.c.describe(),
                    o.eps_hat(),
                    s.c.eps(),
                    env.sb.reject_text(
                        o.result.reject
                    )
                    ));
      end
    end

    // Saturated training symbol at 6 dB rejection
    s = make_case("saturated", 6.0, 5.0, -1.0, 1, 200, 1'b0, 40);
    s.c.saturate = 1'b1;
    s.build();
    env.run_pair(s, o);
    $display("est_targets: %s: reject%s", s.c.describe(), env.sb.reject_text(o.result.reject));
    if (!o.result.reject.flagged) env.sb.fail("saturated training symbol not rejected as flagged");

    $display(
        "est_targets: worst residual image %.1f dB without the window, %.1f dB with it, %.1f dB at +-20 ppm, over %0d pairs, latest ready %0d cycles",
        worst_image_db[0], worst_image_db[1], worst_drift_db, n, env.sb.worst_ready);
    if (env.sb.errors == 0) $display("TEST PASSED");
    else $error("est_targets: %0d errors", env.sb.errors);
    $finish;
  end

endmodule
