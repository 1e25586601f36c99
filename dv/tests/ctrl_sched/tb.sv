// ============================================================================
// tb.sv : frame-controller slot schedule against the superframe layout
// ============================================================================

module tb;
  import amr_pkg::*;
  import ctrl_env_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 200_000;

  `include "amr_ctrl_tb_harness.svh"

  // Test environment
  ctrl_env env;
  longint now = 0;
  longint stop_cycle;
  longint end_cycle;
  ctrl_state_e end_state;
  int errors = 0;

  // Sampled checks of the front-end controls: cycle, freeze, gain allowed
  typedef struct {
    longint cycle;
    bit     freeze;
    bit     allow;
  } control_check_t;
  control_check_t control_checks[$];
  int sf_boundaries = 0;

  initial begin
    automatic int n_list[4] = '{1, 64, 65, 130};
    int backoff;
    longint e;
    longint first_report;
    slot_t slots[$];
    marker_t expected_markers[$];
    capture_t expected_captures[$];
    longint sf_start[$];
    int sf_n[$];
    int coarse_list[$];
    int eps_list[$];

    // Every input is idle from the start, so a simulator that starts the
    // testbench from random values sees no stray report after the reset.
    env       = new(vif);
    vif.rst_n = 1'b0;
    vif.cfg   = '0;
    idle_inputs();
    n_list.shuffle();
    backoff = $urandom_range(0, 100);

    // Far end: four superframes back to back, then silence
    e = 8 * 300 + $urandom_range(0, 7);
    foreach (n_list[k]) begin
      automatic int coarse = $urandom_range(0, 2000) - 1000;
      slot_t sf_slots[$];
      longint next_e;
      sf_slots.delete();
      sf_start.push_back(e);
      sf_n.push_back(n_list[k]);
      env.add_sync(e, $urandom_range(8, 48), coarse);
      if (k == 0) first_report = env.sync_q[0].report_cycle;
      coarse_list.push_back(coarse);
      next_e = superframe_slots(e, n_list[k], sf_slots);
      expected_for(sf_slots, backoff, k, n_list[k], 6'h3F, expected_markers);
      foreach (sf_slots[i]) slots.push_back(sf_slots[i]);
      e = next_e;
    end
    end_cycle  = floor_div8(e);
    stop_cycle = end_cycle + 2100;

    // Captures: each pair in order, midambles at the last estimate's offset
    foreach (slots[i]) begin
      if (slots[i].slot_type == SLOT_PAIR) begin
        capture_t c;
        automatic int eps = $urandom_range(0, 32000) - 16000;
        c.cycle      = floor_div8(slots[i].p + 512) - 4 + EST_DELAY_CYCLES;
        c.lower_half = slots[i].lower_half;
        // Only the pair acquired from SEARCH is marked
        c.acquire    = expected_captures.size() == 0;
        if (!slots[i].midamble) begin
          c.coarse = coarse_list.pop_front();
        end else begin
          c.coarse = (eps_list[$] + 8) >>> 4;
        end
        eps_list.push_back(eps);
        env.eps_q.push_back(eps);
        expected_captures.push_back(c);
      end
    end

    // Front-end controls, sampled inside every slot after the acquisition
    foreach (slots[i]) begin
      control_check_t cc;
      if (i < 2) continue;
      cc.cycle  = floor_div8(slots[i].p) + 150;
      cc.freeze = 1'b1;
      cc.allow  = slots[i].slot_type == SLOT_DATA;
      control_checks.push_back(cc);
    end

    // Gain steps are blocked in every sync slot while locked, and from the
    // cycle after the first sync report
    for (int k = 1; k < sf_start.size(); k++) begin
      control_check_t cc;
      cc.cycle  = floor_div8(sf_start[k] - SLOT) + 150;
      cc.freeze = 1'b1;
      cc.allow  = 1'b0;
      control_checks.push_back(cc);
    end
    control_checks.push_back('{first_report + 3, 1'b1, 1'b0});
    control_checks.sort() with (item.cycle);

    set_cfg(sf_n[0], backoff, 2, 16, 500_000);

    repeat (4) @(negedge clk);
    vif.rst_n = 1'b1;
    @(negedge clk);
    now = vif.cycle;

    // Main loop: drive on the falling edge, the configuration for the next
    // superframe is written once the current one has been created
    while (now < stop_cycle) begin
      if (vif.cycle != CYCLE_W'(now)) begin
        $error("timebase %0d, expected %0d", vif.cycle, CYCLE_W'(now));
        errors++;
      end
      env.now = now;
      env.monitor();
      env.drive();
      for (int k = 0; k + 1 < sf_start.size(); k++) begin
        if (now == floor_div8(sf_start[k]) + 200) vif.cfg.n_data = N_DATA_W'(sf_n[k+1]);
      end
      if (control_checks.size() > 0 && control_checks[0].cycle == now) begin
        if (vif.dc_freeze !== control_checks[0].freeze
            || vif.gain_allow !== control_checks[0].allow) begin
          $error("cycle %0d: freeze %0d allow %0d, expected %0d %0d", now, vif.dc_freeze,
                 vif.gain_allow, control_checks[0].freeze, control_checks[0].allow);
          errors++;
        end
        void'(control_checks.pop_front());
      end
      if (vif.sf_boundary && now < end_cycle + 10) sf_boundaries++;
      if (now == end_cycle) end_state = vif.state;
      @(negedge clk);
      if (now < floor_div8(sf_start[0]) && !vif.apply_now) begin
        $error("configuration not applied at once while searching");
        errors++;
      end
      now++;
    end

    // The controller goes on predicting after the far end falls silent.
    for (int i = env.markers.size() - 1; i >= 0; i--) begin
      if (env.markers[i].desc.sf_seq >= sf_start.size()) env.markers.delete(i);
    end
    for (int i = env.captures.size() - 1; i >= 0; i--) begin
      if (env.captures[i].cycle >= end_cycle) env.captures.delete(i);
    end
    if (vif.state != ST_HOLDOVER) begin
      $error("state %s after the far end fell silent", vif.state.name());
      errors++;
    end
    env.check_markers(expected_markers, "schedule");
    env.check_captures(expected_captures, "captures");
    if (env.hdr_oks != sf_start.size() || env.lock_losts != 0 || end_state != ST_TRACK) begin
      $error("headers ok %0d of %0d, locks lost %0d, state %s", env.hdr_oks, sf_start.size(),
             env.lock_losts, end_state.name());
      errors++;
    end
    // One boundary per superframe plus the sync slot after the last one
    if (sf_boundaries != sf_start.size() + 1) begin
      $error("%0d superframe boundaries, expected %0d", sf_boundaries, sf_start.size() + 1);
      errors++;
    end
    errors += env.errors;
    $display("markers %0d, captures %0d, arms %0d, backoff %0d, order %p", env.markers.size(),
             env.captures.size(), env.arms, backoff, n_list);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
