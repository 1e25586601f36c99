// ============================================================================
// tb.sv : frame-controller window moves under sample-clock drift
// ============================================================================

module tb;
  import amr_pkg::*;
  import ctrl_env_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 2_000_000;
  localparam real RATE_MAX = 0.046;
  localparam int unsigned REPORT_LAG = 1700;

  `include "amr_ctrl_tb_harness.svh"

ctrl_env env;
  longint now = 0;
  int errors = 0;

  // ==========================================================================
  // Far end and equalizer stand-in
  // ==========================================================================

  // Slot j of the lock has its grid position e0 + 2,304 j. The far end's
  // symbols arrive phase + rate j samples later than that. The equalizer
  // measures timing against each superframe's CE symbol, so the offset of
  // the CE itself reaches the design only through the confirmed syncs.
  longint e0;
  real rate;
  real phase;
  int backoff;

  typedef struct {
    longint     when;
    timing_t    report;
    bit         slip;
    slot_desc_t desc;
  } report_job_t;
  report_job_t report_q[$];

  // Window position minus grid position of each superframe's CE slot, and
  // the CE's slot
  int ce_offset[int];
  longint ce_slot[int];

  // A one-sample slip of the far end from this slot on, found by the
  // equalizer in the first symbol after it
  longint slip_slot;
  bit slip_sent;
  int slip_epoch;
  int moves_up;
  int moves_down;

  int retimes;
  int far_drops;
  int moves_after_pair;
  int wraps;

  function automatic real true_timing(longint j);
    return phase + rate * real'(j) + ((slip_slot >= 0 && j >= slip_slot) ? 1.0 : 0.0);
  endfunction

  // Reference accumulator A, kept slot by slot from the reports. A report
  // for slot s is sent more than six and less than seven slots after s is
  // created, so it takes effect before slot s + 7 exactly. Each confirmed
  // sync pulls A a quarter of the way from its value at the preamble pair
  // to the detected sync, at the CE slot, and every held A_CE with it.
  typedef struct {
    longint slot;
    int     sf;
    real    tau;
    real    rate;
    bit     slip;
  } ref_report_t;
  ref_report_t ref_reports[$];
  real ref_a;
  real ref_rate;
  real ref_a_ce[int];
  real ref_pair_a;
  longint ref_pair_j;
  longint ref_next;
  longint ref_move_slot;
  bit ref_slip_wait;
  int syncs_sent;

  // Superframes whose reports carry a rate of 0, as from an equalizer loop
  // that has not yet converged, and the window error seen after them
  int wrong_rate_sfs;
  int settled_sf;
  real settled_sum;
  real settled_mean;
  real settled_max;
  int settled_count;

  function automatic real to_tau_format(real x);
    return $floor(x * 65536.0 + 0.5) / 65536.0;
  endfunction

  function automatic void ref_create(longint k, slot_type_e kind, bit midamble, int sf, int w);
    bit movable = kind inside {SLOT_SYNC, SLOT_HDR, SLOT_DATA};
    while (ref_reports.size() > 0 && ref_reports[0].slot + 7 <= k) begin
      ref_report_t u = ref_reports.pop_front();
      if (u.slip) ref_slip_wait = 1;
      if (ref_slip_wait || u.slot < ref_move_slot || !ref_a_ce.exists(u.sf)) continue;
      ref_a = ref_a_ce[u.sf] + u.tau + to_tau_format(u.rate * real'(k - 1 - u.slot));
      ref_rate = to_tau_format(u.rate);
    end
    ref_a += ref_rate;
    if (movable && ref_slip_wait) begin
      ref_a += 1.0;
      ref_slip_wait = 0;
      ref_move_slot = k;
    end
    if (kind == SLOT_PAIR && !midamble) begin
      ref_pair_j = k;
      ref_pair_a = ref_a;
    end
    if (kind == SLOT_CE) begin
      ref_a_ce[sf] = ref_a;
      if (sf != 0 && sf < syncs_sent && !ref_slip_wait) begin
        real c = to_tau_format((real'(round_real(true_timing(ref_pair_j))) - ref_pair_a) / 4.0);
        ref_a += c;
        foreach (ref_a_ce[i]) ref_a_ce[i] += c;
      end
    end
  endfunction

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  function automatic real magnitude(real x);
    return x < 0.0 ? -x : x;
  endfunction

  function automatic longint round_real(real x);
    return longint'($floor(x + 0.5));
  endfunction

  // ==========================================================================
  // Scenario
  // ==========================================================================

  task automatic run_scenario(string name, real rate_in, int n_list[$], int repeats,
                              bit zero_phase = 0, longint slip_at = -1, int wrong_rate = 0);
    int n_seq[$];
    longint j;
    longint sync_j[$];
    longint end_cycle;
    longint state_cycle;
    ctrl_state_e end_state;
    int draw;
    int checked;
    int last_sf;
    longint last_j;
    int last_pos;
    int last_stamp;
    int last_dir;
    bit have_last;

    $display("---- %s, rate %0.4f samples a slot", name, rate_in);
    slip_slot      = slip_at;
    wrong_rate_sfs = wrong_rate;
    settled_sf     = wrong_rate + 8;
    settled_sum    = 0.0;
    settled_max    = 0.0;
    settled_count  = 0;
    ref_reports.delete();
    ref_a_ce.delete();
    ref_a         = 0.0;
    ref_rate      = 0.0;
    ref_pair_a    = 0.0;
    ref_pair_j    = 0;
    ref_next      = 0;
    ref_move_slot = -1;
    ref_slip_wait = 0;
    slip_sent     = 0;
    slip_epoch    = 0;
    moves_up      = 0;
    moves_down    = 0;
    rate          = rate_in;
    draw          = $urandom_range(0, 999);
    phase         = zero_phase ? 0.0 : real'(draw - 500) / 1000.0;
    backoff       = $urandom_range(0, 64);
    e0            = 8 * 300 + $urandom_range(0, 7);
    for (int k = 0; k < repeats; k++) begin
      foreach (n_list[i]) n_seq.push_back(n_list[i]);
    end

    reset_with_cfg(n_seq[0], backoff, 2, 16, 500_000);
    env = new(vif);
    now = vif.cycle;
    report_q.delete();
    ce_offset.delete();
    ce_slot.delete();
    retimes = 0;
    far_drops = 0;

    // Syncs where the drifting far end sends them
    j = 0;
    foreach (n_seq[k]) begin
      slot_t slots[$];
      longint e = e0 + 2304 * j + round_real(true_timing(j));
      sync_j.push_back(j);
      env.add_sync(e, $urandom_range(8, 40), 0);
      void'(superframe_slots(0, n_seq[k], slots));
      j += slots.size() + 1;
    end
    syncs_sent = n_seq.size();
    state_cycle = (e0 + 2304 * j) / 8 + 50;
    end_cycle = state_cycle + 2500;

    checked = 0;
    have_last = 0;
    last_dir = 0;
    while (now < end_cycle) begin
      if (vif.cycle != CYCLE_W'(now)) fail($sformatf("timebase %0d at %0d", vif.cycle, now));
      env.now = now;
      env.monitor();
      if (dut.u_sched.det_retime_c) retimes++;
      if (dut.u_sched.det_far_c) far_drops++;

      // Each new marker: position, flags and a later timing report
      while (checked < env.markers.size()) begin
        marker_t m = env.markers[checked];
        longint stamp_full;
        longint start;
        longint p;
        longint mj;
        int pos;
        int sf;
        stamp_full = m.stamp + 65536 * ((now - m.stamp + 32768) / 65536);
        start = 8 * stamp_full + m.phase - (m.desc.prefix_short ? 8 : 0);
        p = start + backoff;
        mj = round_real(real'(p - e0) / 2304.0);
        pos = int'(p - e0 - 2304 * mj);
        sf = m.desc.sf_seq;

        if (m.desc.slot_num != SLOT_NUM_W'(mj)) begin
          fail($sformatf("slot %0d carries slot_num %0d", mj, m.desc.slot_num));
        end
        if (m.desc.lock_first != (sf == 0)) fail($sformatf("slot %0d lock_first wrong", mj));
        // Slots created between the slip and its move carry the old epoch and
        // the old timing, and only they may carry erase.
        if (m.desc.epoch != 0 && !(slip_slot >= 0 && m.desc.epoch == 1)) begin
          fail($sformatf("slot %0d epoch %0d", mj, m.desc.epoch));
        end
        if (m.desc.erase && !(slip_sent && m.desc.epoch == 0
                              && m.desc.slot_type inside {SLOT_PAIR, SLOT_PAIR2, SLOT_CE})) begin
          fail($sformatf("slot %0d erase set", mj));
        end
        // Reference accumulator up to this slot. A SYNC slot has no marker.
        while (ref_next < mj) begin
          ref_create(ref_next, SLOT_SYNC, 0, sf, 0);
          ref_next++;
        end
        ref_create(mj, m.desc.slot_type, m.desc.midamble, sf, pos);
        ref_next = mj + 1;

        if (wrong_rate_sfs != 0) begin
          if (sf >= settled_sf) begin
            settled_sum += real'(pos) - true_timing(mj);
            settled_count++;
            if (magnitude(real'(pos) - true_timing(mj)) > settled_max) begin
              settled_max = magnitude(real'(pos) - true_timing(mj));
            end
          end
        end else if (magnitude(
                real'(pos) - ref_a
            ) > 1.0 && !(slip_slot >= 0 && mj >= slip_slot && m.desc.epoch == 0)) begin
          fail($sformatf("slot %0d at %0d, far end at %0.3f", mj, pos, ref_a));
        end
        if (m.desc.slot_type == SLOT_CE) begin
          ce_offset[sf] = pos;
          ce_slot[sf]   = mj;
        end
        if (m.desc.slot_type == SLOT_PAIR && !m.desc.midamble) ce_offset[sf] = pos;
        if (!ce_offset.exists(sf) || m.desc.win_offset != WIN_OFS_W'(pos - ce_offset[sf])) begin
          fail($sformatf("slot %0d win_offset %0d at position %0d", mj, m.desc.win_offset, pos));
        end

        // Moves: only SYNC, HDR and DATA slots move, never in both directions
        if (have_last) begin
          int step = pos - last_pos;
          if (step != 0) begin
            if (m.desc.slot_type inside {SLOT_PAIR, SLOT_PAIR2, SLOT_CE} && sf == last_sf
                && mj == last_j + 1) begin
              fail($sformatf("%s slot %0d moved by %0d", m.desc.slot_type.name(), mj, step));
            end
            if (magnitude(real'(step)) > real'(mj - last_j))
              fail($sformatf("slot %0d moved by %0d", mj, step));
            if (step > 0) moves_up++;
            else moves_down++;

            // A move always brings the window closer to the far end.
            if (mj == last_j + 1 && wrong_rate_sfs == 0 && magnitude(
                    ref_a - real'(pos)
                ) >= magnitude(
                    ref_a - real'(last_pos)
                )) begin
              fail($sformatf("slot %0d moved away from the far end", mj));
            end
            if (m.desc.epoch != env.markers[checked-1].desc.epoch) begin
              // The slip's own move
            end else if (last_dir != 0 && (step > 0) != (last_dir > 0)) begin
              fail($sformatf("slot %0d moved back by %0d", mj, step));
            end else begin
              last_dir = step;
            end
            $display("slot %0d %s moved by %0d to %0d, far end %0.3f", mj, m.desc.slot_type.name(),
                     step, pos, ref_a);
            if (mj == last_j + 1 && env.markers[checked-1].desc.slot_type == SLOT_PAIR2) begin
              moves_after_pair++;
            end
          end
          if (m.desc.prefix_short) wraps++;
          if (mj == last_j + 1 && int'(stamp_full) - last_stamp < 288) begin
            fail($sformatf(
                 "slot %0d marked %0d cycles after the previous one",
                 mj,
                 int'(stamp_full) - last_stamp
                 ));
          end
        end
        if (m.desc.prefix_short != (m.phase == 7 && have_last && mj == last_j + 1
                                    && pos - last_pos == -1)) begin
          fail($sformatf("slot %0d prefix_short %0d at lane %0d", mj, m.desc.prefix_short, m.phase
               ));
        end
        if (m.desc.prefix_short && stamp_full != (start + 8) / 8) begin
          fail($sformatf("slot %0d short prefix marked at the wrong beat", mj));
        end
        have_last  = 1;
        last_sf    = sf;
        last_j     = mj;
        last_pos   = pos;
        last_stamp = int'(start / 8);

        // The equalizer reports the far end's timing against the CE symbol.
        // It finds the slip in the first symbol after it, reports it with
        // the timing that holds the step, and erases the later symbols of
        // that epoch without a report.
        if (m.desc.slot_type inside {SLOT_HDR, SLOT_DATA} && ce_slot.exists(
                sf
            ) && !(slip_sent && m.desc.epoch == slip_epoch)) begin
          report_job_t r;
          r.when = now + REPORT_LAG + $urandom_range(0, 40);
          r.slip = slip_slot >= 0 && mj >= slip_slot && !slip_sent;
          r.desc = m.desc;
          if (r.slip) begin
            slip_sent  = 1;
            slip_epoch = m.desc.epoch;
          end
          r.report = '0;
          r.report.valid = 1'b1;
          r.report.sf_seq = m.desc.sf_seq;
          r.report.slot_num = m.desc.slot_num;
          r.report.tau = TAU_W'(round_real((true_timing(mj) - true_timing(ce_slot[sf])) * 65536.0));
          r.report.rate = sf < wrong_rate_sfs ? '0 : RATE_W'(round_real(rate * 4194304.0));
          report_q.push_back(r);
          ref_reports.push_back('{mj, sf, real'(r.report.tau) / 65536.0,
                                real'(r.report.rate) / 4194304.0, r.slip});
        end
        checked++;
      end

      env.drive();
      vif.eq_timing = '0;
      vif.eq_valid  = 1'b0;
      vif.eq_status = '0;
      if (report_q.size() > 0 && report_q[0].when <= now) begin
        vif.eq_timing = report_q[0].report;
        if (report_q[0].slip) begin
          vif.eq_valid = 1'b1;
          vif.eq_status.desc = report_q[0].desc;
          vif.eq_status.slip = 2'sd1;
        end
        void'(report_q.pop_front());
      end
      for (int k = 0; k + 1 < sync_j.size(); k++) begin
        if (now == (e0 + 2304 * sync_j[k]) / 8 + 100) vif.cfg.n_data = N_DATA_W'(n_seq[k+1]);
      end
      if (now == state_cycle) end_state = vif.state;
      @(negedge clk);
      now++;
    end

    if (retimes != 0 || far_drops != 0 || env.lock_losts != 0 || env.slips != int'(slip_slot >= 0))
    begin
      fail($sformatf(
           "%0d re-timed and %0d far syncs, %0d locks lost, %0d slips",
           retimes,
           far_drops,
           env.lock_losts,
           env.slips
           ));
    end
    if (env.hdr_oks != n_seq.size() || end_state != ST_TRACK) begin
      fail($sformatf(
           "%0d of %0d headers passed, state %s", env.hdr_oks, n_seq.size(), end_state.name()));
    end
    if (magnitude(
            real'(last_pos) - true_timing(last_j)
        ) > 1.0 + magnitude(
            true_timing(2)
        ) || (wrong_rate_sfs == 0 && magnitude(
            real'(last_pos) - ref_a
        ) > 1.0)) begin
      fail("timing lost by the end");
    end
    if (wrong_rate_sfs != 0) begin
      settled_mean = settled_count == 0 ? 1.0e9 : settled_sum / real'(settled_count);
      $display("after superframe %0d: mean window error %0.3f, largest %0.3f samples", settled_sf,
               settled_mean, settled_max);
      if (magnitude(settled_mean) > 0.5 || settled_max > 1.25) begin
        fail("window not pulled back to the true arrival by the confirmed syncs");
      end
    end
    if (slip_slot >= 0 && (moves_up != 1 || slip_epoch != 0)) begin
      fail($sformatf("%0d moves up around one slip", moves_up));
    end
    $display("%0d markers, last slot %0d at %0d, far end %0.3f, %0d moves up, %0d down", checked,
             last_j, last_pos, ref_a, moves_up, moves_down);
  endtask

  initial begin
    automatic int short_list[$] = '{1, 2};
    automatic int long_list [$] = '{130};
    moves_after_pair = 0;
    wraps = 0;
    run_scenario("short superframes, fast far clock", -RATE_MAX, short_list, 20);
    run_scenario("short superframes, slow far clock", RATE_MAX, short_list, 20);
    run_scenario("midambles, fast far clock", -RATE_MAX, long_list, 2);
    run_scenario("midambles, slow far clock", RATE_MAX, long_list, 2);

    // The third move falls due on the first midamble's PAIR2 (slot 69) and
    // must wait for the DATA slot after it.
    run_scenario("move due on a PAIR2", -2.625 / 66.6, long_list, 1, 1);
    if (moves_after_pair == 0) fail("no move fell due on a pair");

    // A slip of +1 in data symbol 40 against a fast far clock: one move up
    // for the slip, every other move down, and none undone
    run_scenario("slip under drift", -RATE_MAX, long_list, 1, 0, 44);

    // An unconverged rate in the first four superframes leaves the
    // accumulator more than a sample off, which only the syncs can show.
    run_scenario("rate unknown at first, fast far clock", -RATE_MAX, short_list, 12, 0, -1, 4);
    run_scenario("rate unknown at first, slow far clock", RATE_MAX, short_list, 12, 0, -1, 4);
    if (wraps == 0) fail("no lane wrap was reached");
    $display("%0d lane wraps, %0d moves right after a pair", wraps, moves_after_pair);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
