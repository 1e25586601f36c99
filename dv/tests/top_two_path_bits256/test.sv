// ============================================================================
// test.sv : 256-QAM soft bits over two paths 240 apart
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_tb_pkg::*;

  // The weakest tones sit 7 dB below the mean, where 256-QAM makes hard
  // decision errors at 35 dB SNR. They must carry small magnitudes.
  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario_checks::two_path(env, 20, 2, MOD_QAM256, 1);
    endtask
  endclass
endpackage
