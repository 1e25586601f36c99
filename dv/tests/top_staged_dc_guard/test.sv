// ============================================================================
// test.sv : DC guard written during the data slots of a superframe
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int LLR_SCALE = 16;
  localparam int N_DATA = 10;
  localparam int SUPERFRAMES = 4;
  localparam int GUARD_BEFORE = 4;
  localparam int GUARD_AFTER = 6;

  // Superframe in whose data slots the new guard is written
  localparam int WRITTEN_IN = 1;

  class amr_test;
    // QPSK and 16-QAM superframes in turn at 16 dB SNR. DMP is written
    // with the new guard at the converter while data symbol 1 to 8 of
    // superframe 1 arrives, so superframe 2 is the first to take it, also
    // for the smoothing band of its CE symbol.
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);

      amr_tb_scenario_checks::staged_stream(sc, N_DATA, SUPERFRAMES);
      sc.rx_cfg.staged_dc_guard[WRITTEN_IN+1] = GUARD_AFTER;
      sc.build();

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc);
      amr_tb_scenario_checks::play_with_staged_write(env, WRITTEN_IN, REG_DMP,
                                                     (32'(GUARD_AFTER) << 8) | 32'(LLR_SCALE),
                                                     $sformatf("DC_GUARD %0d", GUARD_AFTER));

      guard_of_packets(env);
    endtask

    // Every unerased packet must erase the soft bits of exactly the data
    // tones within the guard of its own superframe around the model's
    // guard centre
    static function void guard_of_packets(amr_tb_env env);
      int first_seq = -1;
      int judged = 0;
      foreach (amr_tb_timing_log::packets[i]) begin
        amr_tb_llr_packet    p = amr_tb_timing_log::packets[i];
        amr_model_sym_result r;
        int                  sf;
        int                  m;
        int                  expected;
        int                  widest = -1;
        int                  missed = 0;
        int                  extra = 0;
        if (!amr_tb_scenario_checks::judged_symbol(env, p, first_seq, sf, r)) continue;
        m = amr_model_seq::bits_of(r.modulation);
        expected = (sf > WRITTEN_IN) ? GUARD_AFTER : GUARD_BEFORE;
        foreach (amr_model_seq::data_k[d]) begin
          int k = amr_model_seq::data_k[d];
          int from_centre = (k < r.dc_centre) ? r.dc_centre - k : k - r.dc_centre;
          bit erased = 1;
          for (int b = m * d; b < m * (d + 1); b++) erased &= p.llr[b] == amr_tb_llr_packet::ERASED;
          if (erased && from_centre > widest) widest = from_centre;
          if (from_centre <= expected && !erased) missed++;
          if (from_centre > expected && erased) extra++;
        end
        judged++;
        $display("test: superframe %0d symbol %0d erases tones up to %0d from %0d", sf,
                 p.data_index, widest, r.dc_centre);
        if (missed > 0 || extra > 0)
          env.sb.fail($sformatf(
                      "superframe %0d symbol %0d erases tones up to %0d from the guard centre %0d, not %0d (%0d tones missed, %0d beyond)",
                      sf,
                      p.data_index,
                      widest,
                      r.dc_centre,
                      expected,
                      missed,
                      extra
                      ));
      end
      if (judged == 0) env.sb.fail("no packet was judged");
    endfunction
  endclass
endpackage
