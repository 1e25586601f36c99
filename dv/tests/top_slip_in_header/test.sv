// ============================================================================
// test.sv : one-sample slip between the CE and header windows
// ============================================================================

package amr_test_pkg;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::slip_in_header(env, 1'b1);
    endtask
  endclass
endpackage
