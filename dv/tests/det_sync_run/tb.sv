// ============================================================================
// tb.sv : frame detector after periodic runs ahead of the sync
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
  // Stimulus
  // ==========================================================================

  // A data slot, a run of sync segments, some periods of data, then the
  // sync slot and its pair. Nine segments make a lone sync slot that the
  // far end sent just before it started again. A run with data behind it
  // leaves decaying peaks of the period sum in step with the coming sync.
  function automatic void add_run(det_stimulus stim, det_scene scene, int segments, int gap,
                                  int lead);
    cplx_r  clean                      [$];
    cplx_r  extra                      [$];
    int     ci                         [$];
    int     cq                         [$];
    longint start = stim.code_i.size();

    det_sequences::data_slot(extra);
    for (int m = SLOT - lead; m < SLOT; m++) clean.push_back(extra[m]);
    det_sequences::data_slot(clean);
    for (int m = 0; m < segments * SEG; m++) clean.push_back(det_sequences::sync_seg[m%SEG]);
    extra.delete();
    det_sequences::data_slot(extra);
    for (int m = 0; m < gap * SEG; m++) clean.push_back(extra[m]);
    for (int m = 0; m < SLOT; m++) clean.push_back(det_sequences::sync_seg[m%SEG]);
    stim.sync_end.push_back(start + clean.size());
    stim.sync_eps.push_back(scene.eps);
    for (int m = 0; m < 2 * SLOT; m++) begin
      clean.push_back(det_sequences::train_sym[(m-512+2*FFT_SIZE)%FFT_SIZE]);
    end
    det_sequences::data_slot(clean);
    scene.apply(clean, start, ci, cq);
    foreach (ci[n]) begin
      stim.code_i.push_back(ci[n]);
      stim.code_q.push_back(cq[n]);
    end
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================

  // The lone sync slot at four SNRs, then runs of 1 to 14 segments with up
  // to six periods of data behind them
  localparam int DRAWS = 24;

  real lone_snr    [4] = '{15.0, 20.0, 30.0, 40.0};
  int  run_segments[$];
  int  run_gap     [$];
  real run_snr     [$];

  initial begin
    det_stimulus   stim;
    det_scoreboard board;
    det_env        env;
    det_scene      scene;

    idle_start();
    new_bench(71, stim, board, scene);

    foreach (lone_snr[i]) begin
      run_segments.push_back(9);
      run_gap.push_back(0);
      run_snr.push_back(lone_snr[i]);
    end
    for (int i = 0; i < DRAWS; i++) begin
      run_segments.push_back($urandom_range(14, 1));
      run_gap.push_back($urandom_range(1) ? 0 : $urandom_range(6, 1));
      run_snr.push_back(rand_range(15.0, 40.0));
    end

    foreach (run_segments[i]) begin
      scene.eps      = rand_range(-4.49, 4.49);
      scene.phase0   = rand_unit();
      scene.snr_db   = run_snr[i];
      scene.level_db = rand_range(-15.0, -9.0);
      scene.set_image(rand_range(6.0, 24.4), rand_unit());
      scene.random_multipath();
      add_run(stim, scene, run_segments[i], run_gap[i], $urandom_range(255));
      board.expect_sync(stim.sync_end[$], scene.eps, 1'b1);
      $display("run %0d: %0d segments, %0d periods of data, %.1f dB SNR, eps %.2f", i,
               run_segments[i], run_gap[i], run_snr[i], scene.eps);
    end
    stim.pad();

    env = new(vif, stim, board);
    run_from_reset(env, board);

    $display("found %0d of %0d, exact %0d, false or second reports %0d, coarse over budget %0d",
             board.found, run_segments.size(), board.exact, board.false_alarm, board.coarse_over);
    if (clean_run(board)) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
