// ============================================================================
// tb.sv : frame detector choice of the first path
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
  // Reports as seen at the port
  // ==========================================================================

  // The stamp of a report is turned into a sample index after the run. The
  // stamp is 16 bits wide and wraps within the run, so only the beats just
  // before the report are searched.
  det_env             env;
  logic [CYCLE_W-1:0] report_stamp[$];
  int                 report_lane [$];
  int                 report_beats[$];

  always @(posedge clk) begin
    if (vif.det_valid === 1'b1) begin
      report_stamp.push_back(vif.det_sync.cycle);
      report_lane.push_back(int'(vif.det_sync.lane));
      report_beats.push_back(env.beat_stamp.size());
    end
  end

  // ==========================================================================
  // Cases
  // ==========================================================================

  // Each case is a channel of up to three paths, given by delay and by power
  // relative to the strongest, and the path whose sync end the rule of the
  // specification names. A free case may instead report the strongest path,
  // because its first path lies in the band between 1/32 and 1/4 of the
  // strongest path's power.
  typedef struct {
    string name;
    int    delay[3];
    real   power_db[3];
    int    paths;
    int    expected;
    real   snr_db;
    bit    free;
  } path_case_t;

  localparam real NONE = -300.0;

`ifdef DET_FIRST_PATH_RULE
  // Channels that the rule decides and the detector did not on every draw:
  // a first path 6 dB down at 15 dB SNR across the range of 8 to 255 samples
  // and just outside it, paths inside the free band, strong echoes behind,
  // and the edges of the band at 15 dB.
  path_case_t cases[] = '{
      '{"path 7 ahead", '{0, 7, 0}, '{-6.0, 0.0, NONE}, 2, 1, 15.0, 0},
      '{"first path 8 ahead", '{0, 8, 0}, '{-6.0, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"first path 12 ahead", '{0, 12, 0}, '{-6.0, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"first path 16 ahead", '{0, 16, 0}, '{-6.0, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"first path 24 ahead", '{0, 24, 0}, '{-6.0, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"first path 32 ahead", '{0, 32, 0}, '{-6.0, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"first path 64 ahead", '{0, 64, 0}, '{-6.0, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"first path 250 ahead", '{0, 250, 0}, '{-6.0, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"first path 252 ahead", '{0, 252, 0}, '{-6.0, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"first path 254 ahead", '{0, 254, 0}, '{-6.0, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"first path 255 ahead", '{0, 255, 0}, '{-6.0, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"path 256 ahead", '{0, 256, 0}, '{-6.0, 0.0, NONE}, 2, 1, 15.0, 0},
      '{"path 100 ahead at one eighth", '{0, 100, 0}, '{-9.03, 0.0, NONE}, 2, 0, 40.0, 1},
      '{"path 100 ahead at one sixteenth", '{0, 100, 0}, '{-12.04, 0.0, NONE}, 2, 0, 40.0, 1},
      '{"echo 40 behind, 3 dB down", '{0, 40, 0}, '{0.0, -3.0, NONE}, 2, 0, 30.0, 0},
      '{"echo 200 behind, 6 dB down, 10 dB SNR", '{0, 200, 0}, '{0.0, -6.0, NONE}, 2, 0, 10.0, 0},
      '{"echo 128 behind, 1 dB down", '{0, 128, 0}, '{0.0, -1.0, NONE}, 2, 0, 30.0, 0},
      '{"echo 128 behind, 1 dB down, 10 dB SNR", '{0, 128, 0}, '{0.0, -1.0, NONE}, 2, 0, 10.0, 0},
      '{"first path 100 ahead at one quarter", '{0, 100, 0}, '{-6.02, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"first path 200 ahead at one quarter", '{0, 200, 0}, '{-6.02, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"path 100 ahead below 1/32", '{0, 100, 0}, '{-15.1, 0.0, NONE}, 2, 1, 15.0, 0},
      '{"path 200 ahead below 1/32", '{0, 200, 0}, '{-15.1, 0.0, NONE}, 2, 1, 15.0, 0},
      '{"path 100 ahead below 1/32, 40 dB SNR", '{0, 100, 0}, '{-15.1, 0.0, NONE}, 2, 1, 40.0,
        0}
  };
`elsif DET_ECHO_BEHIND
  // Strong echoes behind the strongest path, drawn 1 to 3 dB down and 20 to
  // 200 samples behind at 30 dB SNR. The sync correlation of such an echo is
  // that of a path 256 less its delay ahead, so only the pair's prefix
  // keeps it from being taken as a first path.
  localparam int DRAWS = 40;

  path_case_t cases[];
`else
  // Channels that the rule decides away from the ends of its range
  path_case_t cases[] = '{
      '{"first path 128 ahead, 6 dB down", '{0, 128, 0}, '{-6.0, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"first path 200 ahead, 6 dB down", '{0, 200, 0}, '{-6.0, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"first path 240 ahead, 6 dB down", '{0, 240, 0}, '{-6.0, 0.0, NONE}, 2, 0, 15.0, 0},
      '{"echo 200 behind, 6 dB down", '{0, 200, 0}, '{0.0, -6.0, NONE}, 2, 0, 30.0, 0},
      '{"two first paths 200 and 100 ahead", '{0, 100, 200}, '{-6.0, -6.0, 0.0}, 3, 0, 30.0, 0},
      '{"echo fold 200 ahead, first path 100 ahead", '{0, 100, 156}, '{-6.0, 0.0, -6.0}, 3, 0,
        30.0, 0}
  };
`endif

  real offsets[] = '{0.3, -2.49, 1.7, -4.2};

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    det_stimulus   stim;
    det_scoreboard board;
    det_scene      scene;
    int            failures;
    int            index   [$];
    longint        reported[$];
    real           total;
    real           amplitude;
    longint        sample_end;
    longint        nominal;
    longint        error;
    longint        strongest_end;
    int            strongest;
    int            tolerance;
    bit            on_rule;
    bit            on_strongest;
    path_case_t    pc;

    idle_start();
    new_bench(71, stim, board, scene);
    scene.set_image(10.3, 0.5);

`ifdef DET_ECHO_BEHIND
    cases = new[DRAWS];
    foreach (cases[c]) begin
      cases[c].delay    = '{0, $urandom_range(200, 20), 0};
      cases[c].power_db = '{0.0, -rand_range(1.0, 3.0), NONE};
      cases[c].paths    = 2;
      cases[c].expected = 0;
      cases[c].snr_db   = 30.0;
      cases[c].free     = 1'b0;
      cases[c].name = $sformatf("echo %0d behind, %.2f dB down", cases[c].delay[1],
                                -cases[c].power_db[1]);
    end
`endif

    // Channel of each case, normalized to unit power
    foreach (cases[c]) begin
      foreach (offsets[o]) begin
        total = 0.0;
        scene.tap_delay.delete();
        scene.tap_gain.delete();
        for (int t = 0; t < cases[c].paths; t++) total += $pow(10.0, cases[c].power_db[t] / 10.0);
        for (int t = 0; t < cases[c].paths; t++) begin
          amplitude = $sqrt($pow(10.0, cases[c].power_db[t] / 10.0) / total);
          scene.tap_delay.push_back(cases[c].delay[t]);
          scene.tap_gain.push_back(c_scale(c_expj(rand_unit()), amplitude));
        end
        scene.snr_db   = cases[c].snr_db;
        scene.eps      = offsets[o];
        scene.phase0   = rand_unit();
        scene.level_db = rand_range(-15.0, -9.0);
        stim.add_preamble(scene, 1, 2 * SLOT, $urandom_range(255));
        board.expect_sync(stim.sync_end[$] + cases[c].delay[cases[c].expected], scene.eps, 1'b1);
        index.push_back(c);
      end
    end
    stim.pad();

    env = new(vif, stim, board);
    run_from_reset(env, board);

    // Each report matched to its preamble within one segment
    foreach (board.expect_end[i]) reported.push_back(-1);
    foreach (report_stamp[r]) begin
      sample_end = -1;
      for (int b = report_beats[r] - 1; b >= 0 && b >= report_beats[r] - 200; b--) begin
        if (env.beat_stamp[b] == report_stamp[r] && env.beat_time[b] >= 0) begin
          sample_end = 8 * longint'(b) + report_lane[r];
          break;
        end
      end
      foreach (board.expect_end[i]) begin
        if (sample_end > board.expect_end[i] - SEG - 8 && sample_end < board.expect_end[i] + SEG &&
            reported[i] < 0)
          reported[i] = sample_end;
      end
    end

    // Every preamble against the path that the rule names. The strongest
    // path's end must be exact, because every path here arrives on a sample,
    // and a first path's end may be one sample off. The sample one segment
    // ahead of the strongest path's end is never a valid report.
    failures = 0;
    foreach (index[i]) begin
      pc = cases[index[i]];
      nominal = board.expect_end[i] - pc.delay[pc.expected];
      strongest = 0;
      for (int t = 1; t < pc.paths; t++) if (pc.power_db[t] > pc.power_db[strongest]) strongest = t;
      strongest_end = nominal + pc.delay[strongest];
      tolerance = (pc.expected == strongest) ? 0 : 1;
      error = reported[i] - board.expect_end[i];
      on_rule = reported[i] >= 0 && error <= tolerance && error >= -tolerance;
      on_strongest = reported[i] == strongest_end;
      if (reported[i] < 0) begin
        failures++;
        $display("FAIL %s: no report", pc.name);
      end else if (reported[i] == strongest_end - SEG) begin
        failures++;
        $display("FAIL %s: end of delay %0d reported, one segment ahead of the strongest path",
                 pc.name, reported[i] - nominal);
      end else if (on_rule || (pc.free && on_strongest)) begin
        $display("ok   %s: end of delay %0d reported", pc.name, reported[i] - nominal);
      end else begin
        failures++;
        $display("FAIL %s: end of delay %0d reported, expected %0d%s", pc.name,
                 reported[i] - nominal, pc.delay[pc.expected],
                 pc.free ? $sformatf(" or %0d", pc.delay[strongest]) : "");
      end
    end

    $display("cases %0d, failed %0d, worst latency %0d", index.size(), failures,
             board.worst_latency);
    if (failures == 0 && board.late == 0 && board.coarse_over == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d preambles not reported on the path that the rule names", failures);
    end
    $finish;
  end

endmodule
