// ============================================================================
// test.sv : soft-bit calibration under 450 Hz phase noise
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::pn_calib(env, 1'b1);
    endtask
  endclass
endpackage
