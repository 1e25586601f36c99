// ============================================================================
// test.sv : slip before a midamble, drawn across the coarse slip bound
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;

  // The stimulus seed and impairments are fixed, so both simulators run the
  // same draw. The window across the slip shows a coarse slope inside the
  // bound and a fine residual beyond one sample.
  localparam longint unsigned STIMULUS_SEED = 64'd17315545913994921040;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(STIMULUS_SEED);
      if (!sc.imp.randomize() with {
            eps_milli == -1286;
            psi_percent == -69;
            irr_decidb == 228;
            n_echo == 0;
            dc_re == -28;
            dc_im == -20;
            snr_db == 40;
            pn_linewidth_hz == 393;
          })
        $fatal(1, "impairment constraints failed");
      amr_tb_scenario_checks::slip_before_midamble_drawn(env, sc, SLIP_LAST_DATA);
    endtask
  endclass
endpackage
