// ============================================================================
// test.sv : hard decisions of 64-QAM over two paths 240 apart
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_tb_pkg::*;

  // At 35 dB SNR every tone keeps at least 28 dB, so every hard decision of
  // 64-QAM must match the bit sent, as in the smoke test
  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::two_path(env, 20, 2, MOD_QAM64, 1);
    endtask
  endclass
endpackage
