// ============================================================================
// tb.sv : timing reports after a slip and a new lock
// ============================================================================

module tb;
  import amr_pkg::*;
  import ctrl_env_pkg::*;

  `include "amr_ctrl_tb_harness.svh"

ctrl_env env;
  localparam int unsigned N_DATA = 3;
  localparam int unsigned BACKOFF = 16;
  localparam int unsigned SF_CYCLES = 288 * (5 + N_DATA);
  localparam longint SF_SAMPLES = 8 * SF_CYCLES;

  longint now = 0;
  int errors = 0;

  // Equalizer stand-in, one cycle per request
  bit eq_slip_send = 0;
  bit eq_timing_send = 0;
  timing_t eq_timing_next = '0;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  task automatic start_scenario(string name);
    $display("---- %s", name);
    reset_with_cfg(N_DATA, BACKOFF, 0, 5, 500_000);
    if (env != null) errors += env.errors;
    env = new(vif);
    now = vif.cycle;
  endtask

  // One cycle: record, drive, then advance to the next falling edge
  task automatic step();
    if (vif.cycle != CYCLE_W'(now)) fail($sformatf("timebase %0d at %0d", vif.cycle, now));
    env.now = now;
    env.monitor();
    env.drive();
    vif.eq_valid = eq_slip_send;
    vif.eq_status = '0;
    vif.eq_status.desc.slot_type = SLOT_DATA;
    vif.eq_status.desc.sf_seq = vif.sf_seq;
    vif.eq_status.slip = eq_slip_send ? 2'sd1 : 2'sd0;
    vif.eq_timing = eq_timing_send ? eq_timing_next : '0;
    eq_slip_send = 0;
    eq_timing_send = 0;
    @(negedge clk);
    now++;
  endtask

  task automatic run_to(longint cycle);
    while (now < cycle) step();
  endtask

  // Markers of one superframe at grid position e, before any move
  function automatic void expect_sf(longint e, int sf_seq, ref marker_t m[$]);
    slot_t slots[$];
    void'(superframe_slots(e, N_DATA, slots));
    expected_for(slots, BACKOFF, sf_seq, N_DATA, 6'h3F, m);
  endfunction

  // Moves the window of an expected marker by one sample up
  function automatic void move_up(ref marker_t m);
    longint start = 8 * m.stamp + m.phase + 1;
    m.stamp = floor_div8(start);
    m.phase = int'(start - 8 * floor_div8(start));
    m.desc.win_offset = WIN_OFS_W'(1);
  endfunction

  function automatic void seen_of(int sf_seq, ref marker_t seen[$]);
    foreach (env.markers[i]) begin
      if (env.markers[i].desc.sf_seq == sf_seq) seen.push_back(env.markers[i]);
    end
  endfunction

  // Compares every descriptor field, slot_num and lock_first included
  function automatic void check_exact(int sf_seq, marker_t expected[$], string label);
    marker_t seen[$];
    seen_of(sf_seq, seen);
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
    foreach (seen[i]) begin
      if (seen[i].stamp != (expected[i].stamp & 16'hFFFF) || seen[i].phase != expected[i].phase
          || seen[i].desc != expected[i].desc) begin
        fail($sformatf(
             "%s: marker %0d is %0d/%0d %p, expected %0d/%0d %p",
             label,
             i,
             seen[i].stamp,
             seen[i].phase,
             seen[i].desc,
             expected[i].stamp & 16'hFFFF,
             expected[i].phase,
             expected[i].desc
             ));
      end
    end
  endfunction

  // ==========================================================================
  // Scenario
  // ==========================================================================

  // A slip moves the windows of superframe 1, and lock is then lost, by a
  // missing sync or by a disable. The far end returns a few thousand cycles
  // later and is acquired, which restarts the slot count at 0. The timing
  // report of the new superframe's HDR slot (slot 3, below the slot of the
  // slip move) must be taken: it sets A to A_CE + tau with r = 0, and A_CE
  // is 0 after the acquisition, so the first SYNC, HDR or DATA slot created
  // after it moves up by one sample.
  task automatic slip_then_restart(bit by_disable);
    longint e0 = 8 * 270 + 7;
    longint e1;
    longint report;
    longint report_cycle;
    longint move_slot;
    int new_seq;
    real tau;
    marker_t expected[$];
    marker_t seen[$];

    start_scenario(by_disable ? "slip, disable, new lock" : "slip, missing sync, new lock");
    env.add_sync(e0, 20, 0);
    env.add_sync(e0 + SF_SAMPLES, 20, 0);

    // Slip reported between the start of superframe 1 and the creation of
    // its last DATA slot, so that the move lands on HDR or DATA
    report = floor_div8(e0 + SF_SAMPLES) + $urandom_range(0, 6 * 288 - 10);
    run_to(report);
    eq_slip_send = 1;
    step();

    if (by_disable) begin
      run_to(floor_div8(e0 + SF_SAMPLES) + 7 * 288 + 40);
      vif.cfg.enable = 1'b0;
      repeat (5) step();
      vif.cfg.enable = 1'b1;
    end
    run_to(floor_div8(e0) + 3 * SF_CYCLES);
    if (env.slips != 1) fail($sformatf("%0d slips taken", env.slips));
    if (vif.state != ST_SEARCH || env.lock_losts != 1) begin
      fail(
          $sformatf(
          "state %s and %0d locks lost before the far end returns", vif.state.name(), env.lock_losts
          ));
      return;
    end

    // Slot number of the slip move, from the first marker of the new epoch
    move_slot = -1;
    seen_of(1, seen);
    foreach (seen[i]) begin
      if (move_slot < 0 && seen[i].desc.epoch == 2'd1) move_slot = seen[i].desc.slot_num;
    end
    if (move_slot < 0) begin
      fail("no slot moved by the slip");
      return;
    end

    // Far end back at an arbitrary position
    e1 = 8 * (now + $urandom_range(1000, 4000)) + $urandom_range(0, 7);
    env.add_sync(e1, 20, 0);

    // Report of the HDR slot, between the creation of DATA 1 and DATA 2
    tau = real'($urandom_range(700, 1300)) / 1000.0;
    report_cycle = floor_div8(e1 + 5 * SLOT) + 144;
    run_to(report_cycle);
    new_seq = -1;
    foreach (env.markers[i]) begin
      if (new_seq < 0 && env.marker_issue_cycle[i] >= floor_div8(e1)) begin
        new_seq = env.markers[i].desc.sf_seq;
      end
    end
    if (new_seq < 0) begin
      fail("no marker after the far end returned");
      return;
    end
    eq_timing_next = '0;
    eq_timing_next.valid = 1'b1;
    eq_timing_next.sf_seq = SF_SEQ_W'(new_seq);
    eq_timing_next.slot_num = SLOT_NUM_W'(3);
    eq_timing_next.tau = TAU_W'(longint'($floor(tau * 65536.0 + 0.5)));
    eq_timing_next.rate = '0;
    eq_timing_send = 1;
    step();
    run_to(floor_div8(e1 + 6 * SLOT) + 200);

    if (3 >= move_slot) fail($sformatf("slip moved slot %0d, not above the report's", move_slot));
    $display("slip move at slot %0d, new lock from sample %0d, tau %0.3f", move_slot, e1, tau);

    // New superframe: slot numbers from 0, lock_first on every slot, and
    // the last DATA slot one sample later
    expect_sf(e1, new_seq, expected);
    foreach (expected[i]) begin
      expected[i].desc.slot_num   = SLOT_NUM_W'(i);
      expected[i].desc.lock_first = 1'b1;
    end
    move_up(expected[6]);
    check_exact(new_seq, expected, "new lock");
    if (vif.state != ST_ACQUIRE && vif.state != ST_TRACK) begin
      fail($sformatf("state %s after the new lock", vif.state.name()));
    end
  endtask

  initial begin
    vif.rst_n = 1'b0;
    vif.cfg   = '0;
    slip_then_restart(0);
    slip_then_restart(1);
    errors += env.errors;
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (200_000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
