// ============================================================================
// test.sv : full superframe at -20 ppm on a fixed draw
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  // The stimulus seed and impairments are fixed, so both simulators run the
  // same draw. The I rail reaches the converter's full scale on three
  // samples. Two fall in a prefix, and the third lies 221 samples into the
  // window of data symbol 655, which design and model flag and erase. The
  // estimate that the design rejects on the spread check is that of the
  // pair predicted on the idle tail, where nothing was sent, as in the runs
  // of top_drift and top_drift_m20.
  localparam longint unsigned STIMULUS_SEED = 64'd17315545913994921040;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(STIMULUS_SEED);
      if (!sc.imp.randomize() with {
            eps_milli == -3283;
            psi_percent == 50;
            irr_decidb == 103;
            n_echo == 2;
            echo_delay[0] == 17;
            echo_milli_re[0] == -261;
            echo_milli_im[0] == -278;
            echo_delay[1] == 30;
            echo_milli_re[1] == -132;
            echo_milli_im[1] == -131;
            dc_re == 17;
            dc_im == -35;
            snr_db == 32;
            pn_linewidth_hz == 175;
          })
        $fatal(1, "impairment constraints failed");
      amr_tb_scenario_checks::full_superframe_drift_drawn(env, sc, -20.0);
    endtask
  endclass
endpackage
