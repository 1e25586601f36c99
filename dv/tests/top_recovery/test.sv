// ============================================================================
// test.sv : recovery after injected faults at 6 dB image rejection
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;


  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);

      sc.n_data = 8;
      if (!sc.imp.randomize() with {
            irr_decidb == 60;
            snr_db == 35;
            n_echo <= 1;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      amr_tb_scenario_checks::recovery_faults(env, sc);
    endtask
  endclass
endpackage
