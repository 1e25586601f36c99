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

  // Impairments drawn at 30 dB SNR with no echo and little image, phase
  // noise and DC, for a test that sets its own paths, SNR and offset
  static function void quiet_impairments(amr_tb_scenario sc);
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
  endfunction

  // QPSK superframes of N_data 1 with delivery left free. The pilot-EVM
  // rules and the header-failure rule are off in the model.
  static function void preamble_stream(amr_tb_scenario sc, int preambles);
    sc.n_data = 1;
    sc.rx_cfg.evm_erase = 65535.0 / 65536.0;
    sc.rx_cfg.evm_loss_count = 0;
    sc.rx_cfg.hdr_fail_max = 0;
    sc.rx_cfg.coarse_fallback = 1;
    repeat (preambles) void'(sc.add_sf(MOD_QPSK, EXPECT_ANY));
    sc.build();
  endfunction

  // Plays the stream with the pilot-EVM rules and the header-failure rule
  // off in the design, and reads SYNC_FOUND around every preamble. With
  // seq_free set, a superframe number may restart after a lost lock.
  static task play_counted(amr_tb_env env, amr_tb_scenario sc, bit seq_free = 0);
    amr_tb_timing_log::keep_packets = 1;
    amr_tb_scenario_checks::start_without_holdover(env, sc, 0);
    env.write_limits(32'h0000_0000);
    env.exact_headers = 0;
    if (seq_free) env.sb.seq_strict = 0;
    fork
      watch(env);
    join_none
    env.play();
    env.drain();
  endtask
endclass
