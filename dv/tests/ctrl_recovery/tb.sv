// ============================================================================
// tb.sv : frame-controller recovery from lost and shifted timing
// ============================================================================

module tb;
  import amr_pkg::*;
  import ctrl_env_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 200_000;

  `include "amr_ctrl_tb_harness.svh"

  // Test environment
  ctrl_env env;
  localparam int unsigned N_DATA = 3;
  localparam int unsigned SF_CYCLES = 288 * (5 + N_DATA);
  localparam longint SF_SAMPLES = 8 * SF_CYCLES;

  longint                     now = 0;
  int                         errors = 0;
  int                         eq_loss_run = 0;
  bit                         eq_send = 0;
  bit                         eq_loss = 0;
  bit                         eq_none = 0;
  logic signed [         1:0] eq_slip = 0;
  int                         eq_sf_age = 0;

  // A data symbol's EVM result waits for its header's verdict, so the EVM
  // results are sent for the superframe of the latest passing header.
  bit                         eq_judged = 0;
  bit          [SF_SEQ_W-1:0] passed_sf = '0;
  int                         eq_epoch = 0;
  bit                         ch_send = 0;
  logic signed [         1:0] ch_slip = 0;
  int                         ch_epoch = 0;
  int                         sym_drops = 0;
  longint                     det_cycles      [$];
  longint                     arm_pass_cycles [$];
  longint                     hdr_ok_cycles   [$];
  longint                     watchdog_cycles [$];
  longint                     lock_lost_cycles[$];

  typedef struct {
    longint cycle;
    ctrl_state_e state;
  } state_change_t;
  state_change_t trace[$];

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  task automatic start_scenario(string name, int holdover_max = 2, int watchdog = 500_000);
    eq_judged = 0;
    $display("---- %s", name);
    reset_with_cfg(N_DATA, 16, holdover_max, 5, watchdog);
    env = new(vif);
    now = vif.cycle;
    trace.delete();
    det_cycles.delete();
    arm_pass_cycles.delete();
    hdr_ok_cycles.delete();
    watchdog_cycles.delete();
    lock_lost_cycles.delete();
    sym_drops = 0;
    trace.push_back('{now, vif.state});
  endtask

  // One cycle: record, drive, then advance to the next falling edge
  task automatic step();
    if (vif.cycle != CYCLE_W'(now)) fail($sformatf("timebase %0d at %0d", vif.cycle, now));
    env.now = now;
    env.monitor();
    if (vif.state != trace[$].state) trace.push_back('{now, vif.state});
    if (vif.det_valid) det_cycles.push_back(now);
    if (vif.corr_arm && !vif.corr_keep) arm_pass_cycles.push_back(now);
    if (vif.ev_hdr_ok) hdr_ok_cycles.push_back(now);
    if (vif.ev_watchdog) watchdog_cycles.push_back(now);
    if (vif.ev_lock_lost) lock_lost_cycles.push_back(now);
    if (vif.ev_sym_dropped) sym_drops++;
    env.drive();
    vif.eq_valid = eq_send;
    vif.eq_status = '0;
    vif.eq_status.desc.slot_type = SLOT_DATA;
    vif.eq_status.evm_loss = eq_loss;
    vif.eq_status.evm_none = eq_none;
    vif.eq_status.slip = eq_slip;
    // Status of a symbol of the current superframe, or an older one
    vif.eq_status.desc.sf_seq = eq_judged ? passed_sf : vif.sf_seq - SF_SEQ_W'(eq_sf_age);
    if (vif.verdict_valid && vif.verdict.ok) passed_sf = vif.verdict.sf_seq;
    vif.eq_status.desc.epoch = EPOCH_W'(eq_epoch);
    vif.ch_valid = ch_send;
    vif.ch_status = '0;
    vif.ch_status.slip = ch_slip;
    vif.ch_status.desc.sf_seq = vif.sf_seq;
    vif.ch_status.desc.epoch = EPOCH_W'(ch_epoch);
    ch_send = 0;
    ch_slip = 0;
    eq_send = 0;
    eq_loss = 0;
    eq_none = 0;
    eq_slip = 0;
    @(negedge clk);
    now++;
  endtask

  task automatic run_to(longint cycle);
    while (now < cycle) step();
  endtask

  function automatic longint first_state_cycle(ctrl_state_e s, longint after = 0);
    foreach (trace[i]) if (trace[i].state == s && trace[i].cycle >= after) return trace[i].cycle;
    return -1;
  endfunction

  function automatic int count_state(ctrl_state_e s);
    int n = 0;
    foreach (trace[i]) if (trace[i].state == s) n++;
    return n;
  endfunction

  // Markers of one superframe from the layout
  function automatic void expect_sf(longint e, int sf_seq, ref marker_t m[$]);
    slot_t slots[$];
    void'(superframe_slots(e, N_DATA, slots));
    expected_for(slots, 16, sf_seq, N_DATA, 6'h3F, m);
  endfunction

  function automatic void check_sf_markers(int sf_seq, marker_t expected[$], string label);
    marker_t seen[$];
    foreach (env.markers[i])
    if (env.markers[i].desc.sf_seq == sf_seq) seen.push_back(env.markers[i]);
    if (seen.size() != expected.size()) begin
      fail($sformatf(
           "%s: %0d markers of superframe %0d, expected %0d",
           label,
           seen.size(),
           sf_seq,
           expected.size()
           ));
      return;
    end
    // The slot count and the lock_first bit are checked by the timing tests.
    foreach (seen[i]) begin
      expected[i].desc.slot_num   = seen[i].desc.slot_num;
      expected[i].desc.lock_first = seen[i].desc.lock_first;
      if (seen[i].stamp != (expected[i].stamp & 16'hFFFF) || seen[i].phase != expected[i].phase
          || seen[i].desc != expected[i].desc) begin
        fail($sformatf(
             "%s: marker %0d of superframe %0d is %0d/%0d %p, expected %0d/%0d %p",
             label,
             i,
             sf_seq,
             seen[i].stamp,
             seen[i].phase,
             seen[i].desc,
             expected[i].stamp & 16'hFFFF,
             expected[i].phase,
             expected[i].desc
             ));
        return;
      end
    end
  endfunction

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  // A rejected first estimate returns to SEARCH; the next preamble is taken
  task automatic rejected_first();
    longint e0 = 8 * 200 + 3;
    longint reply;
    longint search_at;
    start_scenario("rejected first estimate");
    env.add_sync(e0, 30, 100);
    env.add_sync(e0 + SF_SAMPLES, 20, 100);
    env.add_sync(e0 + 2 * SF_SAMPLES, 20, 100);
    env.add_sync(e0 + 3 * SF_SAMPLES, 20, 100);
    env.reject_q.push_back(1);
    run_to(floor_div8(e0) + 2 * SF_CYCLES + 3000);
    reply = -1;
    search_at = first_state_cycle(ST_SEARCH, floor_div8(e0) + 60);
    if (env.keeps != 1 || env.lock_losts != 1) begin
      fail($sformatf("keeps %0d, locks lost %0d", env.keeps, env.lock_losts));
    end
    if (lock_lost_cycles.size() == 0 || search_at < 0 || search_at - lock_lost_cycles[0] > 16) begin
      fail("no bounded return to SEARCH after the rejected estimate");
    end
    foreach (env.marker_issue_cycle[i]) begin
      if (env.marker_issue_cycle[i] > search_at && env.markers[i].desc.sf_seq == 0) begin
        fail("marker of the abandoned superframe issued after SEARCH");
      end
    end
    if (vif.state != ST_TRACK || env.hdr_oks == 0) begin
      fail($sformatf("second preamble not acquired, state %s", vif.state.name()));
    end
  endtask

  // A missing sync enters HOLDOVER, and after holdover_max more LOST, SEARCH
  task automatic holdover();
    longint e0 = 8 * 300 + 5;
    longint miss;
    longint lost;
    marker_t expected[$];
    start_scenario("holdover", 2);
    env.add_sync(e0, 40, -50);
    env.add_sync(e0 + SF_SAMPLES, 40, -50);
    run_to(floor_div8(e0) + 6 * SF_CYCLES);
    miss = first_state_cycle(ST_HOLDOVER);
    lost = first_state_cycle(ST_LOST);
    if (miss < 0 || miss > floor_div8(e0) + 2 * SF_CYCLES + 108)
      fail($sformatf("HOLDOVER at %0d", miss));
    if (lost < 0 || lost != miss + 2 * SF_CYCLES)
      fail($sformatf("LOST at %0d, HOLDOVER at %0d", lost, miss));
    if (first_state_cycle(ST_SEARCH, lost) != lost + 1) fail("no SEARCH after LOST");
    // Timing is carried forward through the holdover
    expect_sf(e0 + 2 * SF_SAMPLES, 2, expected);
    check_sf_markers(2, expected, "holdover");
  endtask

  // One missing sync enters HOLDOVER, the next confirmed one returns to TRACK
  task automatic holdover_return();
    longint e0 = 8 * 310 + 6;
    longint back;
    marker_t expected[$];
    start_scenario("holdover and return");
    env.add_sync(e0, 30, 0);
    env.add_sync(e0 + SF_SAMPLES, 30, 0);
    env.add_sync(e0 + 3 * SF_SAMPLES, 30, 0);
    env.add_sync(e0 + 4 * SF_SAMPLES, 30, 0);
    run_to(floor_div8(e0) + 4 * SF_CYCLES + 500);
    back = first_state_cycle(ST_TRACK, first_state_cycle(ST_HOLDOVER));
    if (first_state_cycle(
            ST_HOLDOVER
        ) < 0 || back < 0 || back > floor_div8(
            e0
        ) + 3 * SF_CYCLES + 100) begin
      fail("no return from HOLDOVER to TRACK");
    end
    expect_sf(e0 + 3 * SF_SAMPLES, 3, expected);
    check_sf_markers(3, expected, "after holdover");
    if (env.lock_losts != 0 || vif.state != ST_TRACK) fail("lock lost in a short holdover");
  endtask

  // N_DATA of 0 acts as 1, and one above 1,024 as 1,024
  task automatic n_data_limits();
    longint e0 = 8 * 320 + 1;
    marker_t expected[$];
    marker_t seen[$];
    start_scenario("N_DATA limits");
    vif.cfg.n_data = '0;
    env.add_sync(e0, 30, 0);
    env.add_sync(e0 + 6 * 2304, 30, 0);
    run_to(floor_div8(e0) + 100);
    vif.cfg.n_data = 11'd2000;
    run_to(floor_div8(e0) + 6 * 288 + 6 * 288);
    begin
      slot_t slots[$];
      void'(superframe_slots(e0, 1, slots));
      expected_for(slots, 16, 0, 1, 6'h3F, expected);
      check_sf_markers(0, expected, "N_DATA 0");
    end
    foreach (env.markers[i]) if (env.markers[i].desc.sf_seq == 1) seen.push_back(env.markers[i]);
    if (seen.size() < 4) fail("no markers for N_DATA above the limit");
    foreach (seen[i]) if (seen[i].desc.cfg_n_data != 11'd1024) fail("N_DATA not limited to 1,024");
  endtask

  // A sync within one prefix of its prediction re-times its superframe
  task automatic prefix_off(int sign);
    longint e0 = 8 * 250 + 1;
    longint e2;
    int offset;
    marker_t expected[$];
    start_scenario("sync one prefix off");
    offset = sign * int'($urandom_range(3, 256));
    e2 = e0 + 2 * SF_SAMPLES + offset;
    env.add_sync(e0, 25, 0);
    env.add_sync(e0 + SF_SAMPLES, 25, 0);
    env.add_sync(e2, $urandom_range(8, 48), 0);
    env.add_sync(e2 + SF_SAMPLES, 25, 0);
    env.add_sync(e2 + 2 * SF_SAMPLES, 25, 0);
    env.add_sync(e2 + 3 * SF_SAMPLES, 25, 0);
    run_to(floor_div8(e2) + SF_CYCLES + 3000);
    expect_sf(e2, 2, expected);
    check_sf_markers(2, expected, $sformatf("offset %0d", offset));
    expected.delete();
    expect_sf(e2 + SF_SAMPLES, 3, expected);
    check_sf_markers(3, expected, $sformatf("offset %0d", offset));
    if (env.lock_losts != 0 || vif.state != ST_TRACK || count_state(ST_HOLDOVER) != 0) begin
      fail($sformatf(
           "offset %0d: locks lost %0d, state %s", offset, env.lock_losts, vif.state.name()));
    end
  endtask

  // A sync far from the prediction with a passing estimate drops lock
  task automatic far_sync();
    longint e0 = 8 * 260 + 6;
    longint ef;
    marker_t expected[$];
    marker_t old_seen[$];
    start_scenario("far-off sync");
    ef = e0 + SF_SAMPLES + 4 * 2304 + $urandom_range(300, 1500);
    env.add_sync(e0, 25, 0);
    env.add_sync(e0 + SF_SAMPLES, 25, 0);
    env.add_sync(ef, 30, 0);
    env.add_sync(ef + SF_SAMPLES, 30, 0);
    env.add_sync(ef + 2 * SF_SAMPLES, 30, 0);
    env.add_sync(ef + 3 * SF_SAMPLES, 30, 0);
    env.add_sync(ef + 4 * SF_SAMPLES, 30, 0);
    run_to(floor_div8(ef) + 2 * SF_CYCLES + 3000);
    if (env.lock_losts != 1 || lock_lost_cycles.size() != 1) fail("lock not dropped once");
    else if (first_state_cycle(ST_ACQUIRE, lock_lost_cycles[0]) < 0)
      fail("no ACQUIRE after the drop");
    if (vif.state != ST_TRACK) fail($sformatf("state %s after the far sync", vif.state.name()));
    expect_sf(ef, 2, expected);
    check_sf_markers(2, expected, "far sync");
    foreach (env.markers[i])
      if (env.markers[i].desc.sf_seq == 1) old_seen.push_back(env.markers[i]);
    foreach (old_seen[i]) begin
      if (signed'(16'(old_seen[i].stamp - floor_div8(ef - 16))) >= 0) begin
        fail("an old marker overtook the new pair");
      end
    end
  endtask

  // Pilot EVM over the loss threshold for evm_loss_count symbols in a row
  task automatic evm_loss();
    longint e0 = 8 * 210;
    longint t;
    start_scenario("EVM loss");
    eq_judged = 1;
    for (int k = 0; k < 6; k++) env.add_sync(e0 + k * SF_SAMPLES, 20, 0);
    // Inside the next sync slot, before that sync is confirmed
    run_to(floor_div8(e0) + 2 * SF_CYCLES - 250);
    if (vif.state != ST_TRACK) fail("not tracking before the EVM test");
    // Four losses, a good symbol, then five losses
    for (int i = 0; i < 10; i++) begin
      eq_send = 1;
      eq_loss = i != 4;
      step();
      repeat (20) step();
      if (i < 9 && vif.state != ST_TRACK) fail($sformatf("lock lost after %0d symbols", i + 1));
    end
    t = now;
    run_to(now + 5);
    if (env.lock_losts != 1 || first_state_cycle(ST_SEARCH, t - 22) < 0)
      fail("EVM loss did not return to SEARCH");
  endtask

  // The same run completed by results of the previous superframe after the
  // next sync was confirmed. That superframe is kept as an acquisition, its
  // header returns the state to TRACK, and its DATA slots are all framed.
  task automatic evm_loss_late();
    longint e0 = 8 * 210;
    longint t;
    int     data_seen;
    start_scenario("late EVM loss");
    eq_judged = 1;
    for (int k = 0; k < 6; k++) env.add_sync(e0 + k * SF_SAMPLES, 20, 0);
    run_to(floor_div8(e0) + 2 * SF_CYCLES + 100);
    if (vif.state != ST_TRACK) fail("not tracking before the late EVM test");
    for (int i = 0; i < 5; i++) begin
      eq_send = 1;
      eq_loss = 1;
      step();
    end
    t = now;
    run_to(now + 2 * SF_CYCLES);
    if (env.lock_losts != 1) fail("late EVM loss did not give up the lock");
    if (first_state_cycle(ST_SEARCH, t - 10) >= 0 || first_state_cycle(ST_LOST, t - 10) >= 0)
      fail("late EVM loss passed through LOST or SEARCH");
    if (first_state_cycle(ST_ACQUIRE, t - 10) < 0 || vif.state != ST_TRACK)
      fail($sformatf("late EVM loss not acquired on the next superframe, state %s",
                     vif.state.name()));
    data_seen = 0;
    foreach (env.markers[i]) begin
      if (env.markers[i].desc.sf_seq == 2 && env.markers[i].desc.slot_type == SLOT_DATA)
        data_seen++;
    end
    if (data_seen != N_DATA || sym_drops != 0)
      fail($sformatf("%0d DATA markers of the kept superframe and %0d drops, expected %0d and 0",
                     data_seen, sym_drops, N_DATA));
  endtask

  // EVM results around a failed header. The results of its superframe
  // neither count nor restart the count, nor does a symbol without an EVM
  // of its own, and a result sent before its own header's verdict waits
  // for it.
  task automatic evm_failed_header();
    longint                e0 = 8 * 230;
    longint                limit;
    longint                verdict_at;
    int                    oks;
    bit     [SF_SEQ_W-1:0] failed_sf;
    start_scenario("EVM results around a failed header");
    eq_judged = 1;
    for (int k = 0; k < 6; k++) env.add_sync(e0 + k * SF_SAMPLES, 20, 0);
    env.hdr_corrupt_q = '{0, 0, 1};
    limit = now + 4 * SF_CYCLES;
    while (env.hdr_fails == 0 && now < limit) step();
    if (env.hdr_fails != 1 || vif.state != ST_TRACK) fail("no failed header while tracking");
    failed_sf = passed_sf + 1'b1;
    for (int i = 0; i < 4; i++) begin
      eq_send = 1;
      eq_loss = 1;
      step();
    end
    for (int i = 0; i < 3; i++) begin
      eq_send   = 1;
      eq_loss   = i != 1;
      eq_judged = 0;
      eq_sf_age = int'(vif.sf_seq - failed_sf);
      step();
    end
    eq_sf_age = 0;
    run_to(now + 10);
    if (env.lock_losts != 0) fail("EVM results of a failed header counted");

    // A symbol without an EVM of its own does not restart the count
    eq_send = 1;
    eq_none = 1;
    step();

    // The next header passes later, and its result waits for it
    oks = env.hdr_oks;
    eq_send = 1;
    eq_loss = 1;
    eq_sf_age = int'(vif.sf_seq - failed_sf - 1'b1);
    step();
    eq_sf_age = 0;
    eq_judged = 1;
    limit = now + 2 * SF_CYCLES;
    while (env.hdr_oks == oks && env.lock_losts == 0 && now < limit) step();
    verdict_at = now;
    if (env.lock_losts != 0 && env.hdr_oks == oks) fail("EVM result applied before its verdict");
    run_to(now + 5);
    if (env.hdr_oks == oks) fail("no passing header after the failed one");
    // The verdict comes after the next sync was confirmed, so the run ends
    // late and enters ACQUIRE rather than SEARCH
    if (env.lock_losts != 1 || lock_lost_cycles.size() != 1 || lock_lost_cycles[0] < verdict_at)
      fail("a waiting EVM result was not applied at its header's verdict");
  endtask

  // Watchdog expiry without progress
  task automatic watchdog();
    longint e0 = 8 * 220 + 2;
    longint last_progress;
    start_scenario("watchdog", 15, 1500);
    env.add_sync(e0, 20, 0);
    run_to(floor_div8(e0) + 8 * SF_CYCLES);
    if (watchdog_cycles.size() != 1) begin
      fail($sformatf("%0d watchdog events", watchdog_cycles.size()));
      return;
    end
    last_progress = 0;
    foreach (det_cycles[i]) if (det_cycles[i] < watchdog_cycles[0]) last_progress = det_cycles[i];
    foreach (arm_pass_cycles[i])
      if (arm_pass_cycles[i] < watchdog_cycles[0] && arm_pass_cycles[i] > last_progress)
        last_progress = arm_pass_cycles[i];
    foreach (hdr_ok_cycles[i])
      if (hdr_ok_cycles[i] < watchdog_cycles[0] && hdr_ok_cycles[i] > last_progress)
        last_progress = hdr_ok_cycles[i];
    if (watchdog_cycles[0] - last_progress < 1500 || watchdog_cycles[0] - last_progress > 1505) begin
      fail($sformatf(
           "watchdog %0d cycles after the last progress", watchdog_cycles[0] - last_progress));
    end
    if (first_state_cycle(ST_SEARCH, watchdog_cycles[0] - 2) < 0)
      fail("watchdog did not return to SEARCH");
  endtask

  // Reset in mid-traffic, and a sync reported in the first cycle after it
  task automatic reset_mid_traffic();
    longint e0 = 8 * 240 + 4;
    longint e_new;
    marker_t expected[$];
    start_scenario("reset in mid-traffic");
    for (int k = 0; k < 3; k++) env.add_sync(e0 + k * SF_SAMPLES, 20, 0);
    run_to(floor_div8(e0) + SF_CYCLES + $urandom_range(0, SF_CYCLES));
    vif.rst_n = 1'b0;
    repeat (2) @(negedge clk);
    if (vif.state != ST_SEARCH || vif.slot_start || vif.est_start) fail("outputs active in reset");
    vif.rst_n = 1'b1;
    env = new(vif);
    trace.delete();
    now = vif.cycle;
    trace.push_back('{now, vif.state});
    // The counter restarts at zero, so this sync's stamp wraps below it
    e_new = now * 8 - 8 * 30 + 5;
    env.add_sync(e_new, 30, 0);
    for (int k = 1; k < 5; k++) env.add_sync(e_new + k * SF_SAMPLES, 30, 0);
    if (env.sync_q[0].report_cycle != now) fail("sync not placed in the first cycle");
    run_to(now + 2 * SF_CYCLES + 2500);
    expect_sf(e_new, 0, expected);
    check_sf_markers(0, expected, "after reset");
    if (vif.state != ST_TRACK) fail($sformatf("state %s after reset", vif.state.name()));
  endtask

  // Header failures in a row lose lock. A verdict that completes the count
  // before the next sync is confirmed returns to SEARCH. One that arrives
  // after it keeps that superframe as an acquisition, with every DATA slot
  // framed and none dropped.
  task automatic header_failures(bit late);
    longint e0 = 8 * 230 + 7;
    longint search_at;
    int     data_seen;
    start_scenario(late ? "header failures, late verdict" : "header failures");

    // Verdicts 600 cycles after the HDR marker come inside the last data
    // slot, and the default 1,800 after the next sync was confirmed
    if (!late) env.hdr_delay = 600;
    for (int k = 0; k < 9; k++) env.add_sync(e0 + k * SF_SAMPLES, 20, 0);
    env.hdr_corrupt_q = '{0, 1, 1, 0, 1, 1, 1};
    run_to(floor_div8(e0) + 7 * SF_CYCLES + 3500);
    if (env.hdr_fails != 5 || env.lock_losts != 1 || lock_lost_cycles.size() != 1) begin
      fail($sformatf("header fails %0d, locks lost %0d", env.hdr_fails, env.lock_losts));
      return;
    end
    if (vif.state != ST_TRACK) fail($sformatf("state %s after the failures", vif.state.name()));

    search_at = first_state_cycle(ST_SEARCH, floor_div8(e0));
    if (!late) begin
      if (search_at < 0 || search_at > lock_lost_cycles[0] + 16)
        fail("header failures did not return to SEARCH");
      return;
    end

    if (search_at >= 0 || first_state_cycle(ST_LOST, floor_div8(e0)) >= 0)
      fail("late header failures passed through LOST or SEARCH");
    if (first_state_cycle(ST_ACQUIRE, lock_lost_cycles[0] - 2) < 0)
      fail("late header failures not acquired on the next superframe");
    data_seen = 0;
    foreach (env.markers[i]) begin
      if (env.markers[i].desc.sf_seq == 7 && env.markers[i].desc.slot_type == SLOT_DATA)
        data_seen++;
    end
    if (data_seen != N_DATA || sym_drops != 0)
      fail($sformatf("%0d DATA markers of the kept superframe and %0d drops, expected %0d and 0",
                     data_seen, sym_drops, N_DATA));
  endtask

  // A rejected estimate while tracking keeps the lock and the older set
  task automatic rejected_in_track();
    longint e0 = 8 * 290 + 1;
    start_scenario("rejected estimate while tracking");
    for (int k = 0; k < 4; k++) env.add_sync(e0 + k * SF_SAMPLES, 20, 0);
    env.reject_q = '{0, 0, 1, 0};
    run_to(floor_div8(e0) + 4 * SF_CYCLES - 200);
    if (env.keeps != 1 || env.arms != 4) fail($sformatf("%0d arms, %0d kept", env.arms, env.keeps));
    if (env.lock_losts != 0 || vif.state != ST_TRACK) fail("lock lost on a rejected estimate");
  endtask

  // A preamble reported while the state passes through LOST is acquired
  task automatic sync_during_loss(int lag);
    longint e0 = 8 * 300 + 3;
    longint t;
    longint e_new;
    start_scenario($sformatf("sync %0d cycles after an EVM loss", lag));
    eq_judged = 1;
    for (int k = 0; k < 3; k++) env.add_sync(e0 + k * SF_SAMPLES, 20, 0);
    // Inside the next sync slot, before that sync is confirmed
    run_to(floor_div8(e0) + 2 * SF_CYCLES - 200);
    if (vif.state != ST_TRACK) fail("not tracking before the loss");
    for (int i = 0; i < 4; i++) begin
      eq_send = 1;
      eq_loss = 1;
      step();
    end
    t = now;
    // The fifth loss is sent in cycle t, the sync reported in cycle t + lag
    e_new = 8 * (t + lag - 24) + 5;
    env.sync_q.delete();
    env.add_sync(e_new, 24, 0);
    env.add_sync(e_new + SF_SAMPLES, 24, 0);
    env.add_sync(e_new + 2 * SF_SAMPLES, 24, 0);
    eq_send = 1;
    eq_loss = 1;
    run_to(floor_div8(e_new) + 2 * SF_CYCLES + 500);
    if (env.lock_losts != 1 || first_state_cycle(ST_SEARCH, t) < 0) fail("no return to SEARCH");
    if (first_state_cycle(ST_ACQUIRE, t) < 0 || vif.state != ST_TRACK) begin
      fail($sformatf("sync during the loss not acquired, state %s", vif.state.name()));
    end
  endtask

  // Syncs two samples off keep the predicted timing, three samples re-time
  task automatic tolerance();
    longint e0 = 8 * 280 + 2;
    longint e4;
    marker_t expected[$];
    start_scenario("confirmation tolerance");
    env.add_sync(e0, 25, 0);
    env.add_sync(e0 + SF_SAMPLES + 2, 25, 0);
    env.add_sync(e0 + 2 * SF_SAMPLES - 2, 25, 0);
    e4 = e0 + 3 * SF_SAMPLES + 3;
    env.add_sync(e4, 25, 0);
    env.add_sync(e4 + SF_SAMPLES, 25, 0);
    run_to(floor_div8(e4) + SF_CYCLES + 2000);
    for (int k = 1; k < 3; k++) begin
      expected.delete();
      expect_sf(e0 + k * SF_SAMPLES, k, expected);
      check_sf_markers(k, expected, "within two samples");
    end
    expected.delete();
    expect_sf(e4, 3, expected);
    check_sf_markers(3, expected, "three samples off");
    if (env.lock_losts != 0 || count_state(ST_HOLDOVER) != 0)
      fail("lock disturbed by small offsets");
  endtask

  // A one-sample slip moves the next SYNC, HDR or DATA slot and the timebase.
  // The slots created while it waits are erased, and the move starts a new
  // epoch.
  task automatic slip(bit in_pair);
    longint e0 = 8 * 270 + 7;
    longint report;
    longint shift_from;
    marker_t expected[$];
    marker_t seen[$];
    start_scenario(in_pair ? "slip inside a pair" : "slip");
    env.add_sync(e0, 20, 0);
    env.add_sync(e0 + SF_SAMPLES, 20, 0);
    env.add_sync(e0 + 2 * SF_SAMPLES + 1, 20, 0);
    env.add_sync(e0 + 3 * SF_SAMPLES + 1, 20, 0);
    if (in_pair) report = floor_div8(e0) + SF_CYCLES + $urandom_range(0, 280);
    else report = floor_div8(e0) + SF_CYCLES + $urandom_range(0, SF_CYCLES - 300);
    run_to(report);
    eq_send = 1;
    eq_slip = 2'sd1;
    step();
    run_to(floor_div8(e0) + 4 * SF_CYCLES);
    if (env.slips != 1) fail($sformatf("%0d slips taken", env.slips));
    // Slots created from the cycle after the report
    expect_sf(e0 + SF_SAMPLES, 1, expected);
    shift_from = -1;
    foreach (expected[i]) begin
      longint p = 8 * expected[i].stamp + expected[i].phase + 16;
      if (shift_from < 0 && floor_div8(p) >= report + 1) begin
        if (expected[i].desc.slot_type inside {SLOT_PAIR, SLOT_PAIR2, SLOT_CE}) begin
          expected[i].desc.erase = 1;
        end else begin
          shift_from = i;
        end
      end
      if (shift_from >= 0) begin
        longint start = p + 1 - 16;
        expected[i].stamp = floor_div8(start);
        expected[i].phase = int'(start - 8 * floor_div8(start));
        expected[i].desc.epoch = 2'd1;
        expected[i].desc.win_offset = 8'sd1;
      end
    end
    check_sf_markers(1, expected, "slip");
    expected.delete();
    expect_sf(e0 + 2 * SF_SAMPLES + 1, 2, expected);
    foreach (expected[i]) expected[i].desc.epoch = 2'd1;
    check_sf_markers(2, expected, "after slip");
    if (env.lock_losts != 0 || vif.state != ST_TRACK) fail("lock lost around the slip");
  endtask

  // A slip reported by a symbol of the previous superframe, after the next
  // one was created, moves nothing
  task automatic slip_stale();
    longint e0 = 8 * 270 + 7;
    longint report;
    marker_t expected[$];
    start_scenario("slip of an older superframe");
    env.add_sync(e0, 20, 0);
    env.add_sync(e0 + SF_SAMPLES, 20, 0);
    env.add_sync(e0 + 2 * SF_SAMPLES, 20, 0);
    report = floor_div8(e0) + SF_CYCLES + $urandom_range(0, SF_CYCLES - 300);
    run_to(report);
    eq_send   = 1;
    eq_slip   = 2'sd1;
    eq_sf_age = 1;
    step();
    eq_sf_age = 0;
    run_to(floor_div8(e0) + 3 * SF_CYCLES);
    if (env.slips != 0) fail($sformatf("%0d slips taken", env.slips));
    expect_sf(e0 + SF_SAMPLES, 1, expected);
    check_sf_markers(1, expected, "stale slip");
    expected.delete();
    expect_sf(e0 + 2 * SF_SAMPLES, 2, expected);
    check_sf_markers(2, expected, "after stale slip");
    if (env.lock_losts != 0 || vif.state != ST_TRACK) fail("lock lost around the stale slip");
  endtask

  // A slip reported by a symbol of the old superframe once the next SYNC
  // slot has been created, in the cycle of its creation or later, moves
  // nothing. The next superframe keeps the timing of its own sync.
  task automatic slip_in_sync(bit at_create);
    longint e0 = 8 * 270 + 7;
    longint e1;
    longint sync_create;
    longint report;
    marker_t expected[$];
    start_scenario(at_create ? "slip as the next SYNC slot is created" :
                               "slip inside the next SYNC slot");
    for (int k = 0; k < 4; k++) env.add_sync(e0 + k * SF_SAMPLES, 20, 0);
    e1 = e0 + SF_SAMPLES;
    sync_create = floor_div8(e1 + (4 + N_DATA) * SLOT);
    report = at_create ? sync_create : sync_create + $urandom_range(1, 287);
    run_to(report);
    eq_send = 1;
    eq_slip = 2'sd1;
    step();
    run_to(floor_div8(e0) + 4 * SF_CYCLES);
    if (env.slips != 0) fail($sformatf("%0d slips taken", env.slips));
    expect_sf(e1, 1, expected);
    check_sf_markers(1, expected, "slip in the sync slot");
    expected.delete();
    expect_sf(e0 + 2 * SF_SAMPLES, 2, expected);
    check_sf_markers(2, expected, "after the slip in the sync slot");
    if (env.lock_losts != 0 || vif.state != ST_TRACK) fail("lock lost around the slip");
  endtask

  // A far end that returns 40,000 to 56,000 cycles after lock was given up,
  // by holdover or by a disable, is acquired and framed. Its stamps then lie
  // more than 2^15 cycles after the last marker of the old schedule.
  task automatic long_search(bit by_disable);
    longint e0 = 8 * 250 + 5;
    longint e_back;
    longint back_cycle;
    int     back_seq;
    marker_t expected[$];
    start_scenario(by_disable ? "far end back long after a disable" :
                                "far end back long after holdover", 0);
    env.add_sync(e0, 20, 0);
    env.add_sync(e0 + SF_SAMPLES, 20, 0);
    if (by_disable) begin
      run_to(floor_div8(e0) + SF_CYCLES + 5 * 288);
      vif.cfg.enable = 1'b0;
      repeat (5) step();
      vif.cfg.enable = 1'b1;
    end
    run_to(floor_div8(e0) + 3 * SF_CYCLES);
    if (vif.state != ST_SEARCH || env.lock_losts != 1) begin
      fail($sformatf("state %s and %0d locks lost before the far end returns", vif.state.name(),
                     env.lock_losts));
      return;
    end

    e_back = 8 * (env.marker_issue_cycle[$] + $urandom_range(40_000, 56_000)) + 3;
    for (int k = 0; k < 4; k++) env.add_sync(e_back + k * SF_SAMPLES, 20, 0);
    back_cycle = floor_div8(e_back);
    run_to(back_cycle + 2 * SF_CYCLES + 3100);
    if (vif.state != ST_TRACK) fail($sformatf("state %s after the return", vif.state.name()));
    back_seq = -1;
    foreach (env.markers[i])
      if (back_seq < 0 && env.marker_issue_cycle[i] >= back_cycle) back_seq = env.markers[i].desc.sf_seq;
    if (back_seq < 0) begin
      fail("no marker after the far end returned");
      return;
    end
    for (int k = 0; k < 3; k++) begin
      expected.delete();
      expect_sf(e_back + k * SF_SAMPLES, back_seq + k, expected);
      check_sf_markers(back_seq + k, expected, "after the return");
    end
  endtask

  // Lock lost while a DATA slot's marker waits: the slot was framed and never
  // leaves, so it is counted as dropped.
  task automatic loss_beside_data();
    longint e0 = 8 * 210;
    longint p;
    marker_t seen[$];
    int data_seen;
    start_scenario("EVM loss beside a DATA slot");
    eq_judged = 1;
    for (int k = 0; k < 6; k++) env.add_sync(e0 + k * SF_SAMPLES, 20, 0);
    p = e0 + 2 * SF_SAMPLES + 5 * 2304;
    run_to(floor_div8(p) + 10);
    if (vif.state != ST_TRACK) fail("not tracking before the loss");
    // An EVM loss here would come after the next sync was confirmed and keep
    // that superframe, so a disable cuts it instead
    vif.cfg.enable = 1'b0;
    repeat (5) step();
    vif.cfg.enable = 1'b1;
    run_to(now + 200);
    if (env.lock_losts != 1) fail("the disable did not drop lock");
    data_seen = 0;
    foreach (env.markers[i]) begin
      if (env.markers[i].desc.sf_seq == 2 && env.markers[i].desc.slot_type == SLOT_DATA)
        data_seen++;
    end
    if (data_seen != 1 || sym_drops != 1) begin
      fail($sformatf(
           "%0d DATA markers of the cut superframe and %0d drops, expected 1 and 1",
           data_seen,
           sym_drops
           ));
    end
  endtask

  // A midamble slip from the channel estimator moves the window and starts
  // epoch 1. A report of epoch 0 after the move is ignored, and one of
  // epoch 1 moves again.
  task automatic slip_epochs();
    longint e0 = 8 * 270 + 3;
    longint sf1;
    int hdr_epoch;
    int hdr_offset;
    int d0_epoch;
    int d0_offset;
    int d1_epoch;
    int d1_offset;
    int sf2_epoch;
    start_scenario("slips and epochs");
    env.add_sync(e0, 20, 0);
    env.add_sync(e0 + SF_SAMPLES, 20, 0);
    env.add_sync(e0 + 2 * SF_SAMPLES + 2, 20, 0);
    env.add_sync(e0 + 3 * SF_SAMPLES + 2, 20, 0);
    sf1 = floor_div8(e0) + SF_CYCLES;
    run_to(sf1 + 100);
    ch_send  = 1;
    ch_slip  = 2'sd1;
    ch_epoch = 0;
    step();
    run_to(sf1 + 1000);
    eq_send  = 1;
    eq_slip  = 2'sd1;
    eq_epoch = 0;
    step();
    run_to(sf1 + 1020);
    if (env.slips != 1) fail($sformatf("%0d slips after the stale report", env.slips));
    run_to(sf1 + 1200);
    eq_send  = 1;
    eq_slip  = 2'sd1;
    eq_epoch = 1;
    step();
    eq_epoch = 0;
    run_to(floor_div8(e0) + 3 * SF_CYCLES + 200);
    if (env.slips != 2) fail($sformatf("%0d slips taken, expected 2", env.slips));
    hdr_epoch = -1;
    d0_epoch  = -1;
    d1_epoch  = -1;
    sf2_epoch = -1;
    foreach (env.markers[i]) begin
      slot_desc_t d = env.markers[i].desc;
      if (d.sf_seq == 1 && d.slot_type == SLOT_HDR) begin
        hdr_epoch  = d.epoch;
        hdr_offset = d.win_offset;
      end
      if (d.sf_seq == 1 && d.slot_type == SLOT_DATA && d.data_index == 0) begin
        d0_epoch  = d.epoch;
        d0_offset = d.win_offset;
      end
      if (d.sf_seq == 1 && d.slot_type == SLOT_DATA && d.data_index == 1) begin
        d1_epoch  = d.epoch;
        d1_offset = d.win_offset;
      end
      if (d.sf_seq == 2 && d.slot_type == SLOT_PAIR) sf2_epoch = d.epoch;
    end
    if (hdr_epoch != 1 || hdr_offset != 1 || d0_epoch != 1 || d0_offset != 1 || d1_epoch != 2
        || d1_offset != 2 || sf2_epoch != 2) begin
      fail($sformatf(
           "HDR %0d/%0d, D0 %0d/%0d, D1 %0d/%0d (epoch/offset), next pair epoch %0d",
           hdr_epoch,
           hdr_offset,
           d0_epoch,
           d0_offset,
           d1_epoch,
           d1_offset,
           sf2_epoch
           ));
    end
    if (env.lock_losts != 0 || vif.state != ST_TRACK) fail("lock lost around the slips");
  endtask

  // FFT window drops of every kind: a dropped CE or HDR window fails its
  // superframe's header, the HDR one at once, without losing the lock, and
  // a midamble pair's drop counts one skipped refresh
  task automatic window_drops();
    longint     e0 = 8 * 240 + 3;
    slot_desc_t mid;
    int         ce_seq = -1;
    int         hdr_seq = -1;
    int         fails = 0;
    start_scenario("FFT window drops");
    for (int k = 0; k < 7; k++) env.add_sync(e0 + k * SF_SAMPLES, 20, 0);
    env.drop_ce_q = '{0, 0, 1, 0, 0, 0, 0};
    env.drop_hdr_q = '{0, 0, 0, 0, 1, 0, 0};
    mid = '0;
    mid.midamble = 1'b1;
    mid.slot_type = SLOT_PAIR;
    env.add_drop(floor_div8(e0) + 3 * SF_CYCLES + 100, mid);
    mid.slot_type = SLOT_PAIR2;
    env.add_drop(floor_div8(e0) + 3 * SF_CYCLES + 101, mid);
    run_to(floor_div8(e0) + 7 * SF_CYCLES - 200);

    foreach (env.dropped[i]) begin
      if (env.dropped[i].slot_type == SLOT_CE) ce_seq = env.dropped[i].sf_seq;
      if (env.dropped[i].slot_type == SLOT_HDR) hdr_seq = env.dropped[i].sf_seq;
    end
    if (ce_seq < 0 || hdr_seq < 0) fail("the CE or HDR window to drop was never marked");
    foreach (env.verdicts[i]) begin
      hdr_verdict_t v = env.verdicts[i].verdict;
      if (!v.ok) fails++;
      if (int'(v.sf_seq) == ce_seq && v.ok) fail("header passed after its CE window was dropped");
      if (int'(v.sf_seq) == hdr_seq && v.ok) fail("header passed after its window was dropped");
      if (int'(v.sf_seq) != ce_seq && int'(v.sf_seq) != hdr_seq && !v.ok)
        fail($sformatf("header of superframe %0d failed with no drop", v.sf_seq));
    end
    foreach (env.dropped[i]) begin
      bit found = 0;
      if (env.dropped[i].slot_type != SLOT_HDR) continue;
      foreach (env.verdicts[j]) begin
        if (env.verdicts[j].verdict.sf_seq == env.dropped[i].sf_seq && !env.verdicts[j].verdict.ok
            && env.verdicts[j].cycle > env.drop_cycles[i]
            && env.verdicts[j].cycle <= env.drop_cycles[i] + 3)
          found = 1;
      end
      if (!found) fail("no failing verdict within 3 cycles of a dropped HDR window");
    end
    $display(
        "window drops: %0d verdicts, %0d failed, %0d header failures counted, %0d drops, %0d refreshes skipped",
        env.verdicts.size(), fails, env.hdr_fails, env.win_drops, env.refresh_skips);
    if (fails != 2 || env.hdr_fails != 2) fail("expected exactly two failed headers");
    if (env.win_drops != 4) fail($sformatf("%0d drops counted, expected 4", env.win_drops));
    if (env.refresh_skips != 1)
      fail($sformatf("%0d refreshes skipped, expected 1", env.refresh_skips));
    if (env.lock_losts != 0 || vif.state != ST_TRACK) fail("lock lost on dropped windows");
  endtask

  initial begin
    vif.rst_n = 1'b0;
    vif.cfg   = '0;
    rejected_first();
    holdover();
    holdover_return();
    n_data_limits();
    prefix_off(1);
    prefix_off(-1);
    far_sync();
    evm_loss();
    evm_loss_late();
    evm_failed_header();
    loss_beside_data();
    watchdog();
    reset_mid_traffic();
    header_failures(0);
    header_failures(1);
    rejected_in_track();
    sync_during_loss(0);
    sync_during_loss(1);
    sync_during_loss(2);
    tolerance();
    slip(1);
    slip(0);
    slip_stale();
    slip_in_sync(0);
    slip_in_sync(1);
    slip_epochs();
    window_drops();
    long_search(0);
    long_search(1);
    errors += env.errors;
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (600_000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
