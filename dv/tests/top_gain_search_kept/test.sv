// ============================================================================
// test.sv : a gain step inside the DC window of a search report
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc;
      amr_model_superframe sf   [$];
      int                  hits;

      sc = new(env.seed);
      sc.n_data = 8;
      // The lead-in's noise raises a step at cycle 272 and the next one about
      // 1,300 cycles later. This lead-in puts the second request 38 to 88
      // cycles into the first sync slot, before the detector arms, so that
      // the step lands in the slot's DC window.
      sc.lead_in = LANES * sc.rng.range(1475, 1495);
      amr_tb_gain_scenarios::own_impairments(sc, 2);
      for (int i = 0; i < 6; i++) sf.push_back(sc.add_sf(MOD_QAM16, EXPECT_ANY));
      sc.channel.level_from = sf[0].start - 2 * N_SLOT + sc.rng.range(0, N_SLOT - 1);
      sc.channel.level_db   = -10.0;
      sc.model_after_play   = 1;
      sc.build();
      $display("test: lead-in of %0d samples, level falls by 10 dB at sample %0d", sc.lead_in,
               sc.channel.level_from);

      // Run
      env.start(sc);
      env.close_gain_loop();
      env.gain_steps = 1;
      env.allow_cut_superframe();
      amr_tb_timing_log::keep_packets = 1;
      env.power_on_reset();
      env.configure();
      env.play();
      env.drain();

      // Checks
      amr_tb_gain_checks::all_rules(env);
      void'(env.evm.add_group("all superframes", 0, sf.size() - 1));
      hits = amr_tb_gain_checks::sync_slot_steps(env);
      $display("sync-slot steps while searching: %0d", hits);
      if (hits == 0) env.sb.fail("no step landed in the DC window of an acquisition from SEARCH");
    endtask
  endclass
endpackage
