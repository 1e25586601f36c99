// ============================================================================
// amr_det_tb_harness.svh : clock, interface and frame detector
// ============================================================================

logic clk = 1'b0;
always #1.111 clk = ~clk;

amr_det_tb_if vif (.clk(clk));

cfg_det_t cfg;

amr_frame_detect u_dut (
    .clk           (clk),
    .rst_n         (vif.rst_n),
    .cfg           (cfg),
    .cond_det_valid(vif.valid),
    .cond_det_beat (vif.beat),
    .ctrl_det_cycle(vif.cycle),
    .det_ctrl_valid(vif.det_valid),
    .det_ctrl_sync (vif.det_sync)
);

// ============================================================================
// Set-up and run
// ============================================================================

// Default threshold and plateau, with the interface idle and out of reset
task automatic idle_start();
  cfg.threshold   = 16'h2666;
  cfg.plateau_min = 8'd48;
  vif.rst_n       = 1'b1;
  vif.valid       = 1'b0;
  vif.beat        = '0;
  vif.cycle       = '0;
endtask

// Stimulus, verbose scoreboard and scene, created in this order because
// each takes its random seed from the calling thread
function automatic void new_bench(int latency, output det_stimulus stim,
                                  output det_scoreboard board, output det_scene scene);
  stim          = new();
  board         = new(latency);
  board.verbose = 1'b1;
  scene         = new();
endfunction

// Holds reset for four cycles, then plays the stimulus to its end
task automatic run_from_reset(det_env env, det_scoreboard board);
  #0.1 vif.rst_n = 1'b0;
  repeat (4) @(posedge clk);
  env.run();
  board.finish();
endtask

// Every preamble found once and on time, with its coarse offset in budget.
// With near_enough set, a sync end one sample off also counts.
function automatic bit clean_run(det_scoreboard board, bit near_enough = 0);
  int placed = near_enough ? board.near : board.exact;
  return board.missed == 0 && board.false_alarm == 0 && board.late == 0 &&
      placed == board.found && board.coarse_over == 0;
endfunction
