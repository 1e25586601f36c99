// ============================================================================
// test.sv : one sync report per preamble over two equal paths
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  `include "amr_tb_sync_count.svh"

  localparam int PREAMBLES = 40;

  class amr_test;
    // Forty QPSK superframes of N_data 1 over two paths of nearly equal
    // level, 69 to 71 samples apart, at 10 to 16 dB SNR. Every preamble
    // must give exactly one report. The pilot-EVM rules and the
    // header-failure rule are off, because at these SNRs they would decide
    // the lock and not the detector. Delivery is left free, and what leaves
    // is compared with the model wherever it forms the coarse offset.
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);
      int             delays             [$];
      cplx_r          gains              [$];
      real            level;
      real            phase;
      int             found;
      int             repeated;
      string          line;

      amr_tb_sync_count::quiet_impairments(sc);
      sc.channel.snr_db = 10.0 + 6.0 * sc.rng.uniform();
      sc.channel.eps = -3.4 + 6.8 * sc.rng.uniform();
      level = 0.97 + 0.03 * sc.rng.uniform();
      phase = 0.5 + 3.5 * sc.rng.uniform();
      delays = '{0, sc.rng.range(69, 71)};
      gains.push_back(c_scale(c_expj(phase), level));
      gains.push_back(c_make(1.0, 0.0));
      sc.channel.set_taps(delays, gains);
      $display("test: %.1f dB SNR, offset %.3f, earlier path %.3f at %.2f rad, %0d samples apart",
               sc.channel.snr_db, sc.channel.eps, level, phase, delays[1]);

      amr_tb_sync_count::preamble_stream(sc, PREAMBLES);

      amr_tb_sync_count::play_counted(env, sc);

      amr_tb_sync_count::tally(found, repeated, line);
      $display("test: reports per preamble %s", line);
      if (amr_tb_sync_count::preambles() != PREAMBLES)
        env.sb.fail("SYNC_FOUND not read around every preamble");
      for (int i = 0; i < amr_tb_sync_count::preambles(); i++)
        if (amr_tb_sync_count::reports(i) != 1)
          env.sb.fail($sformatf(
                      "preamble %0d gives %0d sync reports", i, amr_tb_sync_count::reports(i)));
    endtask
  endclass
endpackage
