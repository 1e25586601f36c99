// ============================================================================
// test.sv : sync reported before the DC window holds a whole window
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int N_DATA = 4;
  localparam int SUPERFRAMES = 5;
  localparam real EPS = -0.391;
  localparam real DC_I = 18.6;

  // Superframe whose sync slot straddles the release of the reset
  localparam int STRADDLED = 2;

  // A report less than this many cycles after the conditioned stream
  // becomes valid is not made. The stream leaves the conditioning 5 cycles
  // after its converter beat.
  localparam int REPORT_DELAY_MIN = 290;
  localparam int COND_LATENCY = 5;

  class amr_test;
    // Superframe 1 is cut by a reset set in its header slot. The data path
    // leaves reset 280 to 286 cycles before the detector would report the
    // sync of superframe 2, 43 to 51 cycles after that sync slot began, so
    // the report would find the DC window 9 to 15 beats short. Odd seeds
    // use the soft reset, set while a packet of superframe 0 is open, and
    // even seeds rst_n, set between two packets.
    static task run(amr_tb_env env);
      amr_tb_scenario      sc = new(env.seed);
      amr_model_superframe sf                                [$];
      amr_model_rx         probe;
      int                  seed = $get_initial_random_seed();
      bit                  by_soft_reset = seed % 2;
      int                  lead = 280 + 2 * ((seed - 1) % 4);
      longint              report_beat;
      longint              release_sample;

      sc.n_data = N_DATA;
      if (!sc.imp.randomize() with {
            snr_db == 40;
            n_echo == 0;
            irr_decidb >= 200;
            pn_linewidth_hz <= 100;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      sc.channel.eps = EPS;
      sc.channel.dc  = c_make(DC_I, 0.0);
      for (int i = 0; i < SUPERFRAMES; i++)
        sf.push_back(sc.add_sf(MOD_QAM256, (i < STRADDLED) ? EXPECT_ANY : EXPECT_ALL));
      sc.expect_sf[1] = EXPECT_NONE;

      // The release, as the first converter sample after the reset, lies
      // lead cycles before the report that the straddled sync would give
      probe = new(sc.stream, sc.rx_cfg);
      report_beat = amr_model_rx::cycle_of(probe.dc_window(sf[STRADDLED])) + 295;
      release_sample = (report_beat - lead) * LANES;
      sc.stream.reset_at.push_back(release_sample);
      sc.rx_cfg.fresh_sf = '{STRADDLED + 1};
      sc.build();
      $display(
          "test: %s released %0d cycles after the sync slot of superframe %0d began, %0d before its report",
          by_soft_reset ? "soft reset" : "rst_n",
          release_sample / LANES - sf[STRADDLED].start / LANES, STRADDLED, lead);

      // The model must drop the report and acquire the next superframe
      // from search, or the run tests nothing
      if (lead - COND_LATENCY >= REPORT_DELAY_MIN || !sc.rx.result[STRADDLED].unreported)
        $fatal(1, "the model reports the sync of superframe %0d", STRADDLED);
      if (!sc.rx.result[STRADDLED+1].acquired || !sc.rx.result[STRADDLED+1].lock_first)
        $fatal(1, "the model does not acquire superframe %0d from search", STRADDLED + 1);

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc);
      env.allow_cut_superframe();
      env.play_in_background();
      reset_across(env, sf[1], env.driver.cycle_of(release_sample), by_soft_reset);
      wait (!env.driver.playing);
      env.drain();

      amr_tb_scenario_checks::expect_count(env, SCN_EVENT_SYNC_FOUND, "SYNC_FOUND",
                                           SUPERFRAMES - 1 - (by_soft_reset ? 0 : STRADDLED),
                                           SUPERFRAMES - 1 - (by_soft_reset ? 0 : STRADDLED));
      void'(amr_tb_scenario_checks::llr_calibration(env, .confident_check(1)));
      nothing_of(env, STRADDLED);
    endtask

    // The reset is set in the header slot of cut, once a packet is open,
    // and released so that the first converter beat after it is taken in
    // cycle release_cycle
    static task reset_across(amr_tb_env env, amr_model_superframe cut, longint release_cycle,
                             bit by_soft_reset);
      amr_tb_packet        open_packet;
      logic         [31:0] data;
      longint              limit;

      env.clock.wait_until(env.driver.cycle_of(cut.sym[3].start));
      limit = env.clock.cycle + SLOT_CYCLES;
      while (env.clock.cycle < limit && (env.monitor.open == null) == by_soft_reset)
        @(negedge env.vif.clk);
      open_packet = env.monitor.open;
      if ((open_packet == null) == by_soft_reset)
        env.sb.fail($sformatf(
                    "no cycle of the header slot of superframe 1 with %s packet open",
                    by_soft_reset ? "a" : "no"
                    ));
      $display("test: reset at cycle %0d, released at %0d", env.clock.cycle, release_cycle);

      if (by_soft_reset) begin
        env.apb.read(REG_CTRL, data);
        env.sb.truncate_from = env.clock.cycle;
        env.sb.truncate_to   = release_cycle + 2 * SYM_BEATS_MAX + 64;
        env.apb.write(REG_CTRL, data | (32'd1 << CTRL_SOFT_RST));
        env.reset_cycles.push_back(env.clock.cycle);
        env.sb.note_reset(env.clock.cycle);

        // The write completes at the rising edge three cycles after the
        // falling edge on which it is issued
        env.clock.wait_until(release_cycle - 3);
        env.apb.write(REG_CTRL, data & ~(32'd1 << CTRL_SOFT_RST));
        env.check_truncated(open_packet);
        return;
      end

      // The packets before rst_n carry an older superframe count, which the
      // soft-bit calibration would take for the new one
      @(negedge env.vif.clk);
      env.vif.rst_n = 1'b0;
      amr_tb_timing_log::packets.delete();
      env.reset_cycles.push_back(env.clock.cycle);
      env.monitor.cut();
      env.sb.note_reset(env.clock.cycle);
      env.sb.count_base = env.sb.complete_packets();
      env.drop_base = env.sb.expected_drops();
      env.clock.wait_until(release_cycle - 1);
      env.vif.rst_n = 1'b1;
      env.apb.read(REG_ID, data, 1);
      if (data !== ID_VALUE)
        env.sb.fail($sformatf("ID reads 0x%08h in the first cycle after rst_n", data));
      env.configure();
      env.write_limits(32'h0000_1030);
    endtask

    // No packet may carry the data of the superframe whose sync was not
    // reported. A packet is taken as that superframe's when nine in ten of
    // its decided soft bits agree with the bits sent in it.
    static function void nothing_of(amr_tb_env env, int index);
      amr_model_superframe sf = env.sc.stream.sf[index];
      int                  found = 0;
      foreach (amr_tb_timing_log::packets[i]) begin
        amr_tb_llr_packet p = amr_tb_timing_log::packets[i];
        amr_model_symbol  sym;
        int agree = 0, decided = 0;
        if (p.sym_erased || p.truncated || p.modulation != sf.modulation) continue;
        sym = sf.data_symbol(p.data_index);
        if (sym == null) continue;
        foreach (sym.bits[j]) begin
          int v = (j < p.llr.size()) ? p.llr[j] : 0;
          if (v == amr_tb_llr_packet::ERASED || v == 0) continue;
          decided++;
          agree += (v > 0) == (sym.bits[j] == 0);
        end
        if (decided > 0 && agree * 10 >= decided * 9) found++;
      end
      $display("test: %0d packets carry the data of superframe %0d", found, index);
      if (found > 0)
        env.sb.fail($sformatf(
                    "%0d packets of superframe %0d, whose sync came before the DC window was whole",
                    found,
                    index
                    ));
    endfunction
  endclass
endpackage
