// ============================================================================
// test.sv : stale midamble slip on a fixed draw
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;

  // The stimulus seed and impairments are fixed, so both simulators run the
  // same draw of top_slip_stale_pair. Superframe 2's CE symbol gives
  // r / sigma_n^2 = 1.9978 in the model, next to the smoothing bound. The
  // soft bits of every superframe are also judged against the bits sent.
  localparam longint unsigned STIMULUS_SEED = 64'd17315545913994921040;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(STIMULUS_SEED);
      if (!sc.imp.randomize() with {
            eps_milli == -4292;
            psi_percent == -75;
            irr_decidb == 200;
            n_echo == 1;
            echo_delay[0] == 46;
            echo_milli_re[0] == -257;
            echo_milli_im[0] == -226;
            dc_re == -34;
            dc_im == -8;
            snr_db == 38;
            pn_linewidth_hz == 378;
          })
        $fatal(1, "impairment constraints failed");
      amr_tb_scenario_checks::stale_slip(env, 1, 0, 1, 6, 0.0, sc);
      void'(amr_tb_scenario_checks::llr_calibration(env, .confident_check(1)));
    endtask
  endclass
endpackage
