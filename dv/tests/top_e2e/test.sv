// ============================================================================
// test.sv : back-to-back superframes through a midamble, 64 and 1024-QAM
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf;

      // 10 dB image, 2.3 subcarriers, echoes within the prefix, phase noise
      sc.n_data = 65;
      if (!sc.imp.randomize() with {
            irr_decidb == 100;
            eps_milli == 2300;
            n_echo == 3;
            foreach (echo_milli_re[i]) echo_milli_re[i] inside {[-120 : 120]};
            foreach (echo_milli_im[i]) echo_milli_im[i] inside {[-120 : 120]};
            snr_db == 30;
            pn_linewidth_hz == 100;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);

      // 64-QAM at 30 dB, then 1024-QAM at 40 dB
      void'(sc.add_sf(MOD_QAM64));
      sc.hard[0] = 1;
      sf = sc.add_sf(MOD_QAM1024);
      sc.channel.snr2_db = 40.0;
      sc.channel.snr2_from = sf.start;
      void'(sc.add_sf(MOD_QAM1024));
      sc.build();

      // Run with random backpressure that keeps up with 1024-QAM on average
      env.start(sc);
      env.monitor.mode = READY_RANDOM;
      env.monitor.ready_percent = 92;
      env.power_on_reset();
      env.configure();
      env.play();
      env.drain();
    endtask
  endclass
endpackage
