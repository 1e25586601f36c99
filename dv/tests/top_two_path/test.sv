// ============================================================================
// test.sv : two paths 240 samples apart, the later 6 dB stronger
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  // The prefix of 256 samples less the back-off of 16 is the largest spread
  // that leaves every window free of the neighbouring symbols
  localparam int SPREAD = N_CP - 16;

  // Channel smoothing off, as the specification requires for a path this far
  // from the first
  localparam logic [11:0] EQ_LOOP_ADDR = 12'h094;
  localparam logic [31:0] EQ_LOOP_UNSMOOTHED = 32'h0014_0F28;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);
      int             delays             [$] = '{0, SPREAD};
      cplx_r          gains              [$];

      sc.n_data = 70;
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
      repeat (3) void'(sc.add_sf(MOD_QAM64));
      sc.rx_cfg.smooth_enable = 0;
      sc.build();

      amr_tb_scenario_checks::start_without_holdover(env, sc);
      env.apb.write(EQ_LOOP_ADDR, EQ_LOOP_UNSMOOTHED);
      env.play();
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
    endtask
  endclass
endpackage
