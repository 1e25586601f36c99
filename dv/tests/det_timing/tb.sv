// ============================================================================
// tb.sv : frame detector timing and coarse offset across the offset range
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
    #2000000;
    $fatal(1, "watchdog: the test did not finish");
  end

  // ==========================================================================
  // Scenario
  // ==========================================================================

  // Offsets at both ends of the range and 0.49 beside integer steps
  real offsets[] = '{4.49, -4.49, 2.49, 2.51, -0.49, 0.51, -3.49, 3.51, 1.49, -1.51, 0.0};
  real loud_offsets[] = '{1.0, -3.3, 2.7, -1.3};

  initial begin
    det_stimulus   stim;
    det_scoreboard board;
    det_env        env;
    det_scene      scene;
    longint        reset_beat;
    det_stimulus   loud_stim;
    det_scoreboard loud_board;
    det_env        loud_env;
    det_scene      loud_scene;

    idle_start();
    new_bench(48, stim, board, scene);

    // Each preamble follows one data slot and runs into its pair and the
    // next slots. Image rejection 6 dB, split between gain and phase.
    foreach (offsets[i]) begin
      scene.eps      = offsets[i];
      scene.phase0   = rand_unit();
      scene.snr_db   = 15.0;
      scene.level_db = rand_range(-15.0, -9.0);
      scene.set_image(6.0, rand_unit());
      scene.random_multipath();
      stim.add_preamble(scene, 1, 2 * SLOT, $urandom_range(255));
      board.expect_sync(stim.sync_end[$], scene.eps, 1'b1);
      $display("preamble %0d: eps %.2f, psi %.1f deg, eta %.3f, %0d paths", i, scene.eps,
               scene.psi_deg, scene.eta, scene.tap_delay.size());
    end

    // Next superframe one superframe later (N_data = 1), then a preamble at
    // 10 dB
    scene.eps    = rand_range(-4.49, 4.49);
    scene.snr_db = 15.0;
    stim.add_preamble(scene, 1, 2 * SLOT, $urandom_range(255));
    board.expect_sync(stim.sync_end[$], scene.eps, 1'b1);
    stim.add_slots(scene, 3, 1'b0);
    stim.add_preamble(scene, 0, 2 * SLOT);
    board.expect_sync(stim.sync_end[$], scene.eps, 1'b1);
    scene.snr_db = 10.0;
    scene.eps    = -2.49;
    stim.add_preamble(scene, 1, 2 * SLOT, $urandom_range(255));
    board.expect_sync(stim.sync_end[$], scene.eps, 1'b1);

    // At high SNR the pair's own tones 8m form a weak periodic copy of the
    // segment. Neither the pair behind a sync nor a midamble pair alone may
    // give a report.
    for (int i = 0; i < 4; i++) begin
      scene.snr_db = 25.0 + 5.0 * i;
      scene.eps    = rand_range(-4.49, 4.49);
      if (i == 3) scene.image_free();
      else scene.set_image(rand_range(6.0, 24.4), rand_unit());
      stim.add_preamble(scene, 1, 2 * SLOT, $urandom_range(255));
      board.expect_sync(stim.sync_end[$], scene.eps, 1'b1);
      stim.add_slots(scene, 3, 1'b0);
    end
    stim.add_midamble(scene, 2, 1'b0);
    stim.add_midamble(scene, 2, 1'b1);
    scene.snr_db = 25.0;
    scene.set_image(10.3, 0.5);
    stim.add_midamble(scene, 2, 1'b0);

    // Noise alone, then a preamble cut by a reset, then one that must be
    // found after it
    scene.snr_db = 10.0;
    stim.add_slots(scene, 3, 1'b1);
    scene.eps = 3.3;
    stim.add_preamble(scene, 1, SLOT, $urandom_range(255));
    board.expect_sync(stim.sync_end[$], scene.eps, 1'b0);
    reset_beat = (stim.sync_end[$] - 1200) / LANES;
    scene.eps  = -1.7;
    stim.add_preamble(scene, 1, 2 * SLOT, $urandom_range(255));
    board.expect_sync(stim.sync_end[$], scene.eps, 1'b1);
    stim.pad();

    env = new(vif, stim, board);
    env.reset_at = reset_beat;
    env.reset_len = 5;

    // The input stalls for three cycles in the middle of the second sync,
    // while the plateau is armed
    env.gap_at = (stim.sync_end[1] - SLOT / 2) / LANES;
    env.gap_len = 3;

    // Reset at the start, released with the first beat
    run_from_reset(env, board);

    $display("found %0d, exact %0d, missed %0d, false %0d, late %0d", board.found, board.exact,
             board.missed, board.false_alarm, board.late);
    $display("worst coarse error %.3f subcarrier, worst latency %0d cycles", board.worst_coarse,
             board.worst_latency);

    // Strong preambles with the sync above half scale and the plateau
    // threshold raised to 0.75. The converter clips the data slots. Offsets
    // away from even subcarriers rotate each segment against the one before.
    loud_stim = new();
    loud_board = new(48);
    loud_scene = new();
    loud_scene.snr_db = 30.0;
    loud_scene.image_free();
    foreach (loud_offsets[i]) begin
      loud_scene.eps      = loud_offsets[i];
      loud_scene.phase0   = rand_unit();
      loud_scene.level_db = rand_range(2.0, 4.0);
      loud_stim.add_preamble(loud_scene, 1, 2 * SLOT, $urandom_range(255));
      loud_board.expect_sync(loud_stim.sync_end[$], loud_scene.eps, 1'b1);
    end
    loud_stim.pad();
    cfg.threshold = 16'hC000;
    loud_env = new(vif, loud_stim, loud_board);
    loud_env.reset_at = 0;
    loud_env.reset_len = 5;
    loud_env.run();
    loud_board.finish();
    $display("loud preambles: found %0d, exact %0d, missed %0d, false %0d, late %0d",
             loud_board.found, loud_board.exact, loud_board.missed, loud_board.false_alarm,
             loud_board.late);

    if (clean_run(board) && clean_run(loud_board)) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
