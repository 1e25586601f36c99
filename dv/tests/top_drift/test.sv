// ============================================================================
// test.sv : 1 ppm sample-clock offset over a long superframe
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);

      // 256-QAM at 40 dB has no bit errors without the drift
      sc.n_data = 130;
      if (!sc.imp.randomize() with {
            snr_db == 40;
            n_echo == 0;
            pn_linewidth_hz == 0;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      sc.channel.ppm = 1.0;
      void'(sc.add_sf(MOD_QAM256));
      void'(sc.add_sf(MOD_QAM256));
      sc.build();

      env.start(sc);
      env.sb.hard_check = 1;
      env.power_on_reset();
      env.configure();
      env.play();
      env.drain();
    endtask
  endclass
endpackage
