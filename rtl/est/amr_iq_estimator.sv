// ============================================================================
// amr_iq_estimator.sv : IQ imbalance and carrier offset from the pair
// ============================================================================

module amr_iq_estimator
  import amr_pkg::*;
  import amr_est_table_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  cfg_est_t                    cfg,
    input  logic                        cond_est_valid,
    input  sample_beat_t                cond_est_beat,
    input  logic                        ctrl_est_start,
    input  logic                        ctrl_est_lower_half,
    input  logic signed  [COARSE_W-1:0] ctrl_est_coarse,
    input  logic                        ctrl_est_acquire,
    input  timing_t                     eq_est_timing,
    output logic                        est_ctrl_valid,
    output est_result_t                 est_ctrl_result
);

  localparam int unsigned POWER_W = 32;
  localparam int unsigned RHO_SUM_W = 26;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned WIDE_W = 43;
  localparam int unsigned GROUP_SUM_W = 40;
  localparam int unsigned COUNT_W = 10;
  localparam int unsigned EST_FFT_MUL_W = 18;

  // ==========================================================================
  // Loop rate
  // ==========================================================================

  // A capture takes the rate of the latest published loop state, except at
  // an acquisition, whose rate is zero because the loop clears it there.
  logic signed [RATE_W-1:0] rate_q;
  logic signed [RATE_W-1:0] start_rate;
  logic                     timing_unused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= '0;
    end else if (eq_est_timing.valid) begin
      rate_q <= eq_est_timing.rate;
    end
  end

  assign start_rate    = ctrl_est_acquire ? '0 : rate_q;
  assign timing_unused = ^{eq_est_timing.sf_seq, eq_est_timing.slot_num, eq_est_timing.tau};

  // ==========================================================================
  // Capture and window
  // ==========================================================================

  logic                       capture_restart;
  logic                       capture_core_valid;
  logic                       capture_core_first;
  cplx_t       [   LANES-1:0] capture_core_sample;
  logic        [         3:0] capture_bins_shift;
  logic                       capture_post_flagged;
  logic                       capture_lower_half;
  logic signed [COARSE_W-1:0] capture_coarse;
  logic signed [  RATE_W-1:0] capture_rate;

  amr_est_capture u_capture (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_window_enable   (cfg.window_enable),
      .cond_est_valid      (cond_est_valid),
      .cond_est_beat       (cond_est_beat),
      .ctrl_est_start      (ctrl_est_start),
      .ctrl_est_lower_half (ctrl_est_lower_half),
      .ctrl_est_coarse     (ctrl_est_coarse),
      .eq_est_rate         (start_rate),
      .capture_restart     (capture_restart),
      .capture_core_valid  (capture_core_valid),
      .capture_core_first  (capture_core_first),
      .capture_core_sample (capture_core_sample),
      .capture_bins_shift  (capture_bins_shift),
      .capture_post_flagged(capture_post_flagged),
      .capture_lower_half  (capture_lower_half),
      .capture_coarse      (capture_coarse),
      .capture_rate        (capture_rate)
  );

  // ==========================================================================
  // Pipeline flush
  // ==========================================================================

  // Every start flushes the transform and everything after it, so a start
  // in mid-capture abandons the old pair. The capture stage drops the older
  // beats, and the new first beat reaches the core three cycles later.
  logic pipe_flush;

  assign pipe_flush = capture_restart;

  // ==========================================================================
  // Transform
  // ==========================================================================

  logic                                 core_bins_valid;
  logic                                 core_bins_first;
  logic                                 core_bins_last;
  cplx_wide_t [LANES-1:0]               core_bins_bin;
  logic       [LANES-1:0][FFT_LOG2-1:0] core_bins_k;
  logic                                 core_bins_overflow;

  // The wider operands lower the rounding floor of the noise ratio.
  amr_fft_core #(
      .MUL_W(EST_FFT_MUL_W)
  ) u_fft_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (pipe_flush),
      .in_valid    (capture_core_valid),
      .in_first    (capture_core_first),
      .in_sample   (capture_core_sample),
      .out_valid   (core_bins_valid),
      .out_first   (core_bins_first),
      .out_last    (core_bins_last),
      .out_bin     (core_bins_bin),
      .out_k       (core_bins_k),
      .out_overflow(core_bins_overflow)
  );

  // The store follows the core's fixed output order, so the bin numbers are
  // only checked by the bound checker.
  logic core_bins_unused;

  assign core_bins_unused = ^core_bins_k;

  // ==========================================================================
  // Bin store and pair sequencer
  // ==========================================================================

  logic                                 bins_lane_valid;
  logic  [        1:0][EST_GROUP_W-1:0] bins_lane_group;
  logic                                 bins_lane_last;
  logic  [        1:0]                  bins_lane_used;
  logic  [        1:0]                  bins_lane_clip;
  cplx_t [        1:0]                  bins_lane_p1;
  cplx_t [        1:0]                  bins_lane_m1;
  cplx_t [        1:0]                  bins_lane_p2;
  cplx_t [        1:0]                  bins_lane_m2;
  logic  [POWER_W-1:0]                  bins_lane_threshold;
  logic                                 bins_post_overflow;
  logic                                 bins_edge_valid;
  logic                                 bins_edge_window;
  logic  [        7:0]                  bins_edge_cycle;
  cplx_t [        1:0]                  bins_edge_tone;
  logic  [POWER_W-1:0]                  bins_edge_power;

  amr_est_bins #(
      .POWER_W(POWER_W)
  ) u_bins (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (pipe_flush),
      .capture_bins_shift (capture_bins_shift),
      .capture_lower_half (capture_lower_half),
      .cfg_weak_shift     (cfg.weak_shift),
      .core_bins_valid    (core_bins_valid),
      .core_bins_first    (core_bins_first),
      .core_bins_last     (core_bins_last),
      .core_bins_bin      (core_bins_bin),
      .core_bins_overflow (core_bins_overflow),
      .bins_lane_valid    (bins_lane_valid),
      .bins_lane_last     (bins_lane_last),
      .bins_lane_used     (bins_lane_used),
      .bins_lane_clip     (bins_lane_clip),
      .bins_lane_group    (bins_lane_group),
      .bins_lane_p1       (bins_lane_p1),
      .bins_lane_m1       (bins_lane_m1),
      .bins_lane_p2       (bins_lane_p2),
      .bins_lane_m2       (bins_lane_m2),
      .bins_lane_threshold(bins_lane_threshold),
      .bins_post_overflow (bins_post_overflow),
      .bins_edge_valid    (bins_edge_valid),
      .bins_edge_window   (bins_edge_window),
      .bins_edge_cycle    (bins_edge_cycle),
      .bins_edge_tone     (bins_edge_tone),
      .bins_edge_power    (bins_edge_power)
  );

  // ==========================================================================
  // Band-edge branch test
  // ==========================================================================

  logic edge_check_done;
  logic edge_check_branch;
  logic edge_done_unused;

  // The test is complete long before the post stage reads it, which only
  // the bound checker confirms.
  assign edge_done_unused = edge_check_done;

  amr_est_edge #(
      .POWER_W(POWER_W)
  ) u_edge (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (pipe_flush),
      .capture_coarse    (capture_coarse),
      .capture_lower_half(capture_lower_half),
      .bins_edge_valid   (bins_edge_valid),
      .bins_edge_window  (bins_edge_window),
      .bins_edge_cycle   (bins_edge_cycle),
      .bins_edge_tone    (bins_edge_tone),
      .bins_edge_power   (bins_edge_power),
      .edge_check_done   (edge_check_done),
      .edge_check_branch (edge_check_branch)
  );

  // ==========================================================================
  // Ratio lanes
  // ==========================================================================

  logic        [1:0]                                  lane_post_done;
  logic signed [1:0][ RHO_SUM_W-1:0]                  lane_post_rho_re;
  logic signed [1:0][ RHO_SUM_W-1:0]                  lane_post_rho_im;
  logic        [1:0][     ACC_W-1:0]                  lane_post_rho_power;
  logic signed [1:0][    WIDE_W-1:0]                  lane_post_moose_re;
  logic signed [1:0][    WIDE_W-1:0]                  lane_post_moose_im;
  logic        [1:0][    WIDE_W-1:0]                  lane_post_power;
  logic        [1:0][EST_GROUPS-1:0][GROUP_SUM_W-1:0] lane_post_group_power;
  logic signed [1:0][EST_GROUPS-1:0][GROUP_SUM_W-1:0] lane_post_group_moose_re;
  logic signed [1:0][EST_GROUPS-1:0][GROUP_SUM_W-1:0] lane_post_group_moose_im;
  logic        [1:0][   COUNT_W-1:0]                  lane_post_count;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    amr_est_ratio_lane #(
        .POWER_W    (POWER_W),
        .RHO_SUM_W  (RHO_SUM_W),
        .ACC_W      (ACC_W),
        .WIDE_W     (WIDE_W),
        .GROUP_SUM_W(GROUP_SUM_W),
        .COUNT_W    (COUNT_W)
    ) u_lane (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .flush                   (pipe_flush),
        .bins_lane_valid         (bins_lane_valid),
        .bins_lane_last          (bins_lane_last),
        .bins_lane_used          (bins_lane_used[lane]),
        .bins_lane_clip          (bins_lane_clip[lane]),
        .bins_lane_group         (bins_lane_group[lane]),
        .bins_lane_p1            (bins_lane_p1[lane]),
        .bins_lane_m1            (bins_lane_m1[lane]),
        .bins_lane_p2            (bins_lane_p2[lane]),
        .bins_lane_m2            (bins_lane_m2[lane]),
        .bins_lane_threshold     (bins_lane_threshold),
        .lane_post_done          (lane_post_done[lane]),
        .lane_post_rho_re        (lane_post_rho_re[lane]),
        .lane_post_rho_im        (lane_post_rho_im[lane]),
        .lane_post_rho_power     (lane_post_rho_power[lane]),
        .lane_post_moose_re      (lane_post_moose_re[lane]),
        .lane_post_moose_im      (lane_post_moose_im[lane]),
        .lane_post_power         (lane_post_power[lane]),
        .lane_post_group_power   (lane_post_group_power[lane]),
        .lane_post_group_moose_re(lane_post_group_moose_re[lane]),
        .lane_post_group_moose_im(lane_post_group_moose_im[lane]),
        .lane_post_count         (lane_post_count[lane])
    );
  end

  // ==========================================================================
  // Passes, coefficients and checks
  // ==========================================================================

  logic        post_valid;
  est_result_t post_result;

  amr_est_post #(
      .RHO_SUM_W  (RHO_SUM_W),
      .ACC_W      (ACC_W),
      .WIDE_W     (WIDE_W),
      .GROUP_SUM_W(GROUP_SUM_W),
      .COUNT_W    (COUNT_W)
  ) u_post (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .flush                   (pipe_flush),
      .cfg                     (cfg),
      .capture_coarse          (capture_coarse),
      .capture_lower_half      (capture_lower_half),
      .capture_rate            (capture_rate),
      .capture_post_flagged    (capture_post_flagged),
      .bins_post_overflow      (bins_post_overflow),
      .edge_check_branch       (edge_check_branch),
      .lane_post_done          (lane_post_done),
      .lane_post_rho_re        (lane_post_rho_re),
      .lane_post_rho_im        (lane_post_rho_im),
      .lane_post_rho_power     (lane_post_rho_power),
      .lane_post_moose_re      (lane_post_moose_re),
      .lane_post_moose_im      (lane_post_moose_im),
      .lane_post_power         (lane_post_power),
      .lane_post_group_power   (lane_post_group_power),
      .lane_post_group_moose_re(lane_post_group_moose_re),
      .lane_post_group_moose_im(lane_post_group_moose_im),
      .lane_post_count         (lane_post_count),
      .post_valid              (post_valid),
      .post_result             (post_result)
  );

  // ==========================================================================
  // Result
  // ==========================================================================

  // Result held until the next
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_ctrl_valid  <= 1'b0;
      est_ctrl_result <= '0;
    end else begin
      est_ctrl_valid <= post_valid && !capture_restart;
      if (post_valid && !capture_restart) begin
        est_ctrl_result <= post_result;
      end
    end
  end

endmodule
