// ============================================================================
// tb.sv : frame detector detection rate and false reports at 10 dB SNR
// ============================================================================

`timescale 1ns / 1ps

module tb;
  import amr_pkg::*;
  import amr_det_tb_pkg::*;

  // ==========================================================================
  // Clock, interface and design
  // ==========================================================================

  `include "amr_det_tb_harness.svh"

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    #5000000;
    $fatal(1, "watchdog: the test did not finish");
  end

  // ==========================================================================
  // Trials
  // ==========================================================================

  localparam int PREAMBLES = 200;
  localparam int NOISE_SLOTS = 200;
  localparam int NOISE_STRETCH = 10;
  localparam real SNR_DB = 10.0;

`ifdef DET_STATS_ECHO
  // A first path up to 255 samples ahead delays the report
  localparam int MAX_LATENCY = 71;

  // ==========================================================================
  // One echo within the prefix
  // ==========================================================================

  // The echo lies 1 to 255 samples from the main path, ahead of it or
  // behind, at 15 dB below it up to equal power. Each delay is kept as an
  // offset from the sync end of the earlier path.
  int  rule_delay     [$];
  int  strongest_delay[$];
  int  echo_delay     [$];
  bit  echo_ahead     [$];
  real echo_db        [$];
  real echo_turns     [$];
  real level_db       [$];

  function automatic void one_echo(det_scene scene);
    int  delay = $urandom_range(255, 1);
    bit  ahead = $urandom_range(1);
    real power_db = rand_range(-15.0, 0.0);
    real power = $pow(10.0, power_db / 10.0);
    int  main_at = ahead ? delay : 0;
    real main_phase = rand_unit();
    real echo_phase = rand_unit();

    scene.tap_delay.delete();
    scene.tap_gain.delete();
    scene.tap_delay.push_back(main_at);
    scene.tap_gain.push_back(c_scale(c_expj(main_phase), $sqrt(1.0 / (1.0 + power))));
    scene.tap_delay.push_back(ahead ? 0 : delay);
    scene.tap_gain.push_back(c_scale(c_expj(echo_phase), $sqrt(power / (1.0 + power))));

    // Reports are matched within a segment of the earlier path when it has
    // an eighth of the main path's power, else of the main path
    strongest_delay.push_back(main_at);
    rule_delay.push_back((ahead && delay >= 8 && power >= 0.125) ? 0 : main_at);
    echo_delay.push_back(delay);
    echo_ahead.push_back(ahead);
    echo_db.push_back(power_db);
    echo_turns.push_back(echo_phase - main_phase - $floor(echo_phase - main_phase));
  endfunction

  function automatic string echo_text(int i);
    return $sformatf("echo %0d samples %s at %.1f dB", echo_delay[i],
                     echo_ahead[i] ? "ahead" : "behind", echo_db[i]);
  endfunction

  // Whole draw of a preamble, with its report
  function automatic string draw_text(det_scoreboard board, int i);
    longint earlier_end = board.expect_end[i] - rule_delay[i];
    string  seen_text = "no report";
    if (board.seen_end[i] >= 0) begin
      seen_text = $sformatf("reported %0d from the earlier path, coarse %.3f",
                            board.seen_end[i] - earlier_end, board.seen_coarse[i]);
    end
    return $sformatf("%s, echo phase %.3f turn, eps %.3f, level %.1f dB, sync end %0d lane %0d, %s",
                     echo_text(i), echo_turns[i], board.expect_eps[i], level_db[i], earlier_end,
                     earlier_end % LANES, seen_text);
  endfunction
`else
  localparam int MAX_LATENCY = 48;
`endif

  // Cycles armed by the plateau while only noise is driven. The hold of the
  // last preamble's plateau may reach 48 beats into the noise.
  int noise_armed;
  bit in_noise;

  always @(posedge clk) if (in_noise && u_dut.lag_armed) noise_armed++;

  initial begin
    det_stimulus   stim;
    det_scoreboard board;
    det_env        env;
    det_scene      scene;
    int            noise_false;
    int            preamble_false;
    int            failures;
`ifdef DET_STATS_ECHO
    int            misplaced;
    int            misplaced_before;
    bit            coarse_off;
    int            first_taken;
    int            one_off;
    int            on_strongest;
    int            on_echo;
    int            unseparated;
    longint        earlier_end;
    longint        strongest_end;
    longint        echo_end;
    longint        seen;
    bit            either_strongest;
    int            misses;
    int            strongest_counts;
    int            search_caused;
    longint        moved_to;
    longint        at;
    bit            counted[longint];
