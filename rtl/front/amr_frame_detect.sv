// ============================================================================
// amr_frame_detect.sv : sync search, fine timing and coarse offset
// ============================================================================

module amr_frame_detect
  import amr_pkg::*;
  import amr_det_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  cfg_det_t                   cfg,
    input  logic                       cond_det_valid,
    input  sample_beat_t               cond_det_beat,
    input  logic         [CYCLE_W-1:0] ctrl_det_cycle,
    output logic                       det_ctrl_valid,
    output det_sync_t                  det_ctrl_sync,
    output logic                       det_cond_armed,
    output logic                       det_est_valid,
    output sample_beat_t               det_est_beat
);

  // ==========================================================================
  // Input register
  // ==========================================================================

  // The input is registered first, because the valid is the enable of most
  // of the detector. The beat index is the detector's own count, used for
  // peak spacing, while the cycle stamp is reported.
  logic                       advance;
  sample_beat_t               beat_q;
  logic         [CYCLE_W-1:0] stamp_q;
  logic         [CYCLE_W-1:0] beat_index_q;
  logic         [  LANES-1:0] sign_re;
  logic         [  LANES-1:0] sign_im;
  logic         [2*LANES-1:0] flags_unused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance <= 1'b0;
    end else begin
      advance <= cond_det_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cond_det_valid) begin
      beat_q  <= cond_det_beat;
      stamp_q <= ctrl_det_cycle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
    end else if (advance) begin
      beat_index_q <= beat_index_q + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      sign_re[l] = beat_q.sample[l].re[SAMPLE_W-1];
      sign_im[l] = beat_q.sample[l].im[SAMPLE_W-1];
    end
  end

  assign flags_unused = {beat_q.sat, beat_q.unc};

  // ==========================================================================
  // Plateau
  // ==========================================================================

  logic lag_armed;
  logic lag_ended;

  // Gain steps are held while the plateau test is armed, so that none lands
  // in the pair of the sync that may follow.
  assign det_cond_armed = lag_armed;

  amr_det_lag u_lag (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance),
      .in_sample(beat_q.sample),
      .cfg      (cfg),
      .lag_armed(lag_armed),
      .lag_ended(lag_ended)
  );

  // ==========================================================================
  // Cross-correlation
  // ==========================================================================

  xc_t  [  LANES-1:0] xcorr_head;
  xc_t  [  LANES-1:0] xcorr_tail;
  xc_t  [  LANES-1:0] xcorr_pair;
  logic [CYCLE_W-1:0] xcorr_stamp;
  logic [CYCLE_W-1:0] xcorr_index;

  amr_det_xcorr u_xcorr (
      .clk        (clk),
      .advance    (advance),
      .in_sign_re (sign_re),
      .in_sign_im (sign_im),
      .in_stamp   (stamp_q),
      .in_index   (beat_index_q),
      .xcorr_head (xcorr_head),
      .xcorr_tail (xcorr_tail),
      .xcorr_pair (xcorr_pair),
      .xcorr_stamp(xcorr_stamp),
      .xcorr_index(xcorr_index)
  );

  // ==========================================================================
  // Peaks
  // ==========================================================================

  logic peak_valid;
  det_peak_t peak;
  logic [LANES-1:0][METRIC_W-1:0] metric_lanes;
  logic [LANES-1:0][METRIC_W-1:0] pair_lanes;
  logic [CYCLE_W-1:0] metric_index;
  logic first_found;
  logic [CYCLE_W-1:0] first_end_stamp;
  logic [LANE_W-1:0] first_end_lane;
  logic fill_valid;
  logic [LANE_W-1:0] fill_lane;
  logic [CYCLE_W-1:0] fill_stamp;
  logic [CYCLE_W-1:0] fill_next_stamp;

  amr_det_peak u_peak (
      .clk            (clk),
      .rst_n          (rst_n),
      .advance        (advance),
      .xcorr_head     (xcorr_head),
      .xcorr_tail     (xcorr_tail),
      .xcorr_pair     (xcorr_pair),
      .xcorr_stamp    (xcorr_stamp),
      .xcorr_index    (xcorr_index),
      .peak_valid     (peak_valid),
      .peak           (peak),
      .metric_lanes   (metric_lanes),
      .pair_lanes     (pair_lanes),
      .metric_index   (metric_index),
      .first_found    (first_found),
      .first_end_stamp(first_end_stamp),
      .first_end_lane (first_end_lane),
      .fill_valid     (fill_valid),
      .fill_lane      (fill_lane),
      .fill_stamp     (fill_stamp),
      .fill_next_stamp(fill_next_stamp)
  );

  // ==========================================================================
  // Sync decision
  // ==========================================================================

  logic sync_valid;

  amr_det_sync u_sync (
      .clk            (clk),
      .rst_n          (rst_n),
      .advance        (advance),
      .lag_armed      (lag_armed),
      .lag_ended      (lag_ended),
      .peak_valid     (peak_valid),
      .peak           (peak),
      .metric_lanes   (metric_lanes),
      .pair_lanes     (pair_lanes),
      .metric_index   (metric_index),
      .first_found    (first_found),
      .first_end_stamp(first_end_stamp),
      .first_end_lane (first_end_lane),
      .fill_stamp     (fill_stamp),
      .fill_next_stamp(fill_next_stamp),
      .fill_valid     (fill_valid),
      .fill_lane      (fill_lane),
      .det_valid      (sync_valid),
      .det_sync       (det_ctrl_sync)
  );

  // ==========================================================================
  // Report after reset
  // ==========================================================================

  // A sync found less than 290 valid beats after reset is withheld, because
  // the conditioning's DC window is not yet full and loads nothing for it.
  localparam int unsigned WINDOW_BEATS = 290;
  localparam int unsigned WINDOW_W = $clog2(WINDOW_BEATS);

  logic [WINDOW_W-1:0] window_count_q;
  logic                window_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
      window_full_q  <= 1'b0;
    end else if (cond_det_valid && !window_full_q) begin
      window_count_q <= window_count_q + 1'b1;
      window_full_q  <= window_count_q == WINDOW_W'(WINDOW_BEATS - 1);
    end
  end

  assign det_ctrl_valid = sync_valid && window_full_q;

  // ==========================================================================
  // Estimator stream
  // ==========================================================================

  // The estimator reads the stream EST_DELAY_CYCLES late. A sync whose first
  // path leads the strongest is reported up to 71 cycles after its end,
  // later than the start of its T1 capture on the undelayed stream.
  logic         [EST_DELAY_CYCLES-1:0] hold_valid_q;
  sample_beat_t [EST_DELAY_CYCLES-1:0] hold_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
    end else begin
      hold_valid_q <= {hold_valid_q[EST_DELAY_CYCLES-2:0], cond_det_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (cond_det_valid) begin
      hold_beat_q[0] <= cond_det_beat;
    end
    for (int unsigned k = 1; k < EST_DELAY_CYCLES; k++) begin
      if (hold_valid_q[k-1]) begin
        hold_beat_q[k] <= hold_beat_q[k-1];
      end
    end
  end

  assign det_est_valid = hold_valid_q[EST_DELAY_CYCLES-1];
  assign det_est_beat  = hold_beat_q[EST_DELAY_CYCLES-1];

endmodule
