// ============================================================================
// test.sv : a 10 dB rise that saturates the converters, loop closed
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_gain_scenarios::level_change_locked(env, 10.0, 0, 1);

      // The rise must reach the converter's full scale before the step
      if (env.radio.step_cycle.size() == 0 ||
          !env.sc.stream.sat_in(env.sc.channel.level_from,
                                env.driver.sample_at(env.radio.step_cycle[0]) - env.sc.channel.level_from))
        env.sb.fail("no converter sample saturated between the rise and the first step");
    endtask
  endclass
endpackage
