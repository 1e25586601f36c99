// ============================================================================
// test.sv : sync report after a lone sync slot
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  `include "amr_tb_sync_count.svh"

  class amr_test;
    // A 64-QAM superframe locks, then the far end sends one sync slot and
    // restarts at once with three whole superframes of the same N_data, 2
    // to 11 by seed, at 36 dB. The lone sync and the next one make sixteen
    // sync periods in a row. The lone one has no pair and must not be
    // reported, and the next superframe must be reported and delivered
    // whole.
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                 [4];

      sc.n_data = sc.rng.range(2, 11);
      sc.draw_impairments(36);
      sf[0] = sc.add_sf(MOD_QAM64);
      sc.stream.add_sync();
      for (int i = 1; i < 4; i++) sf[i] = sc.add_sf(MOD_QAM64);
      sc.rx_cfg.coarse_fallback = 1;
      sc.rx_cfg.holdover_max = 0;
      sc.build();
      $display("test: N_data %0d, lone sync slot at sample %0d", sc.n_data,
               sc.stream.lone[0].start);
      foreach (sf[i])
        if (sc.rx.result[i].est[0].eps_c_missing)
          $display(
              "test: model forms no coarse offset for superframe %0d, %s",
              i,
              sc.rx.result[i].est[0].eps_c_note
          );
      if (!sc.rx.result[1].acquired || !sc.rx.result[1].header_ok)
        $fatal(1, "model does not acquire superframe 1");

      // The missing pair loses the lock, and the design numbers the lone
      // sync slot as a superframe of its own
      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc);
      env.sb.seq_strict = 0;
      fork
        amr_tb_sync_count::watch(env);
      join_none
      env.play();
      env.drain();

      for (int i = 0; i < amr_tb_sync_count::preambles(); i++) begin
        int reports = amr_tb_sync_count::reports(i);
        string what = (i == 0) ? "superframe 0 and the lone sync slot" : $sformatf(
            "superframe %0d", i
        );
        $display("test: %0d sync reports from %s", reports, what);
        if (reports != 1)
          env.sb.fail($sformatf("%0d sync reports from %s, one expected", reports, what));
      end
      if (amr_tb_sync_count::preambles() != 4)
        env.sb.fail("SYNC_FOUND not read around every superframe");
      whole(env, 1);
      void'(amr_tb_scenario_checks::llr_calibration(env));
    endtask

    // Every data symbol of a superframe delivered, whether the model
    // compares it or not
    static function void whole(amr_tb_env env, int index);
      int delivered = env.sb.delivered.exists(index) ? env.sb.delivered[index].size() : 0;
      $display("test: superframe %0d delivered %0d of %0d", index, delivered, env.sc.n_data);
      if (delivered != env.sc.n_data)
        env.sb.fail(
            $sformatf(
            "superframe %0d delivered %0d of %0d data symbols", index, delivered, env.sc.n_data));
    endfunction
  endclass
endpackage
