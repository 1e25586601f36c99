// ============================================================================
// test.sv : three-sample sync step on a fixed draw
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  // The stimulus seed and impairments are fixed, so both simulators run the
  // same draw. The model's r / 2 sigma_n^2 of superframe 5 lies 1.9e-4 above
  // the smoothing bound, and the design's noise ratio 0.33 % above the
  // model's, so the design smooths the CE symbol of superframe 6 where the
  // model does not. Data symbol 2 of that superframe then shows the choice
  // in its soft bits.
  localparam longint unsigned STIMULUS_SEED = 64'd17315545913994921040;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(STIMULUS_SEED);
      if (!sc.imp.randomize() with {
            eps_milli == -3672;
            psi_percent == -76;
            irr_decidb == 204;
            n_echo == 0;
            dc_re == -20;
            dc_im == -20;
            snr_db == 36;
            pn_linewidth_hz == 293;
          })
        $fatal(1, "impairment constraints failed");
      amr_tb_scenario_checks::sync_step(env, -3, 12, 0, sc);
    endtask
  endclass
endpackage
