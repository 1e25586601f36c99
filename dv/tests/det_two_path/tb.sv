// ============================================================================
// tb.sv : frame detector over two paths of equal level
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
    #4000000;
    $fatal(1, "watchdog: the test did not finish");
  end

  // ==========================================================================
  // Draws
  // ==========================================================================

  // Each preamble runs over two paths whose amplitudes differ by 3 % or
  // less. The strongest path is the one of the higher metric, so either
  // path may be reported: the earlier within one sample as a first path or
  // exactly as the strongest, the later exactly as the strongest.
  typedef struct {
    int  group;
    int  delay;
    real snr_db;
    real phase;
  } draw_t;

`ifdef DET_TWO_PATH_NULL
  // Paths 40 samples apart, the earlier at 3/4 of a half turn, which puts
  // the sync tones 96 and 352 in exact nulls of the channel, or at a half
  // turn, which puts tones 256 and 512 in nulls
  localparam int GROUPS = 4;
  localparam int PER_GROUP = 16;
  localparam int FOUND_MIN = 15;
  localparam int DELAY = 40;
  localparam real EPS = 1.3;
  real group_phase[GROUPS] = '{0.75 * PI, PI, 0.75 * PI, 0.75 * PI};
  real group_snr  [GROUPS] = '{20.0, 20.0, 30.0, 13.6};
`else
  // Paths 60 to 79 samples apart at 10 to 16 dB SNR
  localparam int GROUPS = 1;
  localparam int PER_GROUP = 40;
  localparam int FOUND_MIN = 39;
`endif

  draw_t draws[$];

  initial begin
    det_stimulus   stim;
    det_scoreboard board;
    det_env        env;
    det_scene      scene;
    draw_t         d;
    real           weaker;
    bit            later_weaker;
    real           earlier_gain;
    real           later_gain;
    longint        earlier_end;
    longint        seen;
    int            found        [GROUPS];
    int            misplaced;
    int            short_groups;

    idle_start();
    new_bench(71, stim, board, scene);

    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i < PER_GROUP; i++) begin
        d.group = g;
`ifdef DET_TWO_PATH_NULL
        d.delay   = DELAY;
        d.snr_db  = group_snr[g];
        d.phase   = group_phase[g];
        scene.eps = EPS;
        weaker    = 1.0;
`else
        d.delay   = $urandom_range(79, 60);
        d.snr_db  = rand_range(10.0, 16.0);
        d.phase   = 2.0 * PI * rand_unit();
        scene.eps = rand_range(-4.49, 4.49);
        weaker    = rand_range(0.97, 1.0);
`endif
        later_weaker = $urandom_range(1);
        earlier_gain = (later_weaker ? 1.0 : weaker) / $sqrt(1.0 + weaker ** 2);
        later_gain   = (later_weaker ? weaker : 1.0) / $sqrt(1.0 + weaker ** 2);
        scene.tap_delay.delete();
        scene.tap_gain.delete();
        scene.tap_delay.push_back(0);
        scene.tap_gain.push_back(c_scale(c_expj(d.phase / (2.0 * PI)), earlier_gain));
        scene.tap_delay.push_back(d.delay);
        scene.tap_gain.push_back(c_make(later_gain, 0.0));
        scene.snr_db   = d.snr_db;
        scene.phase0   = rand_unit();
        scene.level_db = rand_range(-15.0, -9.0);
        scene.set_image(rand_range(6.0, 24.4), rand_unit());
        stim.add_preamble(scene, 1, 2 * SLOT, $urandom_range(255));
        board.expect_sync(stim.sync_end[$], scene.eps, 1'b1);
        draws.push_back(d);
      end
    end
    stim.pad();

    env = new(vif, stim, board);
    run_from_reset(env, board);

    // Every report against the two paths
    misplaced = 0;
    foreach (found[g]) found[g] = 0;
    foreach (draws[i]) begin
      earlier_end = board.expect_end[i];
      seen = board.seen_end[i];
      if (seen < 0) begin
        $display("  missed: %0d apart, %.1f dB SNR, phase %.2f", draws[i].delay, draws[i].snr_db,
                 draws[i].phase);
      end else if ((seen >= earlier_end - 1 && seen <= earlier_end + 1) ||
                   seen == earlier_end + draws[i].delay) begin
        found[draws[i].group]++;
      end else begin
        misplaced++;
        $display("  end %0d samples from the earlier path, %0d apart", seen - earlier_end,
                 draws[i].delay);
      end
    end

    short_groups = 0;
    foreach (found[g]) begin
      $display("group %0d: found %0d of %0d", g, found[g], PER_GROUP);
      if (found[g] < FOUND_MIN) short_groups++;
    end
    $display("reports %0d, false or second reports %0d, misplaced %0d, coarse over budget %0d",
             env.reports, board.false_alarm, misplaced, board.coarse_over);
    if (board.false_alarm == 0 && misplaced == 0 && board.coarse_over == 0 && board.late == 0 &&
        short_groups == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
