// ============================================================================
// test.sv : LLR scale written during the data slots of a superframe
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int DC_GUARD = 4;
  localparam int N_DATA = 10;
  localparam int SUPERFRAMES = 4;
  localparam int SCALE_BEFORE = 32;
  localparam int SCALE_AFTER = 8;

  // Superframe in whose data slots the new scale is written
  localparam int WRITTEN_IN = 1;

  class amr_test;
    // QPSK and 16-QAM superframes in turn at 16 dB SNR. DMP is written
    // with the new scale at the converter while data symbol 1 to 8 of
    // superframe 1 arrives, so superframe 2 is the first to take it.
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);

      amr_tb_scenario_checks::staged_stream(sc, N_DATA, SUPERFRAMES);
      sc.rx_cfg.llr_scale = SCALE_BEFORE;
      sc.rx_cfg.staged_llr_scale[WRITTEN_IN+1] = SCALE_AFTER;
      sc.build();

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc);
      env.apb.write(REG_DMP, (32'(DC_GUARD) << 8) | 32'(SCALE_BEFORE));
      amr_tb_scenario_checks::play_with_staged_write(env, WRITTEN_IN, REG_DMP,
                                                     (32'(DC_GUARD) << 8) | 32'(SCALE_AFTER),
                                                     $sformatf("LLR_SCALE %0d", SCALE_AFTER));

      scale_of_packets(env);
    endtask

    // Each half of every unerased packet is matched against the model's
    // soft bits at both scales. Both halves must take the scale of the
    // packet's own superframe. An LLR votes only where the two scales give
    // values at least 3 apart, for the nearer of them, and a half without
    // a vote, where every soft bit saturates at both scales, decides
    // nothing.
    static function void scale_of_packets(amr_tb_env env);
      int first_seq = -1;
      int judged = 0;
      foreach (amr_tb_timing_log::packets[i]) begin
        amr_tb_llr_packet    p = amr_tb_timing_log::packets[i];
        amr_model_sym_result r;
        int                  sf;
        int                  expected;
        int                  seen                              [2];
        int                  votes                             [2] [2];
        if (!amr_tb_scenario_checks::judged_symbol(env, p, first_seq, sf, r)) continue;
        expected = (sf > WRITTEN_IN) ? SCALE_AFTER : SCALE_BEFORE;
        votes = '{'{0, 0}, '{0, 0}};
        foreach (r.llr[j]) begin
          int half = (j * 2 >= r.llr.size());
          int old_value = quantize(r.llr[j], SCALE_BEFORE);
          int new_value = quantize(r.llr[j], SCALE_AFTER);
          int v = p.llr[j];
          bit nearer_new;
          if (v == amr_tb_llr_packet::ERASED || r.llr_erased[j]) continue;
          if (old_value - new_value < 3 && new_value - old_value < 3) continue;
          nearer_new = distance(v, new_value) < distance(v, old_value);
          votes[half][nearer_new]++;
        end
        for (int half = 0; half < 2; half++) begin
          if (votes[half][0] == votes[half][1]) seen[half] = 0;
          else seen[half] = (votes[half][1] > votes[half][0]) ? SCALE_AFTER : SCALE_BEFORE;
        end
        judged++;
        $display(
            "test: superframe %0d symbol %0d, first half at %0d (%0d:%0d), second half at %0d (%0d:%0d)",
            sf, p.data_index, seen[0], votes[0][0], votes[0][1], seen[1], votes[1][0], votes[1][1]);
        if (seen[0] != 0 && seen[1] != 0 && seen[0] != seen[1])
          env.sb.fail($sformatf(
                      "superframe %0d symbol %0d leaves at two LLR scales, %0d and %0d",
                      sf,
                      p.data_index,
                      seen[0],
                      seen[1]
                      ));
        else if (seen[0] != 0 && seen[0] != expected || seen[1] != 0 && seen[1] != expected)
          env.sb.fail($sformatf(
                      "superframe %0d symbol %0d leaves at LLR scale %0d, not %0d",
                      sf,
                      p.data_index,
                      seen[0] ? seen[0] : seen[1],
                      expected
                      ));
      end
      if (judged == 0) env.sb.fail("no packet was judged");
    endfunction

    static function int quantize(real l, int scale);
      real x = l * scale / 16.0;
      if (x > 31.0) return 31;
      if (x < -31.0) return -31;
      return round_int(x);
    endfunction

    static function int distance(int a, int b);
      return (a > b) ? a - b : b - a;
    endfunction
  endclass
endpackage
