// ============================================================================
// test.sv : re-timing that brings two FFT windows close together
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                 [4];
      longint              gap;
      int                  closest;
      int                  closest_seq;

      sc.n_data = 40;
      if (!sc.imp.randomize() with {
            snr_db == 35;
            n_echo <= 1;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);

      // Superframe 1 stops after ten data symbols. The next sync starts
      // about 53 cycles before the old grid's second slot start after the
      // cut, so the T1 window of the new pair follows the last old data
      // window by less than the 280 cycles that the FFT output needs.
      gap   = 1880 + LANES * sc.rng.range(0, 12) - 6 * LANES;
      sf[0] = sc.add_sf(MOD_QAM64);
      sf[1] = sc.add_sf(MOD_QAM64, EXPECT_ANY, 0, 10);
      sc.add_gap(gap);
      sf[2] = sc.add_sf(MOD_QAM64);
      sf[3] = sc.add_sf(MOD_QAM64);
      $display("test: new superframe %0d samples after the cut", gap);
      sc.build();

      env.start(sc);
      env.exact_drops   = 0;

      // The cut superframe passes its header, but the far-off sync drops the
      // lock after about 12 of its data slots, and a slot that the
      // schedule never created is not framed (specification section 8), so
      // the framed count is not N_data for every header
      env.exact_headers = 0;
      env.sb.seq_strict = 0;
      env.power_on_reset();
      env.configure();
      amr_tb_scenario_checks::play_counting_losses(env, 1);
      env.drain();

      amr_tb_scenario_checks::framed_count(env);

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
