// ============================================================================
// test.sv : DC residual across the offset range at 1024-QAM
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_tb_pkg::*;

  // Seeds 1 to 10 take three offsets each at 40 dB SNR
  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_dc::sweep(env, 40, MOD_QAM1024, 1);
    endtask
  endclass
endpackage
