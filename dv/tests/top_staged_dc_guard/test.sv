// ============================================================================
// test.sv : DC guard written during the data slots of a superframe
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam logic [11:0] REG_DMP = 12'h0A0;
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
      int             seed = $get_initial_random_seed();
      int             written_at = 1 + 3 * (seed - 1) % 8;

      sc.n_data = N_DATA;
      if (!sc.imp.randomize() with {
            n_echo <= 1;
            irr_decidb >= 200;
            pn_linewidth_hz <= 100;
          })
        $fatal(1, "impairment constraints failed");

      // The SNR lies below the drawn range
      sc.imp.snr_db = 16;
      sc.imp.apply(sc.channel);
      for (int i = 0; i < SUPERFRAMES; i++) void'(sc.add_sf((i % 2) ? MOD_QAM16 : MOD_QPSK));
      sc.rx_cfg.staged_dc_guard[WRITTEN_IN+1] = GUARD_AFTER;
      sc.build();

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc);
      env.play_in_background();
      env.clock.wait_until(env.driver.cycle_of(
                           sc.stream.sf[WRITTEN_IN].data_symbol(written_at).start) + 100);
      env.apb.write(REG_DMP, (32'(GUARD_AFTER) << 8) | 32'(LLR_SCALE));
      $display(
          "test: DC_GUARD %0d written at cycle %0d, in the slot of data symbol %0d of superframe %0d",
          GUARD_AFTER, env.clock.cycle, written_at, WRITTEN_IN);
      if (env.clock.cycle >= env.driver.cycle_of(sc.stream.sf[WRITTEN_IN+1].start))
        $fatal(1, "the write falls after the data slots of superframe %0d", WRITTEN_IN);
      wait (!env.driver.playing);
      env.drain();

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
        amr_model_sf_result  res;
        amr_model_sym_result r;
        int                  sf;
        int                  m;
        int                  expected;
        int                  widest = -1;
        int                  missed = 0;
        int                  extra = 0;
        if (first_seq < 0) first_seq = p.sf_seq;
        if (p.sym_erased || p.truncated) continue;
        sf = amr_tb_scenario_checks::sent_superframe(env, p, first_seq);
        if (sf < 0) continue;
        res = env.sb.result_of(sf);
        if (!res.header_ok || p.data_index >= res.sym.size() || res.sym[p.data_index].erased)
          continue;
        r = res.sym[p.data_index];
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
