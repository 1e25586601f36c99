// ============================================================================
// tb.sv : frame detector statistics over two paths
// ============================================================================

`timescale 1ns / 1ps

module tb;
  import amr_pkg::*;
  import amr_det_tb_pkg::*;

  // ==========================================================================
  // Clock, interface and design
  // ==========================================================================

  `include "amr_det_tb_harness.svh"

  initial begin
    #8000000;
    $fatal(1, "watchdog: the test did not finish");
  end

  // ==========================================================================
  // Groups and draws
  // ==========================================================================

  localparam int DATA_SLOTS = 2;
  localparam int MAX_LATENCY = 71;
  localparam int NOISE_SLOTS = 200;
  localparam int NOISE_STRETCH = 10;
  localparam real NOISE_SNR_DB = 10.0;
  localparam real COARSE_BUDGET = 0.25;

  // Strict groups must report every sync on the path that the first-path
  // rule names. The band of that rule is stated from 15 dB SNR up, so at
  // 10 dB a report on either path counts where that path may be the
  // strongest or the earlier path may be taken.
  typedef struct {
    string name;
    real   snr_db;
    int    found_min;
    bit    strict;
  } group_t;

  // ratio is the earlier path's amplitude over the later path's
  typedef struct {
    int  group;
    int  delay;
    real ratio;
    real phase;
    bit  near_equal;
    real eps;
    real irr_db;
    real level_db;
    int  lead;
  } draw_t;

  group_t groups[$];
  draw_t  draws [$];
  int     group_sent[$];

  function automatic draw_t near_equal_draw(int group);
    draw_t d;
    d.group      = group;
    d.delay      = $urandom_range(160, 96);
    d.ratio      = rand_range(0.98, 1.02);
    d.phase      = rand_unit();
    d.near_equal = 1'b1;
    return d;
  endfunction

  // Either path the weaker, by 0 to 15 dB in power
  function automatic draw_t any_level_draw(int group);
    draw_t d;
    d.group      = group;
    d.delay      = $urandom_range(255, 8);
    d.ratio      = $pow(10.0, -rand_range(0.0, 15.0) / 20.0);
    d.phase      = rand_unit();
    d.near_equal = (d.delay >= 96 && d.delay <= 160 && d.ratio >= 0.98);
    if ($urandom_range(1)) d.ratio = 1.0 / d.ratio;
    return d;
  endfunction

  function automatic void add_group(string name, real snr_db, int found_min, bit strict);
    group_t g;
    g.name      = name;
    g.snr_db    = snr_db;
    g.found_min = found_min;
    g.strict    = strict;
    groups.push_back(g);
    group_sent.push_back(0);
  endfunction

