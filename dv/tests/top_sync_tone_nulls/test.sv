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

      amr_tb_sync_count::quiet_impairments(sc);
      sc.channel.snr_db = (seed == 5) ? 30.0 : (seed == 6) ? 13.6 : 20.0;
      sc.channel.eps = OFFSET;
      gains.push_back(c_expj(phase));
      gains.push_back(c_make(1.0, 0.0));
      sc.channel.set_taps(delays, gains);
      $display("test: %.1f dB SNR, earlier path at %.2f rad", sc.channel.snr_db, phase);

      amr_tb_sync_count::preamble_stream(sc, PREAMBLES);

      // A missed preamble loses the lock, and the next one is acquired
      // under a new superframe number
      amr_tb_sync_count::play_counted(env, sc, 1);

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
