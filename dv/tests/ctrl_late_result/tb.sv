// ============================================================================
// tb.sv : midamble estimate arriving around the next capture start
// ============================================================================

module tb;
  import amr_pkg::*;
  import ctrl_env_pkg::*;

  localparam int N_DATA = 65;
  localparam int SF_SLOTS = 5 + N_DATA + 2 * ((N_DATA - 1) / 64);
  localparam longint SF_SAMPLES = longint'(SF_SLOTS) * SLOT;
  localparam int BACKOFF = 16;

  // Estimator latency after the cycle of the last T2 sample. The preamble
  // results take the design's figure throughout.
  localparam int EST_LATENCY = 570;
  localparam int SPEC_LATENCY = 1000;
  localparam int TIMEOUT_CYCLES = 250_000;

  // One midamble result per superframe, placed after the last T2 sample or
  // beside the next capture start. A result that the estimator would abandon
  // is either left out, as the estimator does, or sent anyway to test the
  // controller's own rule.
  typedef struct {
    string  label;
    bit     from_t2;
    int     offset;
    bit     sent;
  } late_case_t;

  typedef struct {
    longint     cycle;
    bit         keep;
    coef_set_t  set;
    logic [1:0] set_id;
  } arm_t;

  typedef struct {
    longint    capture;
    longint    t2_last;
    longint    next_capture;
    longint    arrival;
    bit        sent;
    coef_set_t set;
    string     label;
  } midamble_t;

  `include "amr_ctrl_tb_harness.svh"

  ctrl_env env;
  longint now = 0;
  int errors = 0;
  arm_t arms[$];
  longint est_done[$];
  ctrl_state_e states[$];
  late_case_t cases[$];
  midamble_t mids[$];

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  function automatic int count_in(longint list[$], longint cycle);
    int n = 0;
    foreach (list[i]) if (list[i] == cycle) n++;
    return n;
  endfunction

  function automatic int find_arm(longint cycle);
    foreach (arms[i]) if (arms[i].cycle == cycle) return i;
    return -1;
  endfunction

  initial begin
    longint e0;
    longint sf_e[$];
    longint preamble_capture[$];
    longint stop_cycle;
    int gap;
    int hdr_expected;

    // Every input idle from the start
    env            = new(vif);
    vif.rst_n = 1'b0;
    vif.cfg   = '0;
    idle_inputs();
    env.est_latency_min = EST_LATENCY;
    env.est_latency_max = EST_LATENCY;

    // Far end: one superframe per case and one more, back to back
    e0 = 8 * 300 + $urandom_range(0, 7);
    cases.push_back('{"design latency", 1, EST_LATENCY, 1});
    cases.push_back('{"two cycles before the start", 0, -2, 1});
    cases.push_back('{"one cycle before the start", 0, -1, 1});
    cases.push_back('{"in the cycle of the start", 0, 0, 1});
    cases.push_back('{"one cycle after the start", 0, 1, 1});
    cases.push_back('{"specification's limit, abandoned", 1, SPEC_LATENCY, 0});
    cases.push_back('{"two cycles after the start", 0, 2, 1});
    cases.push_back('{"specification's limit", 1, SPEC_LATENCY, 1});
    cases.push_back('{"511 cycles after the start", 0, 511, 1});

    // The last superframe's midamble result keeps the design's latency.
    for (int k = 0; k <= cases.size(); k++) begin
      automatic slot_t slots[$];
      automatic longint e = e0 + k * SF_SAMPLES;
      sf_e.push_back(e);
      env.add_sync(e, $urandom_range(8, 48), $urandom_range(0, 2000) - 1000);
      void'(superframe_slots(e, N_DATA, slots));
      foreach (slots[i]) begin
        automatic longint capture = floor_div8(slots[i].p + 512) - 4 + EST_DELAY_CYCLES;
        if (slots[i].slot_type != SLOT_PAIR) continue;
        if (!slots[i].midamble) begin
          preamble_capture.push_back(capture);
        end else if (k < cases.size()) begin
          automatic midamble_t m;
          m.capture = capture;
          m.t2_last = floor_div8(slots[i].p + 2 * SLOT - 1) + EST_DELAY_CYCLES;
          m.label   = cases[k].label;
          m.sent    = cases[k].sent;
          mids.push_back(m);
        end
      end
    end
    stop_cycle = floor_div8(sf_e[$] + SF_SAMPLES) + 40;

    // Arrival of each midamble result
    foreach (mids[k]) begin
      mids[k].next_capture = preamble_capture[k+1];
      if (cases[k].from_t2) mids[k].arrival = mids[k].t2_last + cases[k].offset;
      else mids[k].arrival = mids[k].next_capture + cases[k].offset;
    end
    gap = int'(mids[0].next_capture - mids[0].t2_last);
    $display("next capture start %0d cycles after the midamble's last T2 sample", gap);
    $display("design latency %0d cycles leaves %0d cycles, the specification's %0d leaves %0d",
             EST_LATENCY, gap - EST_LATENCY, SPEC_LATENCY, gap - SPEC_LATENCY);

    set_cfg(N_DATA, BACKOFF, 2, 16, 500_000);
    repeat (4) @(negedge clk);
    vif.rst_n = 1'b1;
    @(negedge clk);
    now = vif.cycle;

    // Main loop
    while (now < stop_cycle) begin
      if (vif.cycle != CYCLE_W'(now)) fail($sformatf("timebase %0d at %0d", vif.cycle, now));
      env.now = now;
      env.monitor();

      // Move the reply of a midamble capture, or take it away
      if (vif.est_start) begin
        foreach (mids[k]) begin
          if (mids[k].capture != now) continue;
          foreach (env.est_reply_q[r]) begin
            if (env.est_reply_q[r].when != now + 516 + EST_LATENCY) continue;
            mids[k].set = env.est_reply_q[r].result.set;
            if (mids[k].sent) env.est_reply_q[r].when = mids[k].arrival;
            else env.est_reply_q.delete(r);
            break;
          end
          env.est_reply_q.sort() with (item.when);
        end
      end

      if (vif.corr_arm) arms.push_back('{now, vif.corr_keep, vif.corr_set, vif.corr_set_id});
      if (vif.ev_est_done) est_done.push_back(now);
      if (states.size() == 0 || states[$] != vif.state) states.push_back(vif.state);
      env.drive();
      @(negedge clk);
      now++;
    end

    // Every capture where the layout puts it
    if (env.captures.size() != 2 * sf_e.size()) begin
      fail($sformatf("%0d captures, expected %0d", env.captures.size(), 2 * sf_e.size()));
    end else begin
      foreach (mids[k]) begin
        if (env.captures[2*k+1].cycle != mids[k].capture)
          fail($sformatf("midamble capture %0d at %0d, expected %0d", k,
                         env.captures[2*k+1].cycle, mids[k].capture));
        if (env.captures[2*k+2].cycle != mids[k].next_capture)
          fail($sformatf("preamble capture %0d at %0d, expected %0d", k + 1,
                         env.captures[2*k+2].cycle, mids[k].next_capture));
      end
    end

    // A result that leaves by the cycle of the next start is applied. One
    // that leaves later is counted and not applied, and the next preamble's
    // result is still applied.
    foreach (mids[k]) begin
      automatic int offset = int'(mids[k].arrival - mids[k].next_capture);
      automatic bit applied = mids[k].sent && offset <= 0;
      automatic int arm = find_arm(mids[k].arrival + 1);
      automatic longint next_arrival = mids[k].next_capture + 516 + EST_LATENCY;
      automatic int next_arm = find_arm(next_arrival + 1);
      automatic string verdict = "counted only";
      if (!mids[k].sent) verdict = "not sent";
      else if (applied) verdict = "applied";
      $display("midamble %0d, %s: latency %0d, arrival %0d cycles from the next start, %s", k,
               mids[k].label, mids[k].arrival - mids[k].t2_last, offset, verdict);
      if (mids[k].sent && count_in(est_done, mids[k].arrival + 1) != 1)
        fail($sformatf("midamble %0d: result not counted", k));
      if (applied && (arm < 0 || arms[arm].keep || arms[arm].set != mids[k].set))
        fail($sformatf("midamble %0d: result not armed", k));
      if (!applied && arm >= 0) fail($sformatf("midamble %0d: late result armed", k));
      if (next_arm < 0 || arms[next_arm].keep)
        fail($sformatf("preamble %0d: result not armed after the midamble's", k + 1));
    end

    // Only the results above arm, and the lock holds
    hdr_expected = sf_e.size();
    if (arms.size() != sf_e.size() + 5)
      fail($sformatf("%0d arms, expected %0d", arms.size(), sf_e.size() + 5));
    if (env.hdr_oks != hdr_expected || env.lock_losts != 0 || states.size() != 3
        || states[2] != ST_TRACK) begin
      fail($sformatf("headers passed %0d of %0d, locks lost %0d, states %p", env.hdr_oks,
                     hdr_expected, env.lock_losts, states));
    end

    errors += env.errors;
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
