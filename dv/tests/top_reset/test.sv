// ============================================================================
// test.sv : rst_n and soft reset alone in mid-traffic
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);

      if (!sc.imp.randomize() with {
            snr_db == 35;
            eps_milli inside {[-3000 : 3000]};
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      amr_tb_scenario_checks::resets_in_traffic(env, sc);
    endtask
  endclass
endpackage
