// ============================================================================
// test.sv : DC residual across the offset range at BPSK
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_tb_pkg::*;

  // The sweep of top_dc_sweep at 10 dB SNR, where the soft bits alone are
  // judged
  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_dc::sweep(env, 10, MOD_BPSK, 0);
    endtask
  endclass
endpackage
