// ============================================================================
// test.sv : preambles over two equal paths with sync tones in nulls
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  `include "amr_tb_sync_count.svh"

  localparam int PREAMBLES = 16;
  localparam int FOUND_MIN = 15;
  localparam int SPREAD = 40;
  localparam real OFFSET = 1.3;

  class amr_test;
    // Sixteen QPSK superframes of N_data 1 at an offset of 1.3 subcarriers
    // over two paths of equal level 40 samples apart. With the earlier path
    // at 2.36 rad two sync tones fall in exact nulls of the channel. Seeds
    // 1 to 3 run that channel at 20 dB SNR, seed 4 at a phase of 3.14 rad,
    // and seeds 5 and 6 at 30 and 13.6 dB. At least 15 of the 16 preambles
    // must be reported, none more than once. The pilot-EVM rules and the
    // header-failure rule are off.
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);
      int             seed = $get_initial_random_seed();
      int             delays                            [$] = '{0, SPREAD};
      cplx_r          gains                             [$];
      real            phase = (seed == 4) ? 3.14 : 2.36;
      int             found;
      int             repeated;
      string          line;

      if (!sc.imp.randomize() with {
            snr_db == 30;
            n_echo == 0;
            irr_decidb >= 200;
            pn_linewidth_hz <= 100;
            dc_re inside {[-4 : 4]};
            dc_im inside {[-4 : 4]};
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      sc.channel.snr_db = (seed == 5) ? 30.0 : (seed == 6) ? 13.6 : 20.0;
      sc.channel.eps = OFFSET;
      gains.push_back(c_expj(phase));
      gains.push_back(c_make(1.0, 0.0));
      sc.channel.set_taps(delays, gains);
      $display("test: %.1f dB SNR, earlier path at %.2f rad", sc.channel.snr_db, phase);

      sc.n_data = 1;
      sc.rx_cfg.evm_erase = 65535.0 / 65536.0;
      sc.rx_cfg.evm_loss_count = 0;
      sc.rx_cfg.hdr_fail_max = 0;
      sc.rx_cfg.coarse_fallback = 1;
      repeat (PREAMBLES) void'(sc.add_sf(MOD_QPSK, EXPECT_ANY));
      sc.build();

      // A missed preamble loses the lock, and the next one is acquired
      // under a new superframe number
      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc, 0);
      env.write_limits(32'h0000_0000);
      env.exact_headers = 0;
      env.sb.seq_strict = 0;
      fork
        amr_tb_sync_count::watch(env);
      join_none
      env.play();
      env.drain();

      amr_tb_sync_count::tally(found, repeated, line);
      $display("test: reports per preamble %s, %0d of %0d found", line, found, PREAMBLES);
      if (amr_tb_sync_count::preambles() != PREAMBLES)
        env.sb.fail("SYNC_FOUND not read around every preamble");
      if (found < FOUND_MIN)
        env.sb.fail(
            $sformatf(
            "%0d of %0d preambles reported, at least %0d expected", found, PREAMBLES, FOUND_MIN));
      if (repeated > 0) env.sb.fail($sformatf("%0d preambles reported more than once", repeated));
    endtask
  endclass
endpackage