`ifdef DET_STATS_TWO_PATH_SWEEP
  localparam int POINT_DRAWS = 8;
  localparam int NEAR_EQUAL_DRAWS = 200;
  int  sweep_delay[] = '{40, 96, 112, 131, 160, 200};
  real sweep_ratio[] = '{0.8, 0.9, 0.95, 0.98, 1.0, 1.02};

  function automatic void plan();
    draw_t d;
    foreach (sweep_delay[i]) begin
      foreach (sweep_ratio[j]) begin
        add_group($sformatf("%0d apart, ratio %.2f, 35 dB", sweep_delay[i], sweep_ratio[j]), 35.0,
                  POINT_DRAWS, 1'b1);
        for (int k = 0; k < POINT_DRAWS; k++) begin
          d.group      = groups.size() - 1;
          d.delay      = sweep_delay[i];
          d.ratio      = sweep_ratio[j];
          d.phase      = rand_unit();
          d.near_equal = (d.delay >= 96 && d.delay <= 160 && d.ratio >= 0.98);
          draws.push_back(d);
        end
      end
    end
    add_group("near-equal 96 to 160 apart, 10 dB", 10.0, 198, 1'b0);
    for (int k = 0; k < NEAR_EQUAL_DRAWS; k++) draws.push_back(near_equal_draw(groups.size() - 1));
  endfunction
`else
  // Half of every group near-equal and 96 to 160 apart, alternating with
  // draws of any level and spacing
  localparam int GROUP_DRAWS = 200;

  function automatic void plan();
    add_group("35 dB", 35.0, GROUP_DRAWS, 1'b1);
    add_group("10 dB", 10.0, 198, 1'b0);
    foreach (groups[g]) begin
      for (int k = 0; k < GROUP_DRAWS; k++) begin
        draws.push_back((k % 2 == 0) ? near_equal_draw(g) : any_level_draw(g));
      end
    end
  endfunction
`endif

  function automatic string draw_text(int i);
    return $sformatf(
        "preamble %0d, %0d apart, ratio %.3f (%.2f dB), phase %.3f turn, eps %.3f, image rejection %.1f dB, level %.1f dB, lead %0d",
        i, draws[i].delay, draws[i].ratio, 20.0 * $log10(draws[i].ratio), draws[i].phase,
        draws[i].eps, draws[i].irr_db, draws[i].level_db, draws[i].lead);
  endfunction

  // ==========================================================================
  // Paths that a report may name
  // ==========================================================================

  // The metric factor of 4 of the band lets a path with 1/4 of the other
  // path's power or more be the strongest by its metric.
  function automatic bit later_may_be_strongest(int i);
    return draws[i].ratio <= 2.0;
  endfunction

  // At 35 dB an earlier path with 1/4 of the later path's power or more is
  // always taken. Within 64 samples of a stronger later path, that path's
  // pair can mask the earlier path's correlation below the floor, and the
  // later path is then reported instead.
  function automatic bit later_allowed(int i);
    if (!later_may_be_strongest(i)) return 0;
    if (!groups[draws[i].group].strict) return 1;
    if (draws[i].ratio < 0.5) return 1;
    return draws[i].delay <= 64 && draws[i].ratio < 1.0;
  endfunction

  // ==========================================================================
  // Run and checks
  // ==========================================================================

  initial begin
    det_stimulus   stim;
    det_scoreboard board;
    det_scoreboard noise_board;
    det_env        env;
    det_scene      scene;
    real           earlier_gain;
    real           later_gain;
    int            preamble_reports;
    int            unmatched;
    int            reports_of     [$];
    int            found          [$];
    int            near_sent      [$];
    int            near_found     [$];
    int            on_earlier     [$];
    int            one_off        [$];
    int            on_later       [$];
    int            missed         [$];
    int            doubled        [$];
    int            misplaced      [$];
    int            coarse_over    [$];
    real           worst_coarse   [$];
    int            failures;

    idle_start();
    new_bench(MAX_LATENCY, stim, board, scene);
    plan();

    // Preambles, each after data slots through the same channel
    foreach (draws[i]) begin
      automatic draw_t d = draws[i];
      automatic int k = group_sent[d.group];
      if (k % 6 == 0) scene.eps = ($urandom_range(1) ? 4.49 : -4.49);
      else if (k % 6 == 1)
        scene.eps = real'($urandom_range(8)) - 4.0 + ($urandom_range(1) ? 0.49 : -0.49);
      else scene.eps = rand_range(-4.49, 4.49);
      if (scene.eps > 4.49) scene.eps = 4.49;
      if (scene.eps < -4.49) scene.eps = -4.49;
      group_sent[d.group]++;

      earlier_gain = d.ratio / $sqrt(1.0 + d.ratio ** 2);
      later_gain   = 1.0 / $sqrt(1.0 + d.ratio ** 2);
      scene.tap_delay.delete();
      scene.tap_gain.delete();
      scene.tap_delay.push_back(0);
      scene.tap_gain.push_back(c_scale(c_expj(d.phase), earlier_gain));
      scene.tap_delay.push_back(d.delay);
      scene.tap_gain.push_back(c_make(later_gain, 0.0));
      scene.snr_db   = groups[d.group].snr_db;
      scene.phase0   = rand_unit();
      scene.level_db = rand_range(-15.0, -9.0);
      d.irr_db       = rand_range(6.0, 24.4);
      scene.set_image(d.irr_db, rand_unit());
      d.lead     = $urandom_range(255);
      d.eps      = scene.eps;
      d.level_db = scene.level_db;
      draws[i]   = d;
      stim.add_preamble(scene, DATA_SLOTS, 2 * SLOT, d.lead);
      board.expect_sync(stim.sync_end[$], scene.eps, 1'b1);
    end
    stim.pad();

    env = new(vif, stim, board);
    run_from_reset(env, board);
    preamble_reports = board.reported_end.size();

    // Noise alone, in stretches of ten slots, against a scoreboard that
    // expects nothing
    stim = new();
    noise_board = new(MAX_LATENCY);
    for (int i = 0; i < NOISE_SLOTS / NOISE_STRETCH; i++) begin
      scene.snr_db   = NOISE_SNR_DB;
      scene.level_db = rand_range(-15.0, -9.0);
      stim.add_slots(scene, NOISE_STRETCH, 1'b1);
    end
    env.stim     = stim;
    env.board    = noise_board;
    env.beat_pos = 0;
    env.beat_stamp.delete();
    env.beat_time.delete();
    env.run();

    // Reports of each preamble
    unmatched = 0;
    foreach (draws[i]) reports_of.push_back(0);
    for (int r = 0; r < preamble_reports; r++) begin
      automatic bit matched = 1'b0;
      foreach (draws[i]) begin
        if (board.accepts(i, board.reported_end[r])) begin
          reports_of[i]++;
          matched = 1'b1;
        end
      end
      unmatched += !matched;
    end

    foreach (groups[g]) begin
      found.push_back(0);
      near_sent.push_back(0);
      near_found.push_back(0);
      on_earlier.push_back(0);
      one_off.push_back(0);
      on_later.push_back(0);
      missed.push_back(0);
      doubled.push_back(0);
      misplaced.push_back(0);
      coarse_over.push_back(0);
      worst_coarse.push_back(0.0);
    end

    // Each first report against the paths. The strongest path arrives on a
    // sample and must be exact, and an earlier path taken as the first path
    // may lie one sample off.
    foreach (draws[i]) begin
      automatic int g = draws[i].group;
      automatic longint earlier_end = board.expect_end[i];
      automatic longint later_end = earlier_end + draws[i].delay;
      automatic longint seen = board.seen_end[i];
      automatic real error = abs_real(board.seen_coarse[i] - draws[i].eps);
      automatic bit placed = 1'b1;

      near_sent[g] += draws[i].near_equal;
      if (seen < 0) begin
        missed[g]++;
        $display("  missed: %s", draw_text(i));
        continue;
      end
      if (seen == earlier_end) begin
        on_earlier[g]++;
      end else if (seen >= earlier_end - 1 && seen <= earlier_end + 1 &&
                   later_may_be_strongest(i)) begin
        on_earlier[g]++;
        one_off[g]++;
      end else if (seen == later_end && later_allowed(i)) begin
        on_later[g]++;
      end else begin
        placed = 1'b0;
        misplaced[g]++;
        $display("  wrong path: end %0d samples from the earlier path, %s", seen - earlier_end,
                 draw_text(i));
      end
      if (reports_of[i] > 1) begin
        doubled[g]++;
        $display("  %0d reports: %s", reports_of[i], draw_text(i));
      end
      if (placed && reports_of[i] == 1) begin
        found[g]++;
        near_found[g] += draws[i].near_equal;
      end
      if (error > worst_coarse[g]) worst_coarse[g] = error;
      if (error > COARSE_BUDGET) begin
        coarse_over[g]++;
        $display("  coarse %.3f for %.3f: %s", board.seen_coarse[i], draws[i].eps, draw_text(i));
      end
    end

    // Summary
    foreach (groups[g]) begin
      $display("group %s: found %0d of %0d, near-equal 96 to 160 apart %0d of %0d", groups[g].name,
               found[g], group_sent[g], near_found[g], near_sent[g]);
      $display("  on the earlier path %0d (%0d one sample off), on the later path %0d",
               on_earlier[g], one_off[g], on_later[g]);
      $display("  missed %0d, reported twice %0d, wrong path %0d, coarse over budget %0d, worst coarse error %.3f",
               missed[g], doubled[g], misplaced[g], coarse_over[g], worst_coarse[g]);
    end
    $display("noise-only slots %0d, reports %0d", NOISE_SLOTS, noise_board.reported_end.size());
    $display("reports matching no preamble %0d, worst latency %0d cycles", unmatched,
             board.worst_latency);

    // Verdict, one line for each check that fails
    failures = 0;
    foreach (groups[g]) begin
      if (found[g] < groups[g].found_min) begin
        failures++;
        $error("check: group %s found %0d of %0d, fewer than %0d", groups[g].name, found[g],
               group_sent[g], groups[g].found_min);
      end
      if (doubled[g] != 0 || misplaced[g] != 0) begin
        failures++;
        $error("check: group %s has %0d preambles reported twice and %0d on the wrong path",
               groups[g].name, doubled[g], misplaced[g]);
      end
      if (coarse_over[g] != 0) begin
        failures++;
        $error("check: group %s has %0d coarse offsets over budget, worst error %.3f subcarrier",
               groups[g].name, coarse_over[g], worst_coarse[g]);
      end
    end
    if (noise_board.reported_end.size() != 0 || unmatched != 0) begin
      failures++;
      $error("check: false reports, %0d in the noise-only slots and %0d among the preambles",
             noise_board.reported_end.size(), unmatched);
    end
    if (board.late + noise_board.late != 0) begin
      failures++;
      $error("check: %0d reports late", board.late + noise_board.late);
    end
    if (failures == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", failures);
    $finish;
  end

endmodule
