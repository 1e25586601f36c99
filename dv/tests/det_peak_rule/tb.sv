// ============================================================================
// tb.sv : frame detector peaks against the model's peak rule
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
  // Peaks at the peak search's output
  // ==========================================================================

  // Each peak is kept with the number of input beats taken when it was
  // decided, which lies a fixed number of beats after its own. The model's
  // sum starts from zero at the first sample and the design's once its
  // delays hold known metrics, so the two agree exactly only after some
  // 50 periods, which the data ahead of the first preamble covers.
  localparam int PREAMBLES = 24;
  localparam int SETTLE_BEATS = 1600;
  localparam int SEGMENT_BEATS = 32;
  localparam int SPAN = 20;

  longint taken;
  longint decided_at[$];
  int     decided_lane[$];

  always @(posedge clk) begin
    if (!vif.rst_n) taken <= 0;
    else if (vif.valid) taken <= taken + 1;
    if (u_dut.u_peak.peak_valid === 1'b1) begin
      decided_at.push_back(taken);
      decided_lane.push_back(int'(u_dut.u_peak.peak.lane));
    end
  end

  // ==========================================================================
  // Draws
  // ==========================================================================

  // A third of the preambles over two paths of similar level 96 to 160
  // samples apart, a third over two paths of any level 8 to 255 apart and
  // a third over one path, at 10 or 35 dB SNR
  function automatic void draw(det_scene scene, int i);
    int  delay;
    real ratio;

    delay = (i % 3 == 0) ? $urandom_range(160, 96) : $urandom_range(255, 8);
    ratio = (i % 3 == 0) ? rand_range(0.98, 1.02) : $pow(10.0, -rand_range(0.0, 15.0) / 20.0);

    scene.tap_delay.delete();
    scene.tap_gain.delete();
    scene.tap_delay.push_back(0);
    scene.tap_gain.push_back(c_scale(c_expj(rand_unit()), ratio / $sqrt(1.0 + ratio ** 2)));
    if (i % 3 != 2) begin
      scene.tap_delay.push_back(delay);
      scene.tap_gain.push_back(c_make(1.0 / $sqrt(1.0 + ratio ** 2), 0.0));
    end
    scene.snr_db   = (i % 2 == 0) ? 10.0 : 35.0;
    scene.eps      = rand_range(-4.49, 4.49);
    scene.phase0   = rand_unit();
    scene.level_db = rand_range(-15.0, -9.0);
    scene.set_image(rand_range(6.0, 24.4), rand_unit());
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    det_stimulus   stim;
    det_scoreboard board;
    det_scene      scene;
    det_env        env;
    byte           u_re       [];
    byte           u_im       [];
    longint        model_pos  [$];
    longint        design_pos [$];
    longint        value      [], metric[], head_re[], head_im[], tail_re[], tail_im[];
    int            lane_of    [];
    longint        beats;
    longint        first, last;
    int            best_delay, best_hits;
    int            missing, extra, held, grown;
    bit            in_design  [longint];
    bit            in_model   [longint];

    best_delay = -1;
    best_hits  = -1;
    missing    = 0;
    extra      = 0;
    held       = 0;
    grown      = 0;

    idle_start();
    new_bench(71, stim, board, scene);
    for (int i = 0; i < PREAMBLES; i++) begin
      draw(scene, i);
      stim.add_preamble(scene, (i == 0) ? 6 : 1, 2 * SLOT, $urandom_range(255));
    end
    stim.pad();

    // Valid low for a few cycles halfway, which must change no decision
    env         = new(vif, stim, board);
    env.quiet   = 1'b1;
    env.gap_at  = stim.code_i.size() / LANES / 2;
    env.gap_len = 7;
    run_from_reset(env, board);

    // The model's peaks of the same signs
    u_re = new[stim.code_i.size()];
    u_im = new[stim.code_q.size()];
    foreach (u_re[n]) begin
      u_re[n] = (stim.code_i[n] >= 0) ? 1 : -1;
      u_im[n] = (stim.code_q[n] >= 0) ? 1 : -1;
    end
    amr_model_pkg::amr_model_coarse::beat_values(u_re, u_im, value, lane_of, metric, head_re,
                                                 head_im, tail_re, tail_im);
    amr_model_pkg::amr_model_coarse::peak_positions(value, lane_of, metric, model_pos);
    beats = u_re.size() / LANES;

    // Decision delay that lines the design's peaks up with the model's
    foreach (model_pos[i]) in_model[model_pos[i]] = 1;
    for (int delay = 0; delay <= 4 * SPAN; delay++) begin
      int hits;
      hits = 0;
      foreach (decided_at[i])
      if (in_model.exists(LANES * (decided_at[i] - delay) + decided_lane[i])) hits++;
      if (hits > best_hits) begin
        best_hits  = hits;
        best_delay = delay;
      end
    end
    foreach (decided_at[i]) design_pos.push_back(LANES * (decided_at[i] - best_delay) + decided_lane[i]);

    // Both sets of peaks once the sums agree
    first = LANES * SETTLE_BEATS;
    last  = LANES * (beats - 2 * SPAN);
    foreach (design_pos[i]) if (design_pos[i] >= first && design_pos[i] < last) in_design[design_pos[i]] = 1;
    in_model.delete();
    foreach (model_pos[i]) if (model_pos[i] >= first && model_pos[i] < last) in_model[model_pos[i]] = 1;
    foreach (in_model[p])
    if (!in_design.exists(p)) begin
      missing++;
      if (missing <= 10) $display("  model peak at sample %0d not taken by the design", p);
    end
    foreach (in_design[p])
    if (!in_model.exists(p)) begin
      extra++;
      if (extra <= 10) $display("  design peak at sample %0d not in the model", p);
    end

    // Peaks that only the hold or the growth allowance lets through
    foreach (model_pos[i]) begin
      longint c;
      bit     plain;
      c     = model_pos[i] / LANES;
      plain = 1;
      for (int d = 1; d <= SPAN; d++)
      if (value[c-d] >= value[c] || value[c+d] > value[c]) plain = 0;
      if (plain) continue;
      if (i > 0 && c - model_pos[i-1] / LANES == SEGMENT_BEATS) held++;
      else grown++;
    end

    $display("peaks: design %0d, model %0d, compared %0d, decision delay %0d beats", design_pos.size(),
             model_pos.size(), in_model.size(), best_delay);
    $display("peaks the plain window would not take: %0d one period after a peak, %0d others",
             held, grown);
    if (missing == 0 && extra == 0 && in_model.size() > 0 && held > 0 && grown > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d model peaks missing, %0d design peaks extra", missing, extra);
    end
    $finish;
  end

endmodule
