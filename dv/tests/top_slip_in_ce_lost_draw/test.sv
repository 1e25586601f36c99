// ============================================================================
// test.sv : CE-window slip of seed 35 on a fixed draw
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;

  // The stimulus seed and impairments are fixed, so both simulators run the
  // same draw. The slip falls 1,088 samples into the CE window of
  // superframe 1, and superframe 2 must be delivered complete.
  localparam longint unsigned STIMULUS_SEED = 64'd9409909448508975223;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(STIMULUS_SEED);
      if (!sc.imp.randomize() with {
            eps_milli == -322;
            psi_percent == -36;
            irr_decidb == 239;
            n_echo == 1;
            echo_delay[0] == 46;
            echo_milli_re[0] == 251;
            echo_milli_im[0] == -81;
            dc_re == -2;
            dc_im == -13;
            snr_db == 40;
            pn_linewidth_hz == 170;
          })
        $fatal(1, "impairment constraints failed");
      amr_tb_scenario_checks::slip_in_ce_sweep(env, sc, 35);
    endtask
  endclass
endpackage
