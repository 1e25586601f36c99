// ============================================================================
// tb.sv : frame detector timing with a stronger later path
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
    #2000000;
    $fatal(1, "watchdog: the test did not finish");
  end

  // ==========================================================================
  // Scenario
  // ==========================================================================

  // The later path lies as late as the default back-off of 16 samples and
  // the 256-sample prefix allow, and is 6 dB stronger than the first.
  localparam int ECHO_DELAY = 256 - 16;
  localparam real ECHO_GAIN = 2.0;

  real offsets[] = '{0.3, -2.49, 4.49, -4.1, 1.51, -0.49};

  initial begin
    det_stimulus   stim;
    det_scoreboard board;
    det_env        env;
    det_scene      scene;

    idle_start();

    // The report keeps the strongest path's latency, 30 beats after the
    // first path's end here, and at most 71 cycles for any lead
    new_bench(71, stim, board, scene);

    // Two paths at 15 dB SNR and 10.3 dB image rejection. The expected sync
    // end is that of the first path.
    scene.snr_db = 15.0;
    scene.set_image(10.3, 0.5);
    scene.tap_delay.delete();
    scene.tap_gain.delete();
    scene.tap_delay.push_back(0);
    scene.tap_gain.push_back(c_make(1.0 / $sqrt(1.0 + ECHO_GAIN ** 2), 0.0));
    scene.tap_delay.push_back(ECHO_DELAY);
    scene.tap_gain.push_back(c_make(0.0, ECHO_GAIN / $sqrt(1.0 + ECHO_GAIN ** 2)));
    foreach (offsets[i]) begin
      scene.eps      = offsets[i];
      scene.phase0   = rand_unit();
      scene.level_db = rand_range(-15.0, -9.0);
      stim.add_preamble(scene, 1, 2 * SLOT, $urandom_range(255));
      board.expect_sync(stim.sync_end[$], scene.eps, 1'b1);
    end
    stim.pad();

    env = new(vif, stim, board);
    run_from_reset(env, board);

    // A first path ahead of the strongest is reported within one sample of
    // its arrival, because the strongest path's correlation tilts its lobe
    $display("found %0d, within one sample %0d, exact %0d, missed %0d, false %0d, late %0d",
             board.found, board.near, board.exact, board.missed, board.false_alarm, board.late);
    if (clean_run(board, 1)) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: the reported sync end does not follow the first path");
    end
    $finish;
  end

endmodule
