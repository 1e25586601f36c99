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

    cfg.threshold   = 16'h2666;
    cfg.plateau_min = 8'd48;
    vif.rst_n       = 1'b1;
    vif.valid       = 1'b0;
    vif.beat        = '0;
    vif.cycle       = '0;

    stim            = new();
    board           = new(48);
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
      scene.random_multipath();
      stim.add_preamble(scene, 1, 2 * SLOT, $urandom_range(255));
      board.expect_sync(stim.sync_end[$], scene.eps, 1'b1);
    end

    env = new(vif, stim, board);
    #0.1 vif.rst_n = 1'b0;
    repeat (4) @(posedge clk);
    env.run();
    board.finish();
    preamble_false = board.false_alarm;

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
    if (board.found >= 198 && noise_false == 0 && preamble_false == 0 && noise_armed < 100 &&
        board.exact == board.found && board.coarse_over == 0 && board.late == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
