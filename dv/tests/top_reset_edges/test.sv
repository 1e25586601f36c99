// ============================================================================
// test.sv : reset release edges of rst_n and the soft reset
// ============================================================================

`timescale 1ns / 1ps

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  // Release edges
  localparam int REGS_EDGE = 3;
  localparam int READY_EDGE = REGS_EDGE + 1;
  localparam int DATA_EDGE = 5;
  localparam int SOFT_DATA_EDGE = 3;
  localparam int WATCH_EDGES = 6;

  // Scenario
  localparam int N_DATA = 4;
  localparam int SUPERFRAMES = 11;
  localparam int GAP_SLOTS = 18;
  localparam int WHOLE_AFTER = 9 * SLOT_CYCLES;
  // Packet n of a superframe starts about 1,050 + 288 n cycles after its
  // last sample, so rst_n falls between its second and third packets
  localparam int MID_AFTER = 1540;
  localparam int AGAIN_MAX = 6;
  localparam logic [31:0] LIMITS_NO_HOLDOVER = 32'h0000_1030;

  // Registers
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [31:0] IRQ_ENABLE_MASK = 32'h001F_FFFF;
  localparam logic [11:0] REG_DET = 12'h050;
  localparam logic [31:0] DET_RESET = 32'h0030_2666;
  localparam int EVENT_SAT = 0;

  // Overrange probe on the two beats before the first beat taken and the two
  // from it on. Only the last two are taken, so SAT rises by 4 + 8.
  localparam logic [LANES-1:0] PROBE_LANES[4] = '{8'h01, 8'h03, 8'h0F, 8'hFF};
  localparam int PROBE_COUNT = 12;
  localparam int PROBE_SETTLE = 40;
  localparam logic [LANES-1:0] HELD_LANES = 8'hFF;

  // Ports are sampled this long after a rising edge, and rst_n never moves
  // closer than PHASE_GUARD to an edge
  localparam realtime SAMPLE_DELAY = 10ps;
  localparam int PHASE_GUARD = 50;

  typedef enum int {
    CASE_MID_TRAFFIC,
    CASE_AGAIN,
    CASE_SOFT_AFTER_RST,
    CASE_SOFT
  } case_e;

  // ==========================================================================
  // One reset case, placed in stream beats before the stream is built
  // ==========================================================================

  class amr_reset_case;
    case_e  kind;
    int     again;
    int     sf_before;
    longint start_beat;
    int     hold;
    int     hold_again;
    int     setup_offset;
    int     soft_hold;

    // Release of rst_n that the data path follows, and the write that clears
    // SOFT_RST, both from start_beat
    function longint final_release();
      if (kind == CASE_SOFT) return -1;
      return hold + ((kind == CASE_AGAIN) ? again + hold_again : 0);
    endfunction

    // The earliest clearing write follows the setting write and one read of
    // SAT, so it completes 11 cycles after the release of rst_n, or 6 after
    // a setting write of its own
    function longint soft_clear();
      case (kind)
        CASE_SOFT_AFTER_RST: return hold + 11 + soft_hold;
        CASE_SOFT:           return 6 + soft_hold;
        default:             return -1;
      endcase
    endfunction

    // First beat that the data path takes
    function longint first_beat();
      if (kind inside {CASE_SOFT_AFTER_RST, CASE_SOFT})
        return start_beat + soft_clear() + SOFT_DATA_EDGE + 1;
      return start_beat + final_release() + DATA_EDGE + 1;
    endfunction

    function string name();
      case (kind)
        CASE_MID_TRAFFIC:    return "rst_n between packets";
        CASE_AGAIN:          return $sformatf("rst_n set again %0d edges after its release", again);
        CASE_SOFT_AFTER_RST: return "SOFT_RST set in the first access after rst_n";
        default:             return "SOFT_RST set and cleared between superframes";
      endcase
    endfunction
  endclass

  // ==========================================================================
  // Test
  // ==========================================================================

  // The register block leaves reset at edge 3 after rst_n, which is seen
  // only as PREADY at edge 4. PREADY and TVALID are sampled after each of
  // edges 1 to 6 of every release, and an APB access set up at or before
  // edge 3 must complete at edge 5. The data path's edge (5 after rst_n, 3
  // after the write that clears SOFT_RST) is seen through the SAT counter,
  // because its first converter beat is taken one edge later. The frame
  // controller, the output buffer and the count of framed symbols in flight
  // are checked only through the superframes delivered after each reset
  // and the counters at the end.
  class amr_test;
    static amr_rng rng;
    static int     period_ps;
    static int     releases;
    static int     edge_checks;
    static string  results[$];

    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);
      amr_reset_case  cases[$];

      rng = new(env.seed ^ 64'h7E57_0000_0000_0001);

      // Stimulus
      sc.n_data = N_DATA;
      if (!sc.imp.randomize() with {
            snr_db == 35;
            n_echo <= 1;
            irr_decidb >= 200;
            dc_re inside {[-8 : 8]};
            dc_im inside {[-8 : 8]};
            eps_milli inside {[-3000 : -500], [500 : 3000]};
            pn_linewidth_hz <= 100;
          })
        $fatal(1, "impairment constraints failed");
      sc.imp.apply(sc.channel);
      plan(sc, cases);

      // With HOLDOVER_MAX 0 in design and model, lock is lost early in each
      // gap, so no superframe is carried forward across a reset
      sc.rx_cfg.holdover_max = 0;
      sc.build();

      // Power-on reset and configuration
      env.start(sc);
      // A read set up before rst_n is set again waits through that reset,
      // for up to 18 cycles
      env.apb.max_wait = 32;
      power_on(env);
      env.configure();
      env.write_limits(LIMITS_NO_HOLDOVER);

      // Resets between superframes
      env.play_in_background();
      foreach (cases[i]) begin
        if (cases[i].kind inside {CASE_SOFT_AFTER_RST, CASE_SOFT}) soft_case(env, cases[i]);
        else rst_n_case(env, cases[i]);
      end
      wait (!env.driver.playing);
      env.drain();

      $display("test: %0d releases of rst_n, %0d edges sampled", releases, edge_checks);
      foreach (results[i]) $display("test: %s", results[i]);
      foreach (env.sc.stream.sf[i])
      if (env.sb.delivered_cycle.exists(i) && env.sb.delivered_cycle[i].exists(N_DATA - 1))
        $display("test: superframe %0d, last packet starts %0d cycles after its last sample", i,
                 env.sb.delivered_cycle[i][N_DATA-1] - env.driver.cycle_of(
                 env.sc.stream.sf[i].start + env.sc.stream.sf[i].samples()));
    endtask

    // ========================================================================
    // Plan
    // ========================================================================

    // Superframe 0 is cut by rst_n between its packets. Each of the next six
    // is followed, once it has left whole, by rst_n set again 1 to 6 edges
    // after its release. Superframe 7 is followed by rst_n and SOFT_RST set
    // at once, and superframe 8 by SOFT_RST alone. Superframes 9 and 10 run
    // back to back.
    static function void plan(amr_tb_scenario sc, ref amr_reset_case cases[$]);
      amr_model_superframe sf[SUPERFRAMES];

      for (int i = 0; i < SUPERFRAMES; i++) begin
        sf[i] = sc.add_sf(MOD_QAM64, (i == 0) ? EXPECT_ANY : EXPECT_ALL);
        if (i < SUPERFRAMES - 2) sc.add_gap(longint'(GAP_SLOTS) * N_SLOT);
        if (i > 0 && i < SUPERFRAMES - 1) sc.rx_cfg.fresh_sf.push_back(i);
      end

      for (int i = 0; i < SUPERFRAMES - 2; i++) begin
        amr_reset_case rc = new();
        longint        sf_end = (sf[i].start + sf[i].samples()) / LANES;
        rc.sf_before    = i;
        rc.kind         = (i == 0) ? CASE_MID_TRAFFIC : (i <= AGAIN_MAX) ? CASE_AGAIN :
            (i == AGAIN_MAX + 1) ? CASE_SOFT_AFTER_RST : CASE_SOFT;
        rc.again        = (rc.kind == CASE_AGAIN) ? i : 0;
        rc.start_beat   = sf_end + ((i == 0) ? MID_AFTER : WHOLE_AFTER);
        rc.hold         = rng.range(2, 8);
        rc.hold_again   = rng.range(2, 8);
        rc.setup_offset = int'(rng.range(0, 4)) - 1;
        rc.soft_hold    = rng.range(0, 12);
        sc.stream.reset_at.push_back(rc.first_beat() * LANES);
        cases.push_back(rc);
      end
    endfunction

    // ========================================================================
    // Helpers
    // ========================================================================

    static function int phase();
      return rng.range(PHASE_GUARD, period_ps - PHASE_GUARD);
    endfunction

    // Returns inside the period that follows rising edge cycle, at_ps after
    // the edge
    static task at_phase(amr_tb_env env, longint cycle, int at_ps);
      if (env.clock.cycle >= cycle)
        $fatal(1, "edge %0d already passed at cycle %0d", cycle, env.clock.cycle);
      while (env.clock.cycle < cycle - 1) @(negedge env.vif.clk);
      @(posedge env.vif.clk);
      #(at_ps * 1ps);
      if (env.clock.cycle != cycle) $fatal(1, "at cycle %0d, not %0d", env.clock.cycle, cycle);
    endtask

    static task release_rst_n(amr_tb_env env, longint cycle);
      int at_ps = phase();
      at_phase(env, cycle, at_ps);
      env.vif.rst_n = 1'b1;
      $display("test: rst_n released %0d ps after edge %0d", at_ps, cycle);
    endtask

    // rst_n alone in mid-traffic, with the bases of the end-of-test counts
    static task assert_rst_n(amr_tb_env env, longint cycle);
      int at_ps = phase();
      at_phase(env, cycle, at_ps);
      env.vif.rst_n = 1'b0;
      $display("test: rst_n set %0d ps after edge %0d", at_ps, cycle);
      env.monitor.cut();
      env.reset_cycles.push_back(env.clock.cycle);
      env.sb.note_reset(env.clock.cycle);
      env.sb.count_base = env.sb.complete_packets();
      env.drop_base = env.sb.expected_drops();
    endtask

    // The setup phase goes out on the falling edge of cycle setup_cycle
    static task placed_access(amr_tb_env env, longint setup_cycle, bit write, logic [11:0] addr,
                              logic [31:0] wdata, output logic [31:0] rdata, output bit slverr,
                              output longint done_cycle);
      @(negedge env.vif.clk);
      while (env.clock.cycle < setup_cycle) @(negedge env.vif.clk);
      if (env.clock.cycle != setup_cycle)
        $fatal(1, "access set up at cycle %0d, planned for %0d", env.clock.cycle, setup_cycle);
      env.apb.access(write, addr, wdata, rdata, slverr, 1);
      done_cycle = env.clock.cycle;
    endtask

    static function void check_access(amr_tb_env env, string what, longint release_cycle,
                                      longint done_cycle, logic [31:0] data,
                                      logic [31:0] expected, bit slverr);
      longint count = done_cycle - release_cycle;
      if (count != READY_EDGE + 1 || slverr || data !== expected)
        env.sb.fail($sformatf(
                    "%s: completes at edge %0d after the release with 0x%08h, PSLVERR %0d, expected edge %0d with 0x%08h",
                    what, count, data, slverr, READY_EDGE + 1, expected));
    endfunction

    static task read_sat(amr_tb_env env, output logic [31:0] value);
      env.apb.read(count_addr(EVENT_SAT), value);
    endtask

    // The probe is marked after the model has run and lands in an idle gap
    // of the stream, whose own samples must not saturate
    static function void mark_overrange(amr_tb_env env, longint cycle, logic [LANES-1:0] lanes);
      longint beat = cycle - env.driver.start_cycle;
      if (cycle <= env.clock.cycle + 1)
        $fatal(1, "overrange at cycle %0d marked at cycle %0d", cycle, env.clock.cycle);
      for (int l = 0; l < LANES; l++) begin
        if (env.sc.stream.sat_at(beat * LANES + l))
          $fatal(1, "stream sample %0d saturates inside the probe", beat * LANES + l);
        if (lanes[l]) env.sc.stream.ovr[beat*LANES+l] = 1'b1;
      end
    endfunction

    static function void mark_probe(amr_tb_env env, longint first_taken);
      foreach (PROBE_LANES[i]) mark_overrange(env, first_taken - 2 + i, PROBE_LANES[i]);
      for (longint c = first_taken + 2; c < first_taken + 2 + PROBE_SETTLE; c++)
        mark_overrange(env, c, '0);
    endfunction

    static task check_sat(amr_tb_env env, string what, logic [31:0] base, logic [31:0] expected);
      logic [31:0] value;
      read_sat(env, value);
      if (value - base != expected)
        env.sb.fail($sformatf("%s: SAT rose by %0d over the probe, expected %0d", what,
                              value - base, expected));
      results.push_back($sformatf("%s: SAT rose by %0d, expected %0d", what, value - base,
                                  expected));
    endtask

    // A value in IRQ_ENABLE that rst_n must clear
    static task arm_irq_enable(amr_tb_env env);
      logic [31:0] value = 32'(rng.range(1, IRQ_ENABLE_MASK));
      logic [31:0] data;
      env.apb.write(REG_IRQ_ENABLE, value);
      env.apb.read(REG_IRQ_ENABLE, data);
      if (data !== value)
        env.sb.fail($sformatf("IRQ_ENABLE reads 0x%08h after a write of 0x%08h", data, value));
    endtask

    // ========================================================================
    // Port watch after every release of rst_n
    // ========================================================================

    static task watch_releases(amr_tb_env env);
      forever begin
        @(posedge env.vif.rst_n);
        releases++;
        for (int count = 1; count <= WATCH_EDGES; count++) begin
          @(posedge env.vif.clk);
          #(SAMPLE_DELAY);
          if (env.vif.rst_n !== 1'b1) break;
          edge_checks++;
          if (env.vif.s_apb_pready !== (count >= READY_EDGE))
            env.sb.fail($sformatf("PREADY %b after edge %0d of the release at cycle %0d",
                                  env.vif.s_apb_pready, count, env.clock.cycle - count));
          if (env.vif.m_axis_tvalid !== 1'b0)
            env.sb.fail($sformatf("TVALID %b after edge %0d of the release at cycle %0d",
                                  env.vif.m_axis_tvalid, count, env.clock.cycle - count));
        end
      end
    endtask

    // ========================================================================
    // Power-on reset
    // ========================================================================

    // rst_n falls before the first edge, so that the random start state is
    // cleared asynchronously. A read of DET is set up while rst_n is low or
    // in the first cycles after it, and the probe is driven on the port
    // because the stream has not started.
    static task power_on(amr_tb_env env);
      realtime     first_edge;
      longint      release_cycle;
      longint      setup_cycle;
      longint      done_cycle;
      logic [31:0] data;
      bit          slverr;

      #100ps;
      env.vif.rst_n = 1'b0;
      fork
        watch_releases(env);
      join_none
      @(posedge env.vif.clk);
      first_edge = $realtime;
      @(posedge env.vif.clk);
      period_ps = int'(($realtime - first_edge) / 1ps);

      release_cycle = rng.range(6, 12);
      setup_cycle = release_cycle + int'(rng.range(0, 5)) - 2;
      fork
        placed_access(env, setup_cycle, 0, REG_DET, '0, data, slverr, done_cycle);
        release_rst_n(env, release_cycle);
        begin
          foreach (PROBE_LANES[i]) begin
            while (env.clock.cycle < release_cycle + DATA_EDGE - 2 + i) @(negedge env.vif.clk);
            env.vif.adc_rx_ovr = PROBE_LANES[i];
          end
          @(negedge env.vif.clk);
          env.vif.adc_rx_ovr = '0;
        end
      join
      check_access(env, "power-on reset, read of DET", release_cycle, done_cycle, data, DET_RESET,
                   slverr);
      results.push_back($sformatf(
                        "power-on reset released in cycle %0d, DET set up in cycle %0d, completed at edge %0d",
                        release_cycle, setup_cycle, done_cycle - release_cycle));

      env.clock.wait_until(release_cycle + DATA_EDGE + PROBE_SETTLE);
      check_sat(env, "power-on reset", '0, PROBE_COUNT);
      arm_irq_enable(env);
    endtask

    // ========================================================================
    // rst_n cases
    // ========================================================================

    // rst_n is set, released, set again again edges after that release where
    // the case asks for it, and released for good. A read of IRQ_ENABLE set
    // up around the first release waits for the last one and must complete
    // at edge 5 after it with the reset value.
    static task rst_n_case(amr_tb_env env, amr_reset_case rc);
      longint      start = env.driver.start_cycle + rc.start_beat;
      longint      first_release;
      longint      last_release;
      longint      setup_cycle;
      longint      done_cycle;
      logic [31:0] data;
      bit          slverr;
      bit          pending;
      int          sent;
      longint      planned;

      // Superframe before the reset, and a value for rst_n to clear
      env.clock.wait_until(start - 60);
      if (rc.kind != CASE_MID_TRAFFIC && !env.delivered_whole(rc.sf_before))
        env.sb.fail($sformatf("superframe %0d not delivered whole before the reset", rc.sf_before));
      arm_irq_enable(env);

      // A packet cut by rst_n is not judged by the scoreboard, so the
      // mid-traffic reset waits for a cycle with none open and TVALID low
      env.clock.wait_until(start - 1);
      if (rc.kind == CASE_MID_TRAFFIC) begin
        longint limit = start + SLOT_CYCLES;
        planned = start;
        while (env.clock.cycle < limit &&
               (env.monitor.open != null || env.vif.m_axis_tvalid !== 1'b0))
          @(negedge env.vif.clk);
        start = env.clock.cycle + 1;
        sent  = env.sb.delivered.exists(rc.sf_before) ? env.sb.delivered[rc.sf_before].size() : 0;
        if (sent == 0 || sent >= N_DATA)
          env.sb.fail($sformatf("%0d packets of superframe %0d out before the mid-traffic rst_n",
                                sent, rc.sf_before));
      end
      first_release = start + rc.hold;
      last_release  = first_release + ((rc.kind == CASE_AGAIN) ? rc.again + rc.hold_again : 0);
      pending       = rc.kind == CASE_AGAIN && rc.again <= READY_EDGE;
      setup_cycle   = first_release + rc.setup_offset;
      mark_probe(env, last_release + DATA_EDGE + 1);

      fork
        placed_access(env, setup_cycle, 0, REG_IRQ_ENABLE, '0, data, slverr, done_cycle);
        begin
          assert_rst_n(env, start);
          release_rst_n(env, first_release);
          if (rc.kind == CASE_AGAIN) begin
            assert_rst_n(env, first_release + rc.again);
            release_rst_n(env, last_release);
          end
        end
      join
      check_access(env, {rc.name(), ", read of IRQ_ENABLE"},
                   pending ? last_release : first_release, done_cycle, data, '0, slverr);
      if (rc.kind == CASE_MID_TRAFFIC)
        results.push_back($sformatf(
                           "%s: set in cycle %0d, %0d after the planned one, with %0d of %0d packets of superframe %0d out",
                           rc.name(), start, start - planned, sent, N_DATA, rc.sf_before));
      results.push_back($sformatf(
                        "%s: released in cycles %0d and %0d, IRQ_ENABLE set up %0d cycles from the first release, completed at edge %0d of the %s",
                        rc.name(), first_release, last_release, rc.setup_offset,
                        done_cycle - (pending ? last_release : first_release),
                        pending ? "last" : "first"));

      // A second access after the last release where the first completed
      // before rst_n was set again
      if (rc.kind == CASE_AGAIN && !pending) begin
        int offset = rng.range(2, 3);
        placed_access(env, last_release + offset, 0, REG_IRQ_ENABLE, '0, data, slverr, done_cycle);
        check_access(env, {rc.name(), ", second read of IRQ_ENABLE"}, last_release, done_cycle,
                     data, '0, slverr);
      end

      env.clock.wait_until(last_release + DATA_EDGE + PROBE_SETTLE);
      check_sat(env, rc.name(), '0, PROBE_COUNT);
      env.configure();
      env.write_limits(LIMITS_NO_HOLDOVER);
    endtask

    // ========================================================================
    // Soft reset cases
    // ========================================================================

    // After rst_n, the first access sets SOFT_RST, so the data path never
    // leaves reset until the write that clears it. Between superframes,
    // SOFT_RST is set and cleared alone. Every beat from the edge that
    // completes the setting write to the one before the data path's first
    // carries overrange on all lanes, and none of them may be counted.
    static task soft_case(amr_tb_env env, amr_reset_case rc);
      longint      start = env.driver.start_cycle + rc.start_beat;
      longint      release_cycle = start + rc.hold;
      longint      set_cycle;
      longint      clear_cycle = start + rc.soft_clear();
      longint      done_cycle;
      logic [31:0] data;
      logic [31:0] base;
      bit          slverr;

      env.clock.wait_until(start - 60);
      if (!env.delivered_whole(rc.sf_before))
        env.sb.fail($sformatf("superframe %0d not delivered whole before the reset", rc.sf_before));
      if (rc.kind == CASE_SOFT) read_sat(env, base);
      else base = '0;
      env.clock.wait_until(start - 8);

      set_cycle = (rc.kind == CASE_SOFT) ? start : release_cycle + READY_EDGE + 1;
      for (longint c = (rc.kind == CASE_SOFT) ? set_cycle : release_cycle + 2;
           c < clear_cycle + SOFT_DATA_EDGE - 1; c++)
        mark_overrange(env, c, HELD_LANES);
      mark_probe(env, clear_cycle + SOFT_DATA_EDGE + 1);

      // Setting write
      if (rc.kind == CASE_SOFT) begin
        placed_access(env, set_cycle - 2, 1, REG_CTRL,
                      (32'd1 << CTRL_ENABLE) | (32'd1 << CTRL_SOFT_RST), data, slverr,
                      done_cycle);
        if (done_cycle != set_cycle || slverr)
          env.sb.fail($sformatf("SOFT_RST write completes at cycle %0d, PSLVERR %0d, expected %0d",
                                done_cycle, slverr, set_cycle));
      end else begin
        fork
          placed_access(env, release_cycle + rc.setup_offset, 1, REG_CTRL,
                        (32'd1 << CTRL_ENABLE) | (32'd1 << CTRL_SOFT_RST), data, slverr,
                        done_cycle);
          begin
            assert_rst_n(env, start);
            release_rst_n(env, release_cycle);
          end
        join
        check_access(env, "rst_n, write that sets SOFT_RST", release_cycle, done_cycle, '0, '0,
                     slverr);
      end
      env.reset_cycles.push_back(set_cycle);
      env.sb.note_reset(set_cycle);

      // Nothing taken while SOFT_RST is held
      placed_access(env, set_cycle + 1, 0, count_addr(EVENT_SAT), '0, data, slverr, done_cycle);
      if (data != base)
        env.sb.fail($sformatf("%s: SAT rose by %0d while SOFT_RST was held", rc.name(),
                              data - base));

      // Clearing write
      placed_access(env, clear_cycle - 2, 1, REG_CTRL, 32'd1 << CTRL_ENABLE, data, slverr,
                    done_cycle);
      if (done_cycle != clear_cycle || slverr)
        env.sb.fail($sformatf("SOFT_RST cleared at cycle %0d, PSLVERR %0d, expected %0d",
                              done_cycle, slverr, clear_cycle));
      results.push_back($sformatf(
                        "%s: SOFT_RST set at edge %0d, cleared at edge %0d, data path's first beat expected at edge %0d",
                        rc.name(), set_cycle, clear_cycle, clear_cycle + SOFT_DATA_EDGE + 1));

      env.clock.wait_until(clear_cycle + SOFT_DATA_EDGE + PROBE_SETTLE);
      check_sat(env, rc.name(), base, PROBE_COUNT);
      if (rc.kind == CASE_SOFT_AFTER_RST) begin
        env.configure();
        env.write_limits(LIMITS_NO_HOLDOVER);
      end
    endtask
  endclass
endpackage
