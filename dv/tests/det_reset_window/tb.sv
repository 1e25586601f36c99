// ============================================================================
// tb.sv : frame detector reports after a reset inside a sync
// ============================================================================

`timescale 1ns / 1ps

module tb;
  import amr_pkg::*;
  import amr_det_tb_pkg::*;

  // ==========================================================================
  // Clock, interface and design
  // ==========================================================================

  `include "amr_det_tb_harness.svh"

  localparam int ROUNDS = 12;
  localparam int WINDOW_BEATS = 290;
  localparam int RESET_LEN = 5;

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    #4000000;
    $fatal(1, "watchdog: the test did not finish");
  end

  // ==========================================================================
  // Reports against the valid beats since reset
  // ==========================================================================

  // The count holds the valid beats before the cycle that the edge closes.
  int valid_beats;
  int early_reports;
  int late_reports;
  int withheld;

  always @(posedge clk) begin
    if (vif.rst_n !== 1'b1) begin
      valid_beats = 0;
    end else begin
      if (vif.det_valid === 1'b1) begin
        if (valid_beats < WINDOW_BEATS) begin
          early_reports++;
          $error("report %0d valid beats after reset", valid_beats);
        end else if (valid_beats < 2 * WINDOW_BEATS) begin
          late_reports++;
          $display("  report %0d valid beats after reset", valid_beats);
        end
      end
      if (u_dut.sync_valid === 1'b1 && vif.det_valid !== 1'b1) begin
        withheld++;
        $display("  sync withheld %0d valid beats after reset", valid_beats);
      end
      if (vif.valid === 1'b1) valid_beats++;
    end
  end

  // ==========================================================================
  // Scenario
  // ==========================================================================

  // Each round resets the detector inside the sync of a preamble, so that
  // its end lies 228 to 299 beats after the release, and then sends a
  // second preamble that must be found. A sync ending less than about 232
  // beats after the release is too short to be found at all.
  initial begin
    det_stimulus   stim;
    det_scoreboard board;
    det_env        env;
    det_scene      scene;
    int            missed;
    int            false_alarm;
    int            inexact;
    longint        end_beat;
    int            distance;

    idle_start();
    missed        = 0;
    false_alarm   = 0;
    inexact       = 0;
    early_reports = 0;
    late_reports  = 0;
    withheld      = 0;

    #0.1 vif.rst_n = 1'b0;
    repeat (4) @(posedge clk);

    for (int r = 0; r < ROUNDS; r++) begin
      new_bench(48, stim, board, scene);
      scene.snr_db   = 25.0;
      scene.level_db = rand_range(-15.0, -9.0);
      scene.set_image(rand_range(6.0, 24.4), rand_unit());

      scene.eps    = rand_range(-4.49, 4.49);
      scene.phase0 = rand_unit();
      stim.add_preamble(scene, 2, 2 * SLOT, $urandom_range(255));
      board.expect_sync(stim.sync_end[$], scene.eps, 1'b0);
      end_beat = stim.sync_end[$] / LANES;
      distance = 228 + 6 * r + $urandom_range(5);

      stim.add_slots(scene, 2, 1'b0);
      scene.eps    = rand_range(-4.49, 4.49);
      scene.phase0 = rand_unit();
      stim.add_preamble(scene, 1, 2 * SLOT, $urandom_range(255));
      board.expect_sync(stim.sync_end[$], scene.eps, 1'b1);
      stim.pad();

      $display("round %0d: reset released %0d beats before the first sync end", r, distance);
      env           = new(vif, stim, board);
      env.reset_at  = end_beat - distance - RESET_LEN;
      env.reset_len = RESET_LEN;
      env.run();
      board.finish();
      missed += board.missed;
      false_alarm += board.false_alarm;
      inexact += board.found - board.exact;
    end

    $display("early reports %0d, withheld %0d, reported after the window %0d", early_reports,
             withheld, late_reports);
    $display("missed %0d, false %0d, inexact %0d", missed, false_alarm, inexact);
    if (early_reports == 0 && missed == 0 && false_alarm == 0 && inexact == 0 && withheld > 0 &&
        late_reports > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
