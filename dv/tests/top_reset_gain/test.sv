// ============================================================================
// test.sv : resets in traffic with gain-step requests forced at the sync
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  class amr_test;
    // No request may rise between a sync report, taken 40 cycles after the
    // sync slot, and 64 cycles into the pair, nor anywhere in a sync slot
    // entered while locked, where the DC estimate is measured. A sync slot
    // counts as entered while locked when the superframe before it was
    // delivered and no reset came between.
    static function void sync_window_check(amr_tb_env env);
      foreach (env.radio.request_cycle[r]) begin
        longint request = env.radio.request_cycle[r];
        int     nearest = 0;
        foreach (env.sc.stream.sf[i])
        if (env.driver.cycle_of(env.sc.stream.sf[i].start) <= request) nearest = i;
        $display("gain step %0d requested %0d cycles after the sync of superframe %0d", r,
                 request - env.driver.cycle_of(env.sc.stream.sf[nearest].start), nearest);
      end
      foreach (env.sc.stream.sf[i]) begin
        longint sync_start, sync_end, to;
        bit locked;
        if (!env.sb.delivered.exists(i)) continue;
        sync_start = env.driver.cycle_of(env.sc.stream.sf[i].sym[0].start);
        sync_end = env.driver.cycle_of(env.sc.stream.sf[i].sym[1].start);
        to = sync_end + 64;
        locked = i > 0 && env.sb.delivered.exists(i - 1);
        if (locked)
          foreach (env.reset_cycles[c])
          if (env.reset_cycles[c] >= env.driver.cycle_of(
                  env.sc.stream.sf[i-1].start
              ) && env.reset_cycles[c] < sync_start)
            locked = 0;
        foreach (env.radio.request_cycle[r])
        if (env.radio.request_cycle[r] >= (locked ? sync_start : sync_end + 40) &&
            env.radio.request_cycle[r] <= to)
          env.sb.fail($sformatf(
                      "gain step requested at cycle %0d, %0d cycles into the sync slot of superframe %0d (%s)",
                      env.radio.request_cycle[r],
                      env.radio.request_cycle[r] - sync_start,
                      i,
                      locked ? "locked" : "searching"
                      ));
      end
    endfunction

    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);

      if (!sc.imp.randomize() with {
            snr_db == 35;
            eps_milli inside {[-3000 : 3000]};
            dc_re inside {[20 : 40]};
            dc_im inside {[20 : 40]};
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      amr_tb_scenario_checks::resets_in_traffic(env, sc, 1);

      if (env.radio.request_cycle.size() == 0) env.sb.fail("no gain step was requested");
      sync_window_check(env);
    endtask
  endclass
endpackage
