// ============================================================================
// test.sv : rst_n and soft reset alone in mid-traffic
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                 [6];
      amr_tb_packet        cut_packet;
      longint              limit;

      // Six superframes, the second cut by rst_n and the fourth by a soft reset
      sc.n_data = 10;
      if (!sc.imp.randomize() with {
            snr_db == 35;
            eps_milli inside {[-3000 : 3000]};
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      foreach (sf[i]) sf[i] = sc.add_sf(MOD_QAM64, (i == 1 || i == 3) ? EXPECT_ANY : EXPECT_ALL);
      sc.build();

      env.start(sc);
      env.exact_drops = 0;

      // The soft reset cuts superframe 3 part way, so not every checked
      // header frames N_data data slots
      env.exact_headers = 0;
      env.sb.seq_strict = 0;
      env.gain_steps = 1;
      env.power_on_reset();
      env.configure();
      fork
        env.play();
      join_none
      wait (env.driver.start_cycle >= 0);

      // rst_n during the data of superframe 1, between packets and once
      // superframe 0 has left whole, whatever the latency of the data path
      env.clock.wait_until(env.driver.cycle_of(sf[1].data_symbol(2).start));
      limit = env.clock.cycle + 3 * SLOT_CYCLES;
      while (env.clock.cycle < limit && (env.monitor.open != null ||
             !env.sb.delivered.exists(0) || env.sb.delivered[0].size() < sc.n_data))
        @(negedge env.vif.clk);
      $display("test: rst_n at cycle %0d", env.clock.cycle);
      env.pulse_rst_n();

      // Soft reset while a packet of superframe 3 is half sent, once
      // superframe 2 has left whole
      env.clock.wait_until(env.driver.cycle_of(sf[3].data_symbol(1).start));
      limit = env.clock.cycle + 8 * SLOT_CYCLES;
      while (env.clock.cycle < limit && (env.monitor.open == null || env.monitor.open.data.size() < 8 ||
             !env.sb.delivered.exists(2) || env.sb.delivered[2].size() < sc.n_data))
        @(negedge env.vif.clk);
      cut_packet = env.monitor.open;
      if (cut_packet == null) env.sb.fail("no packet in flight for the soft reset");
      $display("test: soft reset at cycle %0d", env.clock.cycle);
      env.soft_reset();

      wait (!env.driver.playing);
      env.drain();

      // The open packet is finished, erased from the reset on and truncated
      if (cut_packet != null) begin
        axis_user_t u = cut_packet.info(cut_packet.user.size() - 1);
        if (env.monitor.open == cut_packet || !u.truncated)
          env.sb.fail($sformatf(
                      "packet open at the soft reset ended with %0d beats, truncated %0d",
                      cut_packet.data.size(),
                      u.truncated
                      ));
      end
    endtask
  endclass
endpackage