`endif

    cfg.threshold   = 16'h2666;
    cfg.plateau_min = 8'd48;
    vif.rst_n       = 1'b1;
    vif.valid       = 1'b0;
    vif.beat        = '0;
    vif.cycle       = '0;

    stim            = new();
    board           = new(MAX_LATENCY);
    scene           = new();

    // Each trial is a data slot, the sync and the whole pair. Offsets cover
    // the range, with every sixth at 0.49 beside an integer step and every
    // sixth at the ends; image rejection is drawn from 6 to 24.4 dB.
    for (int i = 0; i < PREAMBLES; i++) begin
      if (i % 6 == 0) scene.eps = ($urandom_range(1) ? 4.49 : -4.49);
      else if (i % 6 == 1)
        scene.eps = real'($urandom_range(8)) - 4.0 + ($urandom_range(1) ? 0.49 : -0.49);
      else scene.eps = rand_range(-4.49, 4.49);
      if (scene.eps > 4.49) scene.eps = 4.49;
      if (scene.eps < -4.49) scene.eps = -4.49;
      scene.phase0   = rand_unit();
      scene.snr_db   = SNR_DB;
      scene.level_db = rand_range(-15.0, -9.0);
      scene.set_image(rand_range(6.0, 24.4), rand_unit());
`ifdef DET_STATS_ECHO
      one_echo(scene);
      level_db.push_back(scene.level_db);
      stim.add_preamble(scene, 1, 2 * SLOT, $urandom_range(255));
      board.expect_sync(stim.sync_end[$] + rule_delay[i], scene.eps, 1'b1);
`else
      scene.random_multipath();
      stim.add_preamble(scene, 1, 2 * SLOT, $urandom_range(255));
      board.expect_sync(stim.sync_end[$], scene.eps, 1'b1);
`endif
    end

    env = new(vif, stim, board);
    #0.1 vif.rst_n = 1'b0;
    repeat (4) @(posedge clk);
    env.run();
    board.finish();
    preamble_false = board.false_alarm;

`ifdef DET_STATS_ECHO
    // Every report against the two paths. The strongest path arrives on a
    // sample, so its end must be exact. An earlier path 8 to 255 samples
    // ahead of it may be taken at this SNR, and its end may then be one
    // sample off. Paths less than 8 samples apart are not separated, so the
    // end of either is taken within one sample.
    //
    // The paths are ordered by their metrics, not their powers. The band at
    // the ports lets the two differ by a factor of 4 (a metric ratio of 1/8
    // against a power of 1/32), so an echo behind with 1/4 of the main
    // path's power or more may be the strongest path, and the main path is
    // then a first path ahead of it.
    misplaced    = 0;
    first_taken  = 0;
    one_off      = 0;
    on_strongest = 0;
    on_echo      = 0;
    unseparated  = 0;
    foreach (board.expect_end[i]) begin
      earlier_end = board.expect_end[i] - rule_delay[i];
      strongest_end = earlier_end + strongest_delay[i];
      echo_end = earlier_end + (echo_ahead[i] ? 0 : echo_delay[i]);
      either_strongest = !echo_ahead[i] && echo_db[i] >= -6.02;
      seen = board.seen_end[i];
      misplaced_before = misplaced;
      if (seen < 0) begin
        $display("  missed with an %s", echo_text(i));
      end else if (seen == strongest_end - SEG || seen == echo_end - SEG) begin
        misplaced++;
        $display("  end one segment ahead of a path reported with an %s", echo_text(i));
      end else if (echo_delay[i] < 8) begin
        if ((seen >= strongest_end - 1 && seen <= strongest_end + 1) ||
            (seen >= echo_end - 1 && seen <= echo_end + 1)) begin
          unseparated++;
        end else begin
          misplaced++;
          $display("  end %0d samples from the earlier path reported with an %s",
                   seen - earlier_end, echo_text(i));
        end
      end else if (seen == strongest_end) begin
        on_strongest++;
      end else if (echo_ahead[i] && seen >= echo_end - 1 && seen <= echo_end + 1) begin
        first_taken++;
        one_off += (seen != echo_end);
      end else if (either_strongest && seen >= strongest_end - 1 && seen <= strongest_end + 1) begin
        first_taken++;
        one_off++;
        $display("  main path one sample off as a first path with an %s", echo_text(i));
      end else if (either_strongest && seen == echo_end) begin
        on_echo++;
        $display("  echo behind reported as the strongest path with an %s", echo_text(i));
      end else begin
        misplaced++;
        $display("  end %0d samples from the earlier path reported with an %s",
                 seen - earlier_end, echo_text(i));
      end

      // Draw of every preamble missed, misplaced or over the coarse budget
      coarse_off = seen >= 0 && abs_real(board.seen_coarse[i] - board.expect_eps[i]) > 0.25;
      if (seen < 0 || misplaced != misplaced_before || coarse_off) begin
        $display("  draw %0d: %s", i, draw_text(board, i));
      end
    end

    // Miss record. A miss is laid on the first-path search when a report on
    // the strongest path would not have counted, or when a report that
    // counted for no preamble lies where the search moves one, 7 to 256
    // samples ahead of a path that may be the strongest.
    misses           = 0;
    strongest_counts = 0;
    search_caused    = 0;
    foreach (board.seen_end[i]) if (board.seen_end[i] >= 0) counted[board.seen_end[i]] = 1;
    foreach (board.expect_end[i]) begin
      bit would_count;
      earlier_end = board.expect_end[i] - rule_delay[i];
      strongest_end = earlier_end + strongest_delay[i];
      echo_end = earlier_end + (echo_ahead[i] ? 0 : echo_delay[i]);
      either_strongest = !echo_ahead[i] && echo_db[i] >= -6.02;
      if (board.seen_end[i] >= 0) continue;
      misses++;
      would_count = board.accepts(i, strongest_end);
      strongest_counts += would_count;
      moved_to = -1;
      for (int r = 0; r < board.reported_end.size(); r++) begin
        at = board.reported_end[r];
        if (counted.exists(at)) continue;
        if (at >= strongest_end - SEG && at <= strongest_end - 7) moved_to = strongest_end - at;
        if (either_strongest && at >= echo_end - SEG && at <= echo_end - 7) moved_to = echo_end - at;
      end
      if (!would_count || moved_to >= 0) search_caused++;
      $display("  miss record: %s, a report on the strongest path would %s, %s", echo_text(i),
               would_count ? "have counted" : "not have counted",
               (moved_to >= 0) ? $sformatf(
               "reported %0d samples ahead of a strongest path by the first-path search", moved_to)
               : (would_count ? "no report near it" : "first path not taken"));
    end
`endif

    // Noise alone at the same noise level, in stretches of ten slots
    stim = new();
    for (int i = 0; i < NOISE_SLOTS / NOISE_STRETCH; i++) begin
      scene.snr_db   = SNR_DB;
      scene.level_db = rand_range(-15.0, -9.0);
      stim.add_slots(scene, NOISE_STRETCH, 1'b1);
    end
    env.stim = stim;
    env.beat_pos = 0;
    env.beat_stamp.delete();
    env.beat_time.delete();
    env.quiet = 1'b0;
    noise_armed = 0;
    in_noise = 1'b1;
    env.run();
    in_noise = 1'b0;
    noise_false = board.false_alarm - preamble_false;

    $display("preambles found %0d of %0d, exact %0d, false reports %0d", board.found, PREAMBLES,
             board.exact, preamble_false);
    $display("noise-only slots %0d, reports %0d, cycles armed %0d", NOISE_SLOTS, noise_false,
             noise_armed);
    $display("worst coarse error %.3f subcarrier, over budget %0d, worst latency %0d cycles",
             board.worst_coarse, board.coarse_over, board.worst_latency);
`ifdef DET_STATS_ECHO
    $display("echo channel: %0d on the strongest path, %0d on a first path (%0d one sample off), %0d on an echo behind, %0d on paths under 8 apart, %0d elsewhere",
             on_strongest, first_taken, one_off, on_echo, unseparated, misplaced);
    $display("misses %0d: %0d would have counted on the strongest path, %0d caused by the first-path search",
             misses, strongest_counts, search_caused);
`endif

    // Verdict, one line for each check that fails
    failures = 0;
    if (board.found < 198) begin
      failures++;
      $error("check: %0d of %0d preambles found, fewer than 198", board.found, PREAMBLES);
    end
    if (noise_false != 0 || preamble_false != 0) begin
      failures++;
      $error("check: false reports, %0d in the noise slots and %0d among the preambles",
             noise_false, preamble_false);
    end
    if (noise_armed >= 100) begin
      failures++;
      $error("check: armed for %0d cycles in the noise slots, 100 or more", noise_armed);
    end
    if (board.coarse_over != 0) begin
      failures++;
      $error("check: %0d coarse offsets over budget, worst error %.3f subcarrier",
             board.coarse_over, board.worst_coarse);
    end
    if (board.late != 0) begin
      failures++;
      $error("check: %0d reports late", board.late);
    end
`ifdef DET_STATS_ECHO
    if (misplaced != 0) begin
      failures++;
      $error("check: %0d reports away from every path", misplaced);
    end
    if (search_caused != 0) begin
      failures++;
      $error("check: %0d misses caused by the first-path search", search_caused);
    end
`else
    if (board.exact != board.found) begin
      failures++;
      $error("check: %0d of %0d reports not exact", board.found - board.exact, board.found);
    end
`endif
    if (failures == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", failures);
    $finish;
  end

endmodule
