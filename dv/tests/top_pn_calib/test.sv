// ============================================================================
// test.sv : soft-bit calibration under 450 Hz phase noise
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_tb_pkg::*;

  // Each data symbol carries its own intercarrier interference, which the
  // per-symbol noise factor must bring into its soft bits
  localparam int SUPERFRAMES = 6;
  localparam int N_DATA = 64;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);

      // Image, offset, echoes and DC as drawn, at 40 dB SNR
      sc.n_data = N_DATA;
      if (!sc.imp.randomize() with {
            snr_db == 40;
            pn_linewidth_hz == 450;
            irr_decidb inside {[60 : 244]};
            eps_milli % 1000 inside {[-450 : -50], [50 : 450]};
            n_echo inside {[2 : 3]};
            dc_re inside {[-40 : -15], [15 : 40]};
            dc_im inside {[-40 : -15], [15 : 40]};
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);

      // 1024-QAM and 256-QAM in turn
      for (int i = 0; i < SUPERFRAMES; i++) void'(sc.add_sf(i % 2 ? MOD_QAM256 : MOD_QAM1024));
      sc.build();

      amr_tb_scenario_checks::start_without_holdover(env, sc);
      for (int i = 0; i < SUPERFRAMES; i++)
        void'(env.evm.add_group($sformatf("superframe %0d", i), i, i, 0.5));
      amr_tb_timing_log::keep_packets = 1;
      env.play();
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
      void'(amr_tb_scenario_checks::llr_calibration(env));
    endtask
  endclass
endpackage
