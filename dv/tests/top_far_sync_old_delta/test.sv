// ============================================================================
// test.sv : tracker delta of the old set after a far-off sync
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam logic [11:0] REG_LOOP_DELTA = 12'h0E8;
  localparam int LLR_SCALE = 2;
  localparam int DC_GUARD = 4;
  localparam int N_DATA = 56;
  localparam int CUT_AFTER = 50;

  // The superframe whose offset steps, and the one after its far-off sync
  localparam int STEPPED = 1;
  localparam int FAR = 2;

  // Data symbols judged after the far-off sync, and the later ones whose
  // soft bits give the reference weight
  localparam int FIRST_JUDGED = 3;
  localparam int REFERENCE_FROM = 30;

  // Least loop delta in 2^-32 turns a sample that the step must build up
  localparam real DELTA_MIN = 15000.0;

  // How far below the model's weight an early symbol may fall
  localparam real WEIGHT_MARGIN = 0.2;

  class amr_test;
    // 1024-QAM at 42 dB SNR. The far end's offset steps by 0.008 to 0.012
    // subcarrier, with a continuous phase, at data symbol 1 of superframe
    // 1, which stops after 50 data symbols. Superframe 2 follows 440 to
    // 1,370 samples later at the stepped offset, far from the predicted
    // sync. The soft bits are taken at LLR_SCALE 2, so that the innermost
    // bits of 1024-QAM stay clear of saturation.
    static task run(amr_tb_env env);
      amr_tb_scenario             sc = new(env.seed);
      amr_model_superframe        sf                 [$];
      amr_model_sf_result         stepped;
      real                        step;
      int                         gap;
      logic                [31:0] delta;

      sc.n_data = N_DATA;
      if (!sc.imp.randomize() with {
            n_echo <= 1;
            irr_decidb >= 150;
            pn_linewidth_hz <= 100;
          })
        $fatal(1, "impairment constraints failed");

      // The SNR lies above the drawn range
      sc.imp.snr_db = 42;
      sc.imp.apply(sc.channel);
      step = (sc.rng.range(0, 1) ? 1.0 : -1.0) * sc.rng.range(8, 12) / 1000.0;
      gap  = sc.rng.range(440, 1370);
      sf.push_back(sc.add_sf(MOD_QAM1024));
      sf.push_back(sc.add_sf(MOD_QAM1024, EXPECT_ANY, 0, CUT_AFTER));
      sc.add_gap(gap);
      sf.push_back(sc.add_sf(MOD_QAM1024));
      sc.channel.eps_step = step;
      sc.channel.eps_step_at = sf[STEPPED].data_symbol(1).start;
      sc.rx_cfg.llr_scale = LLR_SCALE;
      sc.build();
      $display("test: offset %.3f steps by %.4f, superframe %0d follows %0d samples after the cut",
               sc.channel.eps, step, FAR, gap);

      // The step must build up a large delta in the model, and the far-off
      // sync must be acquired, or the run tests nothing
      stepped = sc.rx.result[STEPPED];
      if (stepped.sym.size() < CUT_AFTER || r_abs(stepped.sym[CUT_AFTER-1].loop_delta) < DELTA_MIN)
        $fatal(
            1,
            "the model's loop delta at the cut is %.0f, below %.0f",
            (stepped.sym.size() >= CUT_AFTER) ? stepped.sym[CUT_AFTER-1].loop_delta : 0.0,
            DELTA_MIN
        );
      if (!sc.rx.result[FAR].acquired || !sc.rx.result[FAR].header_ok)
        $fatal(1, "the model does not receive superframe %0d", FAR);

      amr_tb_timing_log::keep_packets = 1;
      env.start(sc);
      env.allow_cut_superframe();
      env.power_on_reset();
      env.configure();
      env.write_limits(32'h0000_1030);
      env.apb.write(REG_DMP, (32'(DC_GUARD) << 8) | 32'(LLR_SCALE));
      env.play_in_background();
      env.clock.wait_until(env.driver.cycle_of(sf[STEPPED].data_symbol(CUT_AFTER - 1).start));
      env.apb.read(REG_LOOP_DELTA, delta);
      $display("test: LOOP_DELTA %0d at the cut, model %.0f", $signed(delta),
               stepped.sym[CUT_AFTER-1].loop_delta);
      env.clock.wait_until(env.driver.cycle_of(sf[FAR].start + sf[FAR].samples()));
      amr_tb_scenario_checks::expect_count(env, EVENT_LOCK_LOST, "LOCK_LOST", 1, 1);
      wait (!env.driver.playing);
      env.drain();

      early_weight(env);
    endtask

    // Weight of each early data symbol of the far-off superframe, as the
    // mean |LLR| of its innermost bits over that of data symbols 30 to 55,
    // against the same figure of the model
    static function void early_weight(amr_tb_env env);
      amr_model_sf_result res = env.sb.result_of(FAR);
      real seen[int], predicted[int];
      real seen_ref = 0.0, predicted_ref = 0.0;
      int refs = 0, first_seq = -1;
      foreach (amr_tb_timing_log::packets[i]) begin
        amr_tb_llr_packet p = amr_tb_timing_log::packets[i];
        int j = p.data_index;
        if (first_seq < 0) first_seq = p.sf_seq;
        if (p.sym_erased || p.truncated) continue;
        if (amr_tb_scenario_checks::sent_superframe(env, p, first_seq) != FAR) continue;
        if (j >= res.sym.size() || res.sym[j].erased) continue;
        seen[j] = packet_weight(p);
        predicted[j] = model_weight(res.sym[j]);
      end
      for (int j = REFERENCE_FROM; j < N_DATA; j++)
      if (seen.exists(j)) begin
        seen_ref += seen[j];
        predicted_ref += predicted[j];
        refs++;
      end
      if (refs == 0 || seen_ref <= 0.0 || predicted_ref <= 0.0) begin
        env.sb.fail($sformatf("no reference symbol of superframe %0d was delivered", FAR));
        return;
      end
      for (int j = 0; j < 2 * FIRST_JUDGED; j++) begin
        real seen_share, predicted_share;
        if (!seen.exists(j)) begin
          if (j < FIRST_JUDGED)
            env.sb.fail($sformatf("data symbol %0d of superframe %0d not delivered unerased", j, FAR
                        ));
          continue;
        end
        seen_share = seen[j] * refs / seen_ref;
        predicted_share = predicted[j] * refs / predicted_ref;
        $display(
            "test: data symbol %0d of superframe %0d, innermost bits at %.2f of symbols %0d to %0d, model %.2f",
            j, FAR, seen_share, REFERENCE_FROM, N_DATA - 1, predicted_share);
        if (j < FIRST_JUDGED && seen_share < predicted_share - WEIGHT_MARGIN)
          env.sb.fail($sformatf(
                      "data symbol %0d of superframe %0d carries its innermost bits at %.2f of the later symbols' weight, model %.2f",
                      j,
                      FAR,
                      seen_share,
                      predicted_share
                      ));
      end
    endfunction

    // Mean |LLR| of the innermost bit of each axis of 1024-QAM, bits 4
    // and 9 of a tone
    static function real packet_weight(amr_tb_llr_packet p);
      real sum = 0.0;
      int  count = 0;
      for (int d = 0; d < N_DATA_TONE; d++)
      for (int b = 4; b < 10; b += 5) begin
        int v = p.llr[10*d+b];
        if (v == amr_tb_llr_packet::ERASED) continue;
        sum += (v < 0) ? -v : v;
        count++;
      end
      return count ? sum / count : 0.0;
    endfunction

    static function real model_weight(amr_model_sym_result r);
      real sum = 0.0;
      int  count = 0;
      for (int d = 0; d < N_DATA_TONE; d++)
      for (int b = 4; b < 10; b += 5) begin
        int v = r.llr_q[10*d+b];
        if (r.llr_erased[10*d+b]) continue;
        sum += (v < 0) ? -v : v;
        count++;
      end
      return count ? sum / count : 0.0;
    endfunction
  endclass
endpackage
