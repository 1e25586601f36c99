// ============================================================================
// test.sv : one-sample slip swept across the CE window
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    // Seeds 1 to 66 run 256-QAM at 40 dB, 101 to 166 1024-QAM at 40 dB and
    // 201 to 266 256-QAM at 30 dB. Inside each hundred, seed pair k puts the
    // slip at sample min(64 k, 2,040) of the CE window, late (+1) on the odd
    // seed and early (-1) on the even one.
    static task run(amr_tb_env env);
      int                  seed = $get_initial_random_seed();
      int                  sweep = ((seed - 1) / 100) % 3;
      int                  step = ((seed - 1) % 100 / 2) % 33;
      int                  place = (step < 32) ? 64 * step : N_FFT - 8;
      int                  dir = (seed % 2) ? 1 : -1;
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe slipped;

      slipped = amr_tb_scenario_checks::slip_in_ce_stream(sc, (sweep == 2) ? 30 : 40,
                                                          (sweep == 1) ? MOD_QAM1024 : MOD_QAM256);
      $display("test: sweep %0d, slip of %0d at sample %0d of the CE window", sweep, dir, place);
      amr_tb_scenario_checks::slip_in_ce_at(env, sc, slipped, N_CP - 16 + place, dir);
    endtask
  endclass
endpackage
