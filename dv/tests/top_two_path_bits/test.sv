// ============================================================================
// test.sv : hard decisions of 64-QAM over two paths 240 apart
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int SPREAD = N_CP - 16;

  localparam logic [11:0] EQ_LOOP_ADDR = 12'h094;
  localparam logic [31:0] EQ_LOOP_UNSMOOTHED = 32'h0014_0F28;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);
      int             delays             [$] = '{0, SPREAD};
      cplx_r          gains              [$];

      // The channel of the two-path test, windows timed on the first path
      // and smoothing off. At 35 dB SNR every tone keeps at least 28 dB, so
      // every hard decision of 64-QAM must match the bit sent, as in the
      // smoke test.
      sc.n_data = 20;
      if (!sc.imp.randomize() with {
            snr_db == 35;
            irr_decidb >= 200;
            pn_linewidth_hz <= 100;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      gains.push_back(c_make(0.5, 0.0));
      gains.push_back(c_make(0.0, 1.0));
      sc.channel.set_taps(delays, gains);
      repeat (2) void'(sc.add_sf(MOD_QAM64));
      sc.rx_cfg.smooth_enable = 0;
      sc.build();

      env.start(sc);
      env.sb.hard_check = 1;
      env.holdover_max = 0;
      env.power_on_reset();
      env.configure();
      env.apb.write(SCN_REG_LIMITS, 32'h0000_1030);
      env.apb.write(EQ_LOOP_ADDR, EQ_LOOP_UNSMOOTHED);
      amr_tb_timing_log::keep_packets = 1;
      env.play();
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
      void'(amr_tb_scenario_checks::llr_calibration(env));
    endtask
  endclass
endpackage
