// ============================================================================
// test.sv : recovery faults with a sample saturated by DC removal
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;


  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc;

      // The stimulus seed is fixed here, because with it the DC removal
      // pushes one converter sample of superframe 7 data symbol 4 past full
      // scale (code 2032 less a DC estimate of -39.6 codes)
      env.seed = 64'd17315545913994921040;
      sc = new(env.seed);
      sc.n_data = 8;
      if (!sc.imp.randomize() with {
            irr_decidb == 60;
            snr_db == 35;
            n_echo == 0;
            eps_milli == -1355;
            psi_percent == -81;
            dc_re == -39;
            dc_im == 24;
            pn_linewidth_hz == 145;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      amr_tb_scenario_checks::recovery_faults(env, sc);
    endtask
  endclass
endpackage
