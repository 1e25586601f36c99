// ============================================================================
// test.sv : back-to-back drift at -20 ppm on a fixed draw
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int SUPERFRAMES = 44;

  // The stimulus seed and impairments are fixed, so both simulators run the
  // same draw, on which one CE window lies 1.29 samples from the true
  // arrival. Superframe 1's pair arrives 0.55 samples after sample 27,648,
  // which the detector reports where the model takes 27,649. The DC window
  // then starts one beat earlier, and near 4 subcarriers the sync leaks into
  // that mean, so tone 4 differs from the model. The DC guard erases its
  // soft bits.
  localparam longint unsigned STIMULUS_SEED = 64'd17315545913994921040;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(STIMULUS_SEED);
      if (!sc.imp.randomize() with {
            eps_milli == -4131;
            psi_percent == -37;
            irr_decidb == 229;
            n_echo == 1;
            echo_delay[0] == 46;
            echo_milli_re[0] == -257;
            echo_milli_im[0] == -211;
            dc_re == 29;
            dc_im == -32;
            snr_db == 36;
            pn_linewidth_hz == 115;
          })
        $fatal(1, "impairment constraints failed");
      amr_tb_scenario_checks::back_to_back_drift_drawn(env, sc, -20.0, 2, SUPERFRAMES,
                                                       MOD_QAM256);
      amr_tb_scenario_checks::lock_held(env, SUPERFRAMES);
    endtask
  endclass
endpackage
