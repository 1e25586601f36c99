// ============================================================================
// test.sv : two 64-QAM superframes under mild impairments
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);

      // Stimulus
      sc.n_data = 4;
      if (!sc.imp.randomize() with {
            irr_decidb >= 200;
            snr_db == 35;
            n_echo <= 1;
            eps_milli inside {[-1500 : 1500]};
            pn_linewidth_hz <= 100;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      void'(sc.add_sf(MOD_QAM64));
      void'(sc.add_sf(MOD_QAM64));
      sc.build();

      // Run
      env.start(sc);
      env.sb.hard_check = 1;
      env.power_on_reset();
      env.configure();
      env.play_in_background();

      // One stall of 40 cycles inside the first packet, which the output
      // buffer absorbs
      while (env.monitor.open == null || env.monitor.open.data.size() < 8) @(negedge env.vif.clk);
      env.monitor.stall(env.clock.cycle + 1, 40);
      wait (!env.driver.playing);
      env.drain();
    endtask
  endclass
endpackage
