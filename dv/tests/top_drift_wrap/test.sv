// ============================================================================
// test.sv : lane-wrapping window moves after CE and midamble pairs
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;


  // At +20 ppm a -1 move wraps the lane every eighth move, about every 174
  // slots. Against the 72-slot superframe of N_data 65 the wrap moves on by
  // about 30 slots each time, so some wraps land on the slot after a pair.
  localparam int SUPERFRAMES = 30;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_timing_check tc;

      amr_tb_scenario_checks::back_to_back_drift(env, 20.0, 65, SUPERFRAMES, MOD_QAM64);

      // A wrap keeps the earlier window whole, so nothing is flagged or lost
      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_CH_REFRESH_SKIPPED, "CH_REFRESH_SKIPPED",
                                           0, 0);
      tc = amr_tb_scenario_checks::timing(env);
      if (tc.wraps_after_pair == 0)
        env.sb.fail("no lane-wrapping move fell on the slot after a pair");
    endtask
  endclass
endpackage
