// ============================================================================
// test.sv : downstream stall across a midamble, saturated midamble
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                 [4];

      sc.n_data = 66;
      sc.draw_impairments(35);

      // 0: stall across its midamble, 1: intact, 2: saturated midamble, 3: intact
      foreach (sf[i]) sf[i] = sc.add_sf(MOD_QAM64);
      sc.may_drop[0] = 1;
      sc.saturate(sf[2].sym[68].window_nominal(0) + 700, 32);
      if (sf[2].sym[68].kind != KIND_PAIR) $fatal(1, "slot 68 of superframe 2 is not the midamble");
      sc.build();

      env.start(sc);
      // Only the forced stall is long. Random long stalls on top of it ask
      // for more than the four symbols that the output buffer holds, and
      // would drop symbols of the superframes that must arrive whole.
      env.monitor.mode = READY_RANDOM;
      env.monitor.ready_percent = 95;
      env.power_on_reset();
      env.configure();
      env.play_in_background();

      // TREADY low for seven slots from about the output of data symbol 60,
      // whose latency is taken as 1,700 cycles, so that the buffer overflows
      // while the midamble passes
      env.monitor.stall(env.driver.cycle_of(sf[0].data_symbol(60).start) + 1700, 7 * SLOT_CYCLES);
      wait (!env.driver.playing);
      env.drain();
    endtask
  endclass
endpackage
