// ============================================================================
// amr_channel_est.sv : least-squares channel estimate and store
// ============================================================================

module amr_channel_est
  import amr_pkg::*;
  import amr_ch_pkg::*;
  import amr_ch_guard_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  cfg_eq_t     [      SF_CFGS-1:0] sf_cfg,
    input  cfg_dmp_t    [      SF_CFGS-1:0] sf_dmp,
    input  logic                            fft_ch_valid,
    input  tone_beat_t                      fft_ch_beat,
    input  timing_t                         eq_timing,
    input  logic                            ctrl_ch_set_valid,
    input  logic        [              1:0] ctrl_ch_set_id,
    input  logic        [NOISE_RATIO_W-1:0] ctrl_ch_noise_ratio,
    input  logic signed [        EPS_W-1:0] ctrl_ch_eps_hat,
    input  logic                            eq_ctrl_valid,
    input  eq_status_t                      eq_ctrl_status,
    input  logic                            eq_ch_ce_lost,
    output logic                            ch_eq_valid,
    output ch_beat_t                        ch_eq_beat,
    output guard_band_t                     ch_eq_guard,
    output logic                            ch_regs_corrected,
    output logic                            ch_regs_uncorrectable,
    output logic                            ch_regs_refresh_skipped,
    output logic                            ch_status_valid,
    output ch_status_t                      ch_status
);

  // ==========================================================================
  // Input and symbol information
  // ==========================================================================

  sym_info_t                  info_q;
  sym_info_t                  info;
  logic       [   BEAT_W-1:0] beat_q;
  logic       [   BEAT_W-1:0] beat;
  slot_type_e                 slot;
  logic                       sym_bad;
  logic                       ce_valid_q;
  logic                       ce_stored_q;
  logic                       store_lost;
  logic                       pair_lost;
  logic                       lost_wait_q;
  logic                       lost_apply;
  logic                       in_symbol_q;
  logic                       between;
  logic       [    EXP_W-1:0] ce_exp_q;
  logic       [BACKOFF_W-1:0] backoff_q;

  always_comb begin
    info    = fft_ch_beat.first ? fft_ch_beat.info : info_q;
    beat    = fft_ch_beat.first ? '0 : beat_q + BEAT_W'(1);
    slot    = info.desc.slot_type;
    sym_bad = info.flagged || info.overflow || info.desc.erase;
  end

  // Configuration of the symbol's own superframe
  cfg_eq_t                  cfg;
  logic    [DC_GUARD_W-1:0] cfg_dc_guard;

  always_comb begin
    cfg          = sf_cfg[info.desc.sf_seq[SF_CFG_W-1:0]];
    cfg_dc_guard = sf_dmp[info.desc.sf_seq[SF_CFG_W-1:0]].dc_guard;
  end

  // A lost store takes effect between two symbols, so that no symbol is
  // erased on part of its beats. A CE that starts meanwhile cancels it.
  // The equalizer gives up the store at a header that shows a slip, because
  // the CE window may have held it.
  assign store_lost = pair_lost || eq_ch_ce_lost;
  assign between    = fft_ch_valid ? fft_ch_beat.last : !in_symbol_q;
  assign lost_apply = (store_lost || lost_wait_q) && between;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_symbol_q <= 1'b0;
      lost_wait_q <= 1'b0;
    end else begin
      if (fft_ch_valid) begin
        in_symbol_q <= !fft_ch_beat.last;
      end
      lost_wait_q <= (store_lost || lost_wait_q) && !lost_apply &&
          !(fft_ch_valid && fft_ch_beat.first && slot == SLOT_CE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q      <= '0;
      beat_q      <= '0;
      ce_valid_q  <= 1'b0;
      ce_stored_q <= 1'b0;
      ce_exp_q    <= '0;
      backoff_q   <= '0;
    end else begin
      if (fft_ch_valid) begin
        info_q <= info;
        beat_q <= beat;
        if (fft_ch_beat.first && (slot == SLOT_CE || slot == SLOT_PAIR)) begin
          backoff_q <= info.desc.backoff;
        end
        if (fft_ch_beat.first && slot == SLOT_CE) begin
          ce_valid_q <= !sym_bad;
          if (!sym_bad) begin
            ce_stored_q <= 1'b1;
            ce_exp_q    <= info.exponent;
          end
        end
      end
      if (lost_apply) begin
        ce_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Noise ratio by coefficient set, smoothing choice
  // ==========================================================================

  // The corrector stamps the set it used on the CE slot, so the ratio of
  // that set is found by its number even when a later set has been armed
  // since. A rejected estimate arms the old number and ratio again.
  logic [NOISE_RATIO_W-1:0] ratio_table_q   [4];
  logic                     ce_in;
  logic                     ce_start;
  logic                     smooth_choice_q;
  logic                     smooth_next;

  assign ce_in    = fft_ch_valid && slot == SLOT_CE && !sym_bad;
  assign ce_start = ce_in && fft_ch_beat.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < 4; i++) begin
        ratio_table_q[i] <= '0;
      end
    end else if (ctrl_ch_set_valid) begin
      ratio_table_q[ctrl_ch_set_id] <= ctrl_ch_noise_ratio;
    end
  end

  // Latched with the CE symbol, so the symbol and every refresh until the
  // next CE symbol are smoothed alike
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smooth_choice_q <= 1'b0;
    end else if (ce_start) begin
      smooth_choice_q <= cfg.smooth_enable && smooth_next;
    end
  end

  // ==========================================================================
  // Smoothing band by coefficient set
  // ==========================================================================

  // The band of the CE symbol's own set is latched with the smoothing choice.
  // The equalizer reads it for the data symbols that use this estimate. The
  // next CE symbol cannot change it before they have left, because a sync
  // slot and a pair lie between them.
  centre_t     centre_table_q[SET_IDS];
  guard_band_t guard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < SET_IDS; i++) begin
        centre_table_q[i] <= '0;
      end
    end else if (ctrl_ch_set_valid) begin
      centre_table_q[ctrl_ch_set_id] <= guard_centre(ctrl_ch_eps_hat);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= GUARD_NONE;
    end else if (ce_start) begin
      guard_q <= guard_band(centre_table_q[info.desc.coef_id], smooth_half_width(cfg_dc_guard));
    end
  end

  assign ch_eq_guard = guard_q;

  // ==========================================================================
  // Least squares, ramp removal and smoothing
  // ==========================================================================

  logic                                        smooth_valid;
  rot_t        [TONES_PER_BEAT-1:0]            smooth_re;
  rot_t        [TONES_PER_BEAT-1:0]            smooth_im;
  logic signed [TONES_PER_BEAT-1:0][ERR_W-1:0] smooth_err_re;
  logic signed [TONES_PER_BEAT-1:0][ERR_W-1:0] smooth_err_im;
  logic        [TONES_PER_BEAT-1:0]            smooth_interior;
  est_side_t                                   smooth_side;
  est_t        [TONES_PER_BEAT-1:0]            smooth_sat_re;
  est_t        [TONES_PER_BEAT-1:0]            smooth_sat_im;
  smooth_t     [TONES_PER_BEAT-1:0]            smooth_fine_re;
  smooth_t     [TONES_PER_BEAT-1:0]            smooth_fine_im;

  amr_ch_front u_front (
      .clk            (clk),
      .rst_n          (rst_n),
      .smooth_enable  (smooth_choice_q),
      .smooth_guard   (guard_q),
      .fft_ch_valid   (fft_ch_valid),
      .fft_ch_beat    (fft_ch_beat),
      .info           (info),
      .beat           (beat),
      .ce_exponent    (ce_exp_q),
      .timing_enable  (cfg.timing_enable),
      .eq_timing      (eq_timing),
      .smooth_valid   (smooth_valid),
      .smooth_re      (smooth_re),
      .smooth_im      (smooth_im),
      .smooth_fine_re (smooth_fine_re),
      .smooth_fine_im (smooth_fine_im),
      .smooth_err_re  (smooth_err_re),
      .smooth_err_im  (smooth_err_im),
      .smooth_interior(smooth_interior),
      .smooth_side    (smooth_side)
  );

  always_comb begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      smooth_sat_re[l] = saturate_est((ROT_W + 2)'(smooth_re[l]));
      smooth_sat_im[l] = saturate_est((ROT_W + 2)'(smooth_im[l]));
    end
  end

  // ==========================================================================
  // Noise variance, smoothing choice and distortion
  // ==========================================================================

  logic                                      residual_valid;
  logic [    TONE_IDX_W-1:0]                 residual_active;
  logic [    RES_BEAT_W-1:0]                 residual_sum;
  logic                                      noise_publish;
  logic [   NOISE_VAR_W-1:0]                 noise_var;
  logic                                      noise_smoothed;
  fig_t                                      noise_sigma;
  fig_t                                      noise_sigma_edge;
  logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] look_k;
  fig_t [TONES_PER_BEAT-1:0]                 distortion;

  amr_ch_noise u_noise (
      .clk              (clk),
      .rst_n            (rst_n),
      .ce_valid         (ce_in),
      .ce_first         (fft_ch_beat.first),
      .ce_last          (fft_ch_beat.last),
      .ce_beat          (fft_ch_beat),
      .ce_ratio         (ratio_table_q[info.desc.coef_id]),
      .ce_smoothed      (smooth_choice_q),
      .smooth_valid     (smooth_valid),
      .smooth_side      (smooth_side),
      .smooth_err_re    (smooth_err_re),
      .smooth_err_im    (smooth_err_im),
      .smooth_interior  (smooth_interior),
      .residual_valid   (residual_valid),
      .residual_active  (residual_active),
      .residual_sum     (residual_sum),
      .noise_publish    (noise_publish),
      .noise_var        (noise_var),
      .noise_smoothed   (noise_smoothed),
      .noise_smooth_next(smooth_next),
      .noise_sigma      (noise_sigma),
      .noise_sigma_edge (noise_sigma_edge)
  );

  amr_ch_distortion u_distortion (
      .clk             (clk),
      .rst_n           (rst_n),
      .residual_valid  (residual_valid),
      .residual_active (residual_active),
      .residual_sum    (residual_sum),
      .noise_sigma     (noise_sigma),
      .noise_sigma_edge(noise_sigma_edge),
      .look_k          (look_k),
      .distortion      (distortion)
  );

  // ==========================================================================
  // Midamble refresh
  // ==========================================================================

  logic                             t1_first;
  logic                             t2_first;
  logic                             refresh_valid;
  est_side_t                        refresh_side;
  est_t        [TONES_PER_BEAT-1:0] refresh_re;
  est_t        [TONES_PER_BEAT-1:0] refresh_im;
  logic signed [         ANG_W-1:0] refresh_theta;
  logic                             lower;
  logic                             result_valid;
  logic signed [        SLIP_W-1:0] slip;
  logic signed [         ANG_W-1:0] theta;

  assign t1_first = fft_ch_valid && fft_ch_beat.first && slot == SLOT_PAIR && info.desc.midamble;
  assign t2_first = fft_ch_valid && fft_ch_beat.first && slot == SLOT_PAIR2 && info.desc.midamble;

  amr_ch_refresh u_refresh (
      .clk            (clk),
      .rst_n          (rst_n),
      .smooth_valid   (smooth_valid),
      .smooth_side    (smooth_side),
      .smooth_re      (smooth_sat_re),
      .smooth_im      (smooth_sat_im),
      .t1_first       (t1_first),
      .t2_first       (t2_first),
      .desc           (info.desc),
      .sym_bad        (sym_bad),
      .ce_valid       (ce_valid_q),
      .result_valid   (result_valid),
      .theta          (theta),
      .slip           (slip),
      .eq_status_valid(eq_ctrl_valid),
      .eq_status      (eq_ctrl_status),
      .refresh_valid  (refresh_valid),
      .refresh_side   (refresh_side),
      .refresh_re     (refresh_re),
      .refresh_im     (refresh_im),
      .refresh_theta  (refresh_theta),
      .lower          (lower),
      .skipped        (ch_regs_refresh_skipped),
      .store_lost     (pair_lost),
      .status_valid   (ch_status_valid),
      .status         (ch_status)
  );

  // ==========================================================================
  // Ramp return
  // ==========================================================================

  logic                                        back_in_valid;
  est_smooth_t [TONES_PER_BEAT-1:0]            back_in_re;
  est_smooth_t [TONES_PER_BEAT-1:0]            back_in_im;
  logic        [TONES_PER_BEAT-1:0][ANG_W-1:0] back_angle;
  est_side_t                                   back_in_side;
  back_t       [TONES_PER_BEAT-1:0]            back_re;
  back_t       [TONES_PER_BEAT-1:0]            back_im;
  logic        [TONES_PER_BEAT-1:0]            back_valid;
  est_side_t   [   ROT_LATENCY-1:0]            back_side_q;

  // Refresh words take the rotators ahead of the estimation pass, which the
  // pass timing never lets meet. The estimation pass enters with the
  // smoother's unrounded output, so that a stored tone is rounded once.
  always_comb begin
    if (refresh_valid) begin
      back_in_valid = 1'b1;
      back_in_side  = refresh_side;
      for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
        back_in_re[l] = est_smooth_t'(refresh_re[l]) <<< SMOOTH_FRAC;
        back_in_im[l] = est_smooth_t'(refresh_im[l]) <<< SMOOTH_FRAC;
        back_angle[l] = -ramp_angle(refresh_side.k[l], backoff_q) - ANG_W'(refresh_theta);
      end
    end else begin
      back_in_valid = smooth_valid;
      back_in_side  = smooth_side;
      for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
        back_in_re[l] = saturate_smooth(smooth_fine_re[l]);
        back_in_im[l] = saturate_smooth(smooth_fine_im[l]);
        back_angle[l] = -ramp_angle(smooth_side.k[l], backoff_q);
      end
    end
  end

  for (genvar l = 0; l < TONES_PER_BEAT; l++) begin : g_back
    amr_cordic_rot #(
        .IN_W    (EST_W),
        .ANG_W   (ANG_W),
        .IN_FRAC (SMOOTH_FRAC),
        .OUT_DROP(EST_FRAC)
    ) u_rot (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (back_in_valid),
        .in_x     (back_in_re[l]),
        .in_y     (back_in_im[l]),
        .in_angle (back_angle[l]),
        .out_valid(back_valid[l]),
        .out_x    (back_re[l]),
        .out_y    (back_im[l])
    );
  end

  always_ff @(posedge clk) begin
    back_side_q <= {back_side_q[ROT_LATENCY-2:0], back_in_side};
  end

  // ==========================================================================
  // Store writes and reads
  // ==========================================================================

  est_side_t                                      back_side;
  cplx_t     [TONES_PER_BEAT-1:0]                 back_h;
  logic      [   PILOT_IDX_W-1:0]                 pilot_count_q;
  logic      [   PILOT_IDX_W-1:0]                 pilot_base;
  logic      [TONES_PER_BEAT-1:0]                 st_wr_valid;
  logic      [TONES_PER_BEAT-1:0]                 st_rd_valid;
  logic      [TONES_PER_BEAT-1:0]                 st_pilot;
  logic      [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] st_wr_index;
  logic      [TONES_PER_BEAT-1:0]                 lk_rd_valid;
  logic      [TONES_PER_BEAT-1:0]                 lk_pilot;
  logic      [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] lk_index;
  logic      [TONES_PER_BEAT-1:0]                 rd_valid;
  logic      [TONES_PER_BEAT-1:0]                 rd_pilot;
  logic      [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] rd_index;
  cplx_t     [TONES_PER_BEAT-1:0]                 rd_h;
  logic      [TONES_PER_BEAT-1:0]                 rd_bad;

  assign back_side = back_side_q[ROT_LATENCY-1];

  // Pilot numbers run in stream order from the first beat of each pass.
  always_comb begin
    pilot_base = back_side.first ? ((back_side.kind != PASS_CE && !lower) ?
                                    PILOT_IDX_W'(PILOT_TONES / 2) : '0) : pilot_count_q;
    // Pilots are 20 tones apart, so a beat holds at most one of them.
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      back_h[l].re = saturate_tone(back_re[l]);
      back_h[l].im = saturate_tone(back_im[l]);
      st_pilot[l] = back_side.pilot[l];
      st_wr_index[l] = back_side.pilot[l] ? TONE_IDX_W'(pilot_base) :
          back_side.active + TONE_IDX_W'(l);
      st_wr_valid[l] = back_valid[0] && (back_side.kind != PASS_PAIR);
      st_rd_valid[l] = back_valid[0] && (back_side.kind == PASS_PAIR);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_count_q <= '0;
    end else if (back_valid[0]) begin
      pilot_count_q <= pilot_base + PILOT_IDX_W'($countones(back_side.pilot));
    end
  end

  // Pair reads share the read port with lookups, which the delay keeps
  // apart in time.
  always_comb begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      rd_valid[l] = st_rd_valid[l] || lk_rd_valid[l];
      rd_pilot[l] = st_rd_valid[l] ? st_pilot[l] : lk_pilot[l];
      rd_index[l] = st_rd_valid[l] ? st_wr_index[l] : lk_index[l];
    end
  end

  amr_ch_store u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_valid        (st_wr_valid),
      .wr_pilot        (st_pilot),
      .wr_index        (st_wr_index),
      .wr_h            (back_h),
      .rd_valid        (rd_valid),
      .rd_pilot        (rd_pilot),
      .rd_index        (rd_index),
      .rd_h            (rd_h),
      .rd_bad          (rd_bad),
      .rd_corrected    (ch_regs_corrected),
      .rd_uncorrectable(ch_regs_uncorrectable)
  );

  // ==========================================================================
  // Pair phase against the stored half
  // ==========================================================================

  amr_ch_align u_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .back_valid  (back_valid[0]),
      .back_side   (back_side),
      .back_h      (back_h),
      .rd_h        (rd_h),
      .rd_bad      (rd_bad),
      .result_valid(result_valid),
      .theta       (theta),
      .slip        (slip)
  );

  // ==========================================================================
  // Lookup path
  // ==========================================================================

  amr_ch_lookup u_lookup (
      .clk         (clk),
      .rst_n       (rst_n),
      .fft_ch_valid(fft_ch_valid),
      .fft_ch_beat (fft_ch_beat),
      .info        (info),
      .ce_valid    (ce_valid_q),
      .ce_stored   (ce_stored_q),
      .ce_exponent (ce_exp_q),
      .rd_h        (rd_h),
      .rd_bad      (rd_bad),
      .noise_var   (noise_var),
      .smoothed    (noise_smoothed),
      .distortion  (distortion),
      .look_k      (look_k),
      .lk_rd_valid (lk_rd_valid),
      .lk_pilot    (lk_pilot),
      .lk_index    (lk_index),
      .ch_eq_valid (ch_eq_valid),
      .ch_eq_beat  (ch_eq_beat)
  );

  // The lanes run in step and only the valid of lane 0 is used. The
  // equalizer settings other than smoothing belong to the equalizer.
  logic unused_signals;
  assign unused_signals = ^{cfg, sf_dmp, back_valid, back_side.k, back_side.last, noise_publish};

endmodule
