// ============================================================================
// amr_tb_env.svh : testbench environment and common test steps
// ============================================================================

class amr_tb_env;
  amr_tb_vif        vif;
  amr_tb_clock      clock;
  amr_tb_driver     driver;
  amr_tb_radio      radio;
  amr_tb_apb        apb;
  amr_tb_monitor    monitor;
  amr_tb_scoreboard sb;
  amr_tb_evm        evm;
  amr_tb_scenario   sc;
  longint unsigned  seed;
  longint           watchdog_cycles;
  int               errors;
  longint           reset_cycles    [$];
  int               drop_base;
  longint           base_cycle           = -1;
  bit               exact_drops          = 1;
  bit               exact_counts         = 1;
  bit               exact_headers        = 1;
  bit               end_disable          = 1;
  logic      [31:0] end_lock_lost;
  ctrl_state_e      end_state            = ST_SEARCH;
  bit               gain_steps           = 0;
  bit               write_gain_levels    = 0;
  logic      [31:0] gain_levels;
  int               holdover_max         = 2;

  function new(amr_tb_vif vif);
    this.vif = vif;
    seed = {$urandom, $urandom};

    // The seed of the stimulus, so that a run of one simulator can be
    // repeated in the other, whose random streams differ
    if ($value$plusargs("ENV_SEED=%d", seed)) $display("env: seed %0d from the command line", seed);
    else $display("env: seed %0d, repeat with +ENV_SEED=%0d", seed, seed);

    clock = new(vif);
    driver = new(vif, clock);
    apb = new(vif);
    apb.clock = clock;
    radio = new(vif, clock, seed ^ 64'h5A5A);
    driver.radio = radio;
    monitor = new(vif, clock, seed ^ 64'hA5A5);
    vif.rst_n = 1'b1;
    vif.adc_rx_i = '0;
    vif.adc_rx_q = '0;
    vif.adc_rx_ovr = '0;
    vif.s_apb_psel = 1'b0;
    vif.s_apb_penable = 1'b0;
    vif.s_apb_pwrite = 1'b0;
    vif.s_apb_paddr = '0;
    vif.s_apb_pwdata = '0;
    vif.s_apb_pstrb = '0;
    vif.s_apb_pprot = '0;
    vif.radio_rx_gain_ack = 1'b0;
    vif.m_axis_tready = 1'b0;
  endfunction

  // ==========================================================================
  // Start and stop
  // ==========================================================================

  task start(amr_tb_scenario sc);
    this.sc = sc;
    sb = new(sc);
    sb.driver = driver;
    evm = new(sc, sb);
    if (sc.rx != null) sc.report();
    watchdog_cycles = sc.cycles() + 40000 + settle_cycles();
    fork
      clock.run();
      radio.run();
      monitor.run();
      pump();
      watchdog();
    join_none
  endtask

  // Packets wait for a model that runs after the stream
  task pump();
    forever begin
      @(negedge vif.clk);
      while (sc.rx != null && monitor.done.size() > 0) sb.check_packet(monitor.done.pop_front());
    end
  endtask

  task watchdog();
    clock.wait_until(watchdog_cycles);
    $display("watchdog: %0d cycles, %0d packets so far", clock.cycle, sb.packets);
    report();
    $fatal(1, "watchdog expired at cycle %0d", clock.cycle);
  endtask

  // ==========================================================================
  // Resets and configuration
  // ==========================================================================

  // The reset falls before the first clock edge, so that the random start
  // state is cleared by the asynchronous reset and not by a clock edge
  task power_on_reset(int cycles = 8);
    #100ps;
    vif.rst_n = 1'b0;
    clock.wait_cycles(cycles);
    vif.rst_n = 1'b1;
  endtask

  // rst_n alone in mid-traffic, then an access in the first cycle after it
  task pulse_rst_n(int cycles = 5);
    logic [31:0] data;
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    reset_cycles.push_back(clock.cycle);
    monitor.cut();
    sb.note_reset(clock.cycle);
    if (sc.rx == null) base_cycle = clock.cycle;
    else begin
      sb.count_base = sb.complete_packets();
      drop_base = sb.expected_drops();
    end
    clock.wait_cycles(cycles);
    vif.rst_n = 1'b1;
    apb.read(REG_ID, data, 1);
    if (data !== ID_VALUE)
      sb.fail($sformatf("ID reads 0x%08h in the first cycle after rst_n", data));
    configure();
  endtask

  // rst_n alone during the data of a superframe, between packets and once
  // the superframe before it has left whole, whatever the latency of the
  // data path
  task rst_n_in_data(int sf_index);
    longint limit;
    clock.wait_until(driver.cycle_of(sc.stream.sf[sf_index].data_symbol(2).start));
    limit = clock.cycle + 3 * SLOT_CYCLES;
    while (clock.cycle < limit && (monitor.open != null || !delivered_whole(sf_index - 1)))
      @(negedge vif.clk);
    $display("test: rst_n at cycle %0d", clock.cycle);
    pulse_rst_n();
  endtask

  // Soft reset while a packet of a superframe is half sent, once the
  // superframe before it has left whole. The packet cut is returned.
  task soft_reset_mid_packet(int sf_index, output amr_tb_packet cut_packet);
    longint limit;
    clock.wait_until(driver.cycle_of(sc.stream.sf[sf_index].data_symbol(1).start));
    limit = clock.cycle + 8 * SLOT_CYCLES;
    while (clock.cycle < limit &&
           (monitor.open == null || monitor.open.data.size() < 8 || !delivered_whole(sf_index - 1)))
      @(negedge vif.clk);
    cut_packet = monitor.open;
    if (cut_packet == null) sb.fail("no packet in flight for the soft reset");
    $display("test: soft reset at cycle %0d", clock.cycle);
    soft_reset();
  endtask

  // The packet open at a soft reset is finished, erased from the reset on
  // and truncated
  function void check_truncated(amr_tb_packet cut_packet);
    axis_user_t user;
    if (cut_packet == null) return;
    user = cut_packet.info(cut_packet.user.size() - 1);
    if (monitor.open == cut_packet || !user.truncated)
      sb.fail($sformatf(
              "packet open at the soft reset ended with %0d beats, truncated %0d",
              cut_packet.data.size(),
              user.truncated
              ));
  endfunction

  // While the model waits for the end of the stream, packets are not yet
  // matched to superframes. A superframe then counts as whole once the
  // last data symbol of it has left, a packet with the last data index
  // that starts after its last data slot was received.
  function bit delivered_whole(int sf_index);
    amr_model_superframe sf;
    if (sc.rx != null) return sb.delivered.exists(sf_index) && sb.delivered[sf_index].size() >= sc.n_data;
    if (sf_index < 0) return 0;
    sf = sc.stream.sf[sf_index];
    foreach (monitor.done[k]) begin
      axis_user_t user = monitor.done[k].info(0);
      if (!user.truncated && int'(user.data_index) == sf.n_data - 1 &&
          monitor.done[k].first_cycle > driver.cycle_of(sf.data_symbol(sf.n_data - 1).start))
        return 1;
    end
    return 0;
  endfunction

  task soft_reset(int cycles = 5);
    logic [31:0] data;
    apb.read(REG_CTRL, data);
    sb.truncate_from = clock.cycle;
    apb.write(REG_CTRL, data | (32'd1 << CTRL_SOFT_RST));
    reset_cycles.push_back(clock.cycle);
    sb.note_reset(clock.cycle);
    clock.wait_cycles(cycles);
    apb.write(REG_CTRL, data & ~(32'd1 << CTRL_SOFT_RST));
    sb.truncate_to = clock.cycle + 2 * SYM_BEATS_MAX + 64;
    apb.read(REG_FRAME, data, 1);
    if (data[10:0] != sc.n_data)
      sb.fail($sformatf("FRAME reads 0x%08h after the soft reset", data));
  endtask

  // N_data of the scenario, every modulation allowed, back-off of 16
  task configure();
    if (sc.n_data > sb.n_data_max) sb.n_data_max = sc.n_data;
    apb.write(
        REG_FRAME,
        32'(sc.n_data) | (32'h3F << FRAME_MOD_MASK) | (32'(sc.rx_cfg.backoff) << FRAME_BACKOFF));
    if (gain_steps) apb.write(REG_COND_GAIN, COND_GAIN_RESET | (32'd1 << COND_GAIN_STEP_ENABLE));
    apb.write(REG_CTRL, 32'd1 << CTRL_ENABLE);
    if (write_gain_levels) apb.write(REG_COND_LEVEL, gain_levels);
  endtask

  // LIMITS as the design takes it. Where a prediction went unconfirmed,
  // the model must have run with the same HOLDOVER_MAX, or it has carried
  // another number of superframes forward than the design.
  task write_limits(logic [31:0] value);
    holdover_max = int'(value[3:0]);
    check_holdover();
    apb.write(SCN_REG_LIMITS, value);
  endtask

  function void check_holdover();
    if (sc.rx == null || sc.unconfirmed() == 0 || sc.rx_cfg.holdover_max == holdover_max) return;
    $fatal(1, "HOLDOVER_MAX is %0d in the design and %0d in the model, which met %0d unconfirmed predictions",
           holdover_max, sc.rx_cfg.holdover_max, sc.unconfirmed());
  endfunction

  // A superframe cut part way by a reset or a far-end restart passes its
  // header but frames fewer data slots than it promises, and the design may
  // number superframes of its own, so drops, framed counts per header and
  // sequence steps are not exact
  function void allow_cut_superframe();
    exact_drops   = 0;
    exact_headers = 0;
    sb.seq_strict = 0;
  endfunction

  // ==========================================================================
  // Counters
  // ==========================================================================

  task dump_counters();
    string        line = "counters:";
    logic  [31:0] value;
    for (int e = 0; e < EVENT_COUNT; e++) begin
      apb.read(count_addr(e), value);
      line = {line, $sformatf(" %0d", value)};
    end
    apb.read(REG_STATUS, value);
    $display("%s, state %0d, sf_seq %0d", line, value[2:0], value[15:8]);
    dump_estimate();
  endtask

  // The design's last estimate beside the model's last one, for diagnosis
  task dump_estimate();
    logic [31:0] eps, beta_re, beta_im, reject;
    amr_model_sf_result last = sc.rx.result[sc.rx.result.size()-1];
    apb.read(REG_EST_EPS, eps);
    apb.read(REG_EST_BETA_RE, beta_re);
    apb.read(REG_EST_BETA_IM, beta_im);
    apb.read(REG_EST_REJECT, reject);
    $display("estimate: design eps_hat %.4f, eps_frac %.4f, beta (%.5f, %.5f), failed checks 0x%02h",
             real'($signed(eps[15:0])) / 4096.0, real'($signed(eps[31:16])) / 4096.0,
             real'($signed(beta_re[17:0])) / 65536.0, real'($signed(beta_im[17:0])) / 65536.0,
             reject[5:0]);
    if (last.est.size() > 0) begin
      amr_model_est e = last.est[last.est.size()-1];
      $display("estimate: model eps_hat %.4f, eps_frac %.4f, beta (%.5f, %.5f), rejected %0d%s",
               e.eps_hat, e.eps_f, e.beta.re, e.beta.im, e.rejected, e.reason);
    end
  endtask

  // Every data symbol leaves once or is counted as dropped. Counters are
  // cleared by rst_n only, so counts are taken from the last rst_n on. Each
  // DATA slot that the schedule creates is delivered or dropped once the
  // receiver has settled. Without a lock lost part way through a superframe,
  // each header that the design checked, passed or failed, frames exactly
  // N_data of them. A failed header beyond the corrupted ones sent also adds
  // N_data drops to the lower bound's margin.
  task check_counters();
    logic [31:0] delivered, dropped, hdr_ok, hdr_fail, rejected;
    int packets;
    int low;
    int extra, high, model_ok;
    longint framed = amr_tb_count_probe::framed;
    if (base_cycle >= 0) begin
      sb.count_base = sb.complete_packets_before(base_cycle);
      drop_base = sb.expected_drops_before(base_cycle);
    end
    packets = sb.complete_packets() - sb.count_base;
    low = sb.expected_drops() - drop_base;
    apb.read(count_addr(EVENT_SYM_DELIVERED), delivered);
    apb.read(count_addr(EVENT_SYM_DROPPED), dropped);
    apb.read(count_addr(EVENT_HDR_OK), hdr_ok);
    apb.read(count_addr(EVENT_HDR_FAIL), hdr_fail);
    apb.read(count_addr(EVENT_EST_REJECTED), rejected);
    model_ok = sb.headers_passed();

    // A lock lost by the EVM-loss rule abandons the rest of its superframe's
    // slots, which are never framed
    if (sc.rx.lock_losses > 0) begin
      exact_drops   = 0;
      exact_headers = 0;
    end
    $display(
        "counters: delivered %0d, dropped %0d, framed %0d, headers passed %0d, failed %0d, rejected estimates %0d",
        delivered, dropped, framed, hdr_ok, hdr_fail, rejected);
    dump_counters();

    if (delivered != packets)
      sb.fail($sformatf(
              "delivered counter %0d, %0d whole packets seen since rst_n", delivered, packets));

    // Exact counts
    if (exact_counts && longint'(delivered) + longint'(dropped) != framed)
      sb.fail($sformatf(
              "delivered %0d plus dropped %0d is not the %0d data slots framed since rst_n",
              delivered,
              dropped,
              framed
              ));
    if (exact_headers && framed != longint'(sc.n_data) * (hdr_ok + hdr_fail))
      sb.fail($sformatf(
              "%0d data slots framed, not N_data times the %0d checked headers",
              framed,
              hdr_ok + hdr_fail
              ));
    if (exact_headers && reset_cycles.size() == 0 && int'(hdr_ok) != model_ok)
      sb.fail($sformatf("%0d headers passed, %0d superframes sent with a header that the model passes",
                        hdr_ok, model_ok));

    // Lower bound from the drops the scenario forces
    extra = (int'(hdr_fail) > sb.corrupt_headers()) ? int'(hdr_fail) - sb.corrupt_headers() : 0;
    high  = low + extra * sc.n_data;
    if (dropped < low || (exact_drops && dropped > high))
      sb.fail($sformatf(
              "dropped counter %0d, expected %0d to %0d since rst_n",
              dropped,
              low,
              exact_drops ? high : -1
              ));
  endtask

  // Longest wait for the receiver to fall back to SEARCH after the stimulus,
  // through holdover and the loss of lock
  function longint settle_cycles();
    longint slots = 5 + sc.n_data + 2 * ((sc.n_data - 1) / MID_PERIOD);
    return (holdover_max + 2) * slots * SLOT_CYCLES + 8000;
  endfunction

  // Wait until the receiver is back in SEARCH and its output has gone quiet,
  // so that no framed symbol is still on its way
  task settle();
    logic [31:0] status;
    longint      limit = clock.cycle + settle_cycles();
    forever begin
      apb.read(REG_STATUS, status);
      if (status[2:0] == ST_SEARCH) break;
      if (clock.cycle >= limit) begin
        sb.fail($sformatf("receiver not back in SEARCH %0d cycles after the stimulus, state %0d",
                          settle_cycles(), status[2:0]));
        break;
      end
      clock.wait_cycles(SLOT_CYCLES);
    end
    quiet_output();
  endtask

  // ==========================================================================
  // Stimulus and end of test
  // ==========================================================================

  // The receiver is disabled 1,008 cycles after the last superframe ends.
  // By then the delayed side has started the last data slot and taken any
  // set armed for it, and the superframe that holdover would carry forward
  // on the idle tail has no header slot yet. That superframe would fail its
  // header and lose lock on pilot EVM part way, and the counters would then
  // depend on where the test ends.
  task play();
    fork
      driver.play(sc.stream);
      if (end_disable) disable_at_end();
    join
    if (sc.rx == null) begin
      record_radio();
      sc.run_model();
      sc.report();
      check_holdover();
    end
  endtask

  // Steps, requests and resets go to the model in stream samples. A step
  // lands on the beat sampled with its acknowledge, and a request returns
  // the exponent to 0 from the beat sampled in the cycle before it is seen.
  function void record_radio();
    amr_model_stream st = sc.stream;
    st.step_at.delete();
    st.step_down.delete();
    st.request_at.delete();
    st.reset_at.delete();
    if (radio.apply_steps)
      foreach (radio.step_cycle[k]) begin
        st.step_at.push_back(driver.sample_at(radio.step_cycle[k]));
        st.step_down.push_back(radio.step_down[k]);
      end
    foreach (radio.request_cycle[r]) st.request_at.push_back(driver.sample_at(radio.request_cycle[r]));
    foreach (reset_cycles[c]) st.reset_at.push_back(driver.sample_at(reset_cycles[c] + 1));
  endfunction

  // Gain steps applied to the signal. The scenario must have been built
  // with its model run after the stream.
  function void close_gain_loop();
    if (!sc.model_after_play) $fatal(1, "gain loop closed on a model that ran ahead of the stream");
    radio.apply_steps = 1;
  endfunction

  // Returns once the first sample has been driven
  task play_in_background();
    fork
      play();
    join_none
    wait (driver.start_cycle >= 0);
  endtask

  // Disabling a locked receiver counts one LOCK_LOST, so the state and the
  // count just before are kept for tests that check that counter
  task disable_at_end();
    logic [31:0] status;
    wait (driver.start_cycle >= 0);
    clock.wait_until(driver.cycle_of(sc.disable_sample()));
    apb.read(count_addr(EVENT_LOCK_LOST), end_lock_lost);
    apb.read(REG_STATUS, status);
    end_state = ctrl_state_e'(status[2:0]);
    apb.write(REG_CTRL, 32'd0);
  endtask

  task quiet_output(longint quiet = 3000);
    longint limit = clock.cycle + 30000;
    while (clock.cycle < limit && (vif.m_axis_tvalid === 1'b1 || clock.cycle - monitor.last_beat_cycle < quiet))
      @(negedge vif.clk);
    clock.wait_cycles(2);
    while (monitor.done.size() > 0) sb.check_packet(monitor.done.pop_front());
  endtask

  // Wait until the output has been quiet for a while and the receiver has
  // settled, then check the counters
  task drain(longint quiet = 3000);
    quiet_output(quiet);
    settle();
    check_counters();
  endtask

  // No gain step may start inside the training, CE or header slots of a
  // superframe that the design acquired
  function void gain_window_check();
    foreach (sc.stream.sf[i]) begin
      longint from, to;
      if (!sb.delivered.exists(i)) continue;
      from = driver.cycle_of(sc.stream.sf[i].sym[1].start) + 64;
      to   = driver.cycle_of(sc.stream.sf[i].sym[4].start) - 1;
      foreach (radio.request_cycle[r])
      if (radio.request_cycle[r] >= from && radio.request_cycle[r] <= to)
        sb.fail($sformatf(
                "gain step requested at cycle %0d inside the training, CE or header slots of superframe %0d",
                radio.request_cycle[r],
                i
                ));
    end
  endfunction

  // The equalizer's descriptors count superframes from the last reset, so the
  // figures are formed only in runs without one
  function void evm_report();
    if (reset_cycles.size() > 0) return;
    if (evm.groups.size() == 0) evm.add_group("all superframes", 0, sc.stream.sf.size() - 1);
    evm.collect();
    evm.report();
  endfunction

  function void report();
    $display("summary: %0d cycles, %0d beats, %0d packets, %0d gain steps, %0d scoreboard errors",
             clock.cycle, monitor.beats, sb.packets, radio.request_cycle.size(), sb.errors);
    foreach (sb.cases[i]) $display("  case: %s", sb.cases[i]);
  endfunction

  function void finish();
    while (monitor.done.size() > 0) sb.check_packet(monitor.done.pop_front());
    if (monitor.open != null)
      sb.fail($sformatf("packet open at the end with %0d beats", monitor.open.data.size()));
    gain_window_check();
    sb.final_check();
    evm_report();
    report();
    errors = sb.errors + apb.errors + radio.errors;
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  endfunction
endclass
