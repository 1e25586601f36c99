// ============================================================================
// test.sv : a 10 dB fade in the middle of a superframe, gain loop closed
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_gain_scenarios::level_change_locked(env, -10.0, 2, 0);
    endtask
  endclass
endpackage
