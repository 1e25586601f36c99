// ============================================================================
// test.sv : re-timing that brings two FFT windows close together
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      int closest;
      int closest_seq;

      // Superframe 1 stops after ten data symbols. The next sync starts
      // about 53 cycles before the old grid's second slot start after the
      // cut, so the T1 window of the new pair follows the last old data
      // window by less than the 280 cycles that the FFT output needs.
      amr_tb_scenario_checks::retime_after_cut(env, 40, MOD_QAM64, 10, 1832, 1928);

      // The scenario must leave a window unsafe in the FFT output buffer,
      // or it has tested nothing
      closest = amr_tb_scenario_checks::closest_windows(closest_seq);
      $display("closest FFT windows: %0d cycles from a window of sf_seq %0d to the second after it",
               closest, closest_seq);
      if (closest < 0 || closest >= 538)
        env.sb.fail($sformatf(
                    "no window was followed by two more within 538 cycles (closest %0d)", closest));
    endtask
  endclass
endpackage
