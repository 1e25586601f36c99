// ============================================================================
// test.sv : first path 248 samples ahead with no back-off
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  // The strongest path lies 248 samples after a first path 6 dB below it.
  // Its report comes about 70 cycles after the first path's sync end, a few
  // cycles before the pair's capture must start at the estimator. With no
  // back-off both paths stay inside the prefix.
  localparam int SPREAD = 248;

  localparam logic [11:0] EQ_LOOP_ADDR = 12'h094;
  localparam logic [31:0] EQ_LOOP_UNSMOOTHED = 32'h0014_0F28;

  class amr_test;
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);
      int             delays             [$] = '{0, SPREAD};
      cplx_r          gains              [$];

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
      repeat (3) void'(sc.add_sf(MOD_QPSK));
      sc.rx_cfg.smooth_enable = 0;
      sc.rx_cfg.backoff = 0;
      sc.build();

      env.start(sc);
      env.holdover_max = 0;
      env.power_on_reset();
      env.configure();
      env.apb.write(SCN_REG_LIMITS, 32'h0000_1030);
      env.apb.write(EQ_LOOP_ADDR, EQ_LOOP_UNSMOOTHED);
      env.play();
      env.drain();

      amr_tb_scenario_checks::expect_count(env, EVENT_SYM_ERASED, "SYM_ERASED", 0, 0);
    endtask
  endclass
endpackage
