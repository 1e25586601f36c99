// ============================================================================
// test.sv : rst_n and soft reset alone in mid-traffic
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);
      amr_tb_packet   cut_packet;

      // Six superframes, the second cut by rst_n and the fourth by a soft reset
      sc.n_data = 10;
      if (!sc.imp.randomize() with {
            snr_db == 35;
            eps_milli inside {[-3000 : 3000]};
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      for (int i = 0; i < 6; i++)
        void'(sc.add_sf(MOD_QAM64, (i == 1 || i == 3) ? EXPECT_ANY : EXPECT_ALL));
      sc.build();

      env.start(sc);
      env.allow_cut_superframe();
      env.gain_steps = 1;
      env.power_on_reset();
      env.configure();
      env.play_in_background();

      // rst_n in superframe 1, soft reset in superframe 3
      env.rst_n_in_data(1);
      env.soft_reset_mid_packet(3, cut_packet);
      wait (!env.driver.playing);
      env.drain();
      env.check_truncated(cut_packet);
    endtask
  endclass
endpackage
