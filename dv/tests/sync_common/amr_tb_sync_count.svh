// ============================================================================
// amr_tb_sync_count.svh : sync reports counted per preamble
// ============================================================================

// SYNC_FOUND is read where each superframe of the stream starts and once
// after the last one ends. A report comes at most 71 cycles after its sync
// slot ends, which is before the next superframe starts, so each difference
// holds the reports of one preamble and of anything sent before the next.
class amr_tb_sync_count;
  static int unsigned reads[$];

  static task watch(amr_tb_env env);
    amr_model_stream     st = env.sc.stream;
    amr_model_superframe last = st.sf[st.sf.size()-1];
    int unsigned         value;
    foreach (st.sf[i]) begin
      env.clock.wait_until(env.driver.cycle_of(st.sf[i].start));
      amr_tb_scenario_checks::count(env, SCN_EVENT_SYNC_FOUND, value);
      reads.push_back(value);
    end
    env.clock.wait_until(env.driver.cycle_of(last.start + last.samples()) + SLOT_CYCLES);
    amr_tb_scenario_checks::count(env, SCN_EVENT_SYNC_FOUND, value);
    reads.push_back(value);
  endtask

  // Reports counted against superframe index
  static function int reports(int index);
    return int'(reads[index+1] - reads[index]);
  endfunction

  static function int preambles();
    return (reads.size() > 0) ? reads.size() - 1 : 0;
  endfunction

  // Preambles reported at least once, and those reported more than once
  static function void tally(output int found, output int repeated, output string line);
    found = 0;
    repeated = 0;
    line = "";
    for (int i = 0; i < preambles(); i++) begin
      found += reports(i) > 0;
      repeated += reports(i) > 1;
      line = {line, $sformatf("%0d", reports(i))};
    end
  endfunction
endclass
