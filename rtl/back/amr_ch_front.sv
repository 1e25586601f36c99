// ============================================================================
// amr_ch_front.sv : least squares, ramp removal and smoothing
// ============================================================================

module amr_ch_front
  import amr_pkg::*;
  import amr_seq_pkg::*;
  import amr_ch_pkg::*;
  import amr_ch_guard_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        smooth_enable,
    input  guard_band_t                                 smooth_guard,
    input  logic                                        fft_ch_valid,
    input  tone_beat_t                                  fft_ch_beat,
    input  sym_info_t                                   info,
    input  logic        [        BEAT_W-1:0]            beat,
    input  logic        [         EXP_W-1:0]            ce_exponent,
    input  logic                                        timing_enable,
    input  timing_t                                     eq_timing,
    output logic                                        smooth_valid,
    output rot_t        [TONES_PER_BEAT-1:0]            smooth_re,
    output rot_t        [TONES_PER_BEAT-1:0]            smooth_im,
    output logic signed [TONES_PER_BEAT-1:0][ERR_W-1:0] smooth_err_re,
    output logic signed [TONES_PER_BEAT-1:0][ERR_W-1:0] smooth_err_im,
    output logic        [TONES_PER_BEAT-1:0]            smooth_interior,
    output est_side_t                                   smooth_side
);

  // Sequences padded to the reach of their indices
  localparam logic [FFT_N-1:0] CE_SIGN_PAD = FFT_N'(CE_SIGN);
  localparam logic [FFT_N/2-1:0] TRAIN_SIGN_PAD = (FFT_N / 2)'(TRAIN_SIGN);

  // ==========================================================================
  // Least squares
  // ==========================================================================

  slot_type_e                                  slot;
  logic                                        sym_bad;
  logic                                        pair_half;
  logic                                        est_in;
  logic signed [         EXP_W+1:0]            exp_diff;
  logic signed [TONES_PER_BEAT-1:0][EST_W+8:0] ls_raw_re;
  logic signed [TONES_PER_BEAT-1:0][EST_W+8:0] ls_raw_im;
  logic        [TONES_PER_BEAT-1:0]            ls_negate;
  est_t        [TONES_PER_BEAT-1:0]            ls_re;
  est_t        [TONES_PER_BEAT-1:0]            ls_im;
  est_side_t                                   ls_side;
  logic                                        ls_valid_q;

  assign slot = info.desc.slot_type;
  assign sym_bad = info.flagged || info.overflow || info.desc.erase;

  // Only the populated half of a midamble T1 window is estimated.
  assign pair_half = info.desc.lower_half ? (beat < BEAT_W'(HALF_BEATS)) : (beat >= BEAT_W'(HALF_BEATS));
  assign est_in = fft_ch_valid && ((slot == SLOT_CE && !sym_bad) ||
                                   (slot == SLOT_PAIR && info.desc.midamble && pair_half));
  assign exp_diff = $signed({2'b0, info.exponent}) - $signed({2'b0, ce_exponent});

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic        [TONE_IDX_W-1:0] active;
      logic signed [TONE_IDX_W-1:0] k;
      logic        [TONE_IDX_W-1:0] magnitude;
      logic                         negate;
      logic signed [     EST_W+8:0] re;
      logic signed [     EST_W+8:0] im;
      active    = TONE_IDX_W'(beat) * TONE_IDX_W'(TONES_PER_BEAT) + TONE_IDX_W'(l);
      k         = $signed(fft_ch_beat.k[l]);
      magnitude = k[TONE_IDX_W-1] ? TONE_IDX_W'(-k) : TONE_IDX_W'(k);
      re        = (EST_W + 9)'(fft_ch_beat.tone[l].re) <<< EST_FRAC;
      im        = (EST_W + 9)'(fft_ch_beat.tone[l].im) <<< EST_FRAC;
      if (slot == SLOT_CE) begin
        negate = CE_SIGN_PAD[active];
      end else begin
        // Training tones are brought to the CE symbol's exponent, rounded
        negate = TRAIN_SIGN_PAD[MAG_W'(magnitude-TONE_IDX_W'(1))];
        if (exp_diff >= 0) begin
          re = re <<< exp_diff[2:0];
          im = im <<< exp_diff[2:0];
        end else begin
          re = (re + ((EST_W + 9)'(1) <<< (3'(-exp_diff) - 3'd1))) >>> 3'(-exp_diff);
          im = (im + ((EST_W + 9)'(1) <<< (3'(-exp_diff) - 3'd1))) >>> 3'(-exp_diff);
        end
      end
      ls_raw_re[l] <= re;
      ls_raw_im[l] <= im;
      ls_negate[l] <= negate;
    end
    ls_side.kind <= (slot == SLOT_CE) ? PASS_CE : PASS_PAIR;
    ls_side.first <= (beat == '0) || (slot != SLOT_CE && beat == BEAT_W'(HALF_BEATS));
    ls_side.last   <= (beat == BEAT_W'(TONE_BEATS - 1)) || (slot != SLOT_CE && beat == BEAT_W'(HALF_BEATS - 1));
    ls_side.active <= TONE_IDX_W'(beat) * TONE_IDX_W'(TONES_PER_BEAT);
    ls_side.k <= fft_ch_beat.k;
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      ls_side.pilot[l] <= is_pilot(fft_ch_beat.k[l]);
    end
  end

  // A pair several exponents above the CE can exceed the estimate's range
  // before its sign is applied, so saturation looks at the full width.
  localparam logic signed [EST_W+8:0] RAW_MAX = (EST_W + 9)'(EST_MAX);

  function automatic est_t saturate_raw(input logic signed [EST_W+8:0] value);
    if (value > RAW_MAX) return est_t'(RAW_MAX);
    if (value < -RAW_MAX) return est_t'(-RAW_MAX);
    return est_t'(value);
  endfunction

  // Known signs and saturation take the first cycle of the ramp delay, which
  // keeps them off the input path.
  always_comb begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic signed [EST_W+8:0] re;
      logic signed [EST_W+8:0] im;
      re = $signed(ls_raw_re[l]);
      im = $signed(ls_raw_im[l]);
      ls_re[l] = saturate_raw(ls_negate[l] ? -re : re);
      ls_im[l] = saturate_raw(ls_negate[l] ? -im : im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_valid_q <= 1'b0;
    end else begin
      ls_valid_q <= est_in;
    end
  end

  // ==========================================================================
  // Loop timing of the superframe
  // ==========================================================================

  // The copy follows the equalizer's published state within one superframe.
  // A CE rebases it as the equalizer does at its next update, because the
  // equalizer never sees the CE and publishes nothing for it.
  logic signed [     TAU_W-1:0] loop_tau_q;
  logic signed [    RATE_W-1:0] loop_rate_q;
  logic        [SLOT_NUM_W-1:0] loop_slot_q;
  logic        [  SF_SEQ_W-1:0] loop_sf_q;
  logic                         ce_first;

  assign ce_first = fft_ch_valid && fft_ch_beat.first && slot == SLOT_CE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_tau_q  <= '0;
      loop_rate_q <= '0;
      loop_slot_q <= '0;
      loop_sf_q   <= '0;
    end else if (ce_first) begin
      loop_tau_q  <= '0;
      loop_slot_q <= info.desc.slot_num;
      loop_sf_q   <= info.desc.sf_seq;
      if (info.desc.lock_first) begin
        loop_rate_q <= '0;
      end
    end else if (eq_timing.valid && eq_timing.sf_seq == loop_sf_q) begin
      loop_tau_q  <= eq_timing.tau;
      loop_rate_q <= eq_timing.rate;
      loop_slot_q <= eq_timing.slot_num;
    end
  end

  // ==========================================================================
  // Ramp of each symbol
  // ==========================================================================

  // The removed ramp is k times the back-off for a CE, and k times the
  // back-off plus tau_p - w for a midamble pair, in 2^-16 samples.
  localparam int unsigned RAMP_W = FFT_LOG2 + TAU_FRAC;
  localparam int unsigned DRIFT_W = RATE_W + SLOT_NUM_W + 1;
  localparam int unsigned RATE_DROP = RATE_FRAC - TAU_FRAC;
  localparam int unsigned RAMP_DELAY = 4;
  localparam int unsigned FRAC_PROD_W = TONE_IDX_W + TAU_FRAC + 1;
  localparam int unsigned WHOLE_W = WIN_OFS_W + 2;

  logic                         ramp_first;
  logic                         ramp_timed;
  logic        [SLOT_NUM_W-1:0] ramp_distance;
  logic signed [    RATE_W-1:0] ramp_rate_q;
  logic        [SLOT_NUM_W-1:0] ramp_distance_q;
  logic signed [   DRIFT_W-1:0] ramp_drift_q;
  logic signed [    RAMP_W-1:0] ramp_base_q;
  logic signed [    RAMP_W-1:0] ramp_total_q;
  logic signed [   WHOLE_W-1:0] ramp_whole;

  assign ramp_first = fft_ch_valid && fft_ch_beat.first;
  assign ramp_timed = timing_enable && slot == SLOT_PAIR;
  assign ramp_distance = info.desc.slot_num - loop_slot_q;
  assign ramp_whole = WHOLE_W'($signed(
      {1'b0, info.desc.backoff}
  )) - WHOLE_W'($signed(
      info.desc.win_offset
  ));

  // Held for the whole symbol, so that a loop update during the window
  // waits for the next symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_rate_q     <= '0;
      ramp_distance_q <= '0;
      ramp_base_q     <= '0;
    end else if (ramp_first) begin
      if (ramp_timed) begin
        ramp_rate_q     <= loop_rate_q;
        ramp_distance_q <= ramp_distance;
        ramp_base_q     <= RAMP_W'(loop_tau_q) + (RAMP_W'(ramp_whole) <<< TAU_FRAC);
      end else begin
        ramp_rate_q     <= '0;
        ramp_distance_q <= '0;
        ramp_base_q     <= RAMP_W'($signed({1'b0, info.desc.backoff})) <<< TAU_FRAC;
      end
    end
  end

  // tau_p takes r d rounded to the fractional bits of tau. The product
  // waits a cycle behind the held values, off the input path.
  logic signed [RAMP_W-1:0] ramp_held_q;

  always_ff @(posedge clk) begin
    ramp_drift_q <= DRIFT_W'(ramp_rate_q) * $signed({1'b0, ramp_distance_q});
    ramp_held_q <= ramp_base_q;
    ramp_total_q <= ramp_held_q +
        RAMP_W'((ramp_drift_q + DRIFT_W'(1 << (RATE_DROP - 1))) >>> RATE_DROP);
  end

  // Angle k T / N in 2^-16 turns, whole and fractional samples apart
  logic        [TONES_PER_BEAT-1:0][         ANG_W-1:0] whole_angle_q;
  logic signed [TONES_PER_BEAT-1:0][   FRAC_PROD_W-1:0] frac_angle_q;
  logic        [TONES_PER_BEAT-1:0][         ANG_W-1:0] ramp_angle_q;
  est_side_t   [    RAMP_DELAY-1:0]                     ls_side_q;
  est_t        [    RAMP_DELAY-1:0][TONES_PER_BEAT-1:0] ls_re_q;
  est_t        [    RAMP_DELAY-1:0][TONES_PER_BEAT-1:0] ls_im_q;
  logic        [    RAMP_DELAY-1:0]                     ls_delay_valid_q;

  always_ff @(posedge clk) begin
    ls_side_q <= {ls_side_q[RAMP_DELAY-2:0], ls_side};
    ls_re_q   <= {ls_re_q[RAMP_DELAY-2:0], ls_re};
    ls_im_q   <= {ls_im_q[RAMP_DELAY-2:0], ls_im};
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic signed [TONE_IDX_W-1:0] k;
      logic signed [TONE_IDX_W-1:0] whole;
      k     = $signed(ls_side_q[1].k[l]);
      whole = $signed(ramp_total_q[RAMP_W-1:TAU_FRAC]);
      whole_angle_q[l] <= ANG_W'(k * whole) << (ANG_W - FFT_LOG2);
      frac_angle_q[l] <= FRAC_PROD_W'(k) * $signed({1'b0, ramp_total_q[TAU_FRAC-1:0]});
      ramp_angle_q[l]  <= whole_angle_q[l] +
          ANG_W'((frac_angle_q[l] + FRAC_PROD_W'(1 << (FFT_LOG2 - 1))) >>> FFT_LOG2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_delay_valid_q <= '0;
    end else begin
      ls_delay_valid_q <= {ls_delay_valid_q[RAMP_DELAY-2:0], ls_valid_q};
    end
  end

  // ==========================================================================
  // Back-off ramp removal
  // ==========================================================================

  rot_t      [TONES_PER_BEAT-1:0] derot_re;
  rot_t      [TONES_PER_BEAT-1:0] derot_im;
  logic      [TONES_PER_BEAT-1:0] derot_valid;
  est_side_t [   ROT_LATENCY-1:0] derot_side_q;

  for (genvar l = 0; l < TONES_PER_BEAT; l++) begin : g_derot
    amr_cordic_rot #(
        .IN_W (EST_W),
        .ANG_W(ANG_W)
    ) u_rot (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ls_delay_valid_q[RAMP_DELAY-1]),
        .in_x     (ls_re_q[RAMP_DELAY-1][l]),
        .in_y     (ls_im_q[RAMP_DELAY-1][l]),
        .in_angle (ramp_angle_q[l]),
        .out_valid(derot_valid[l]),
        .out_x    (derot_re[l]),
        .out_y    (derot_im[l])
    );
  end

  always_ff @(posedge clk) begin
    derot_side_q <= {derot_side_q[ROT_LATENCY-2:0], ls_side_q[RAMP_DELAY-1]};
  end

  // Valid beside the side information, to check the rotator latency
  logic [ROT_LATENCY-1:0] derot_valid_q;
  logic                   derot_side_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derot_valid_q <= '0;
    end else begin
      derot_valid_q <= {derot_valid_q[ROT_LATENCY-2:0], ls_delay_valid_q[RAMP_DELAY-1]};
    end
  end

  assign derot_side_valid_q = derot_valid_q[ROT_LATENCY-1];

  // ==========================================================================
  // Smoothing
  // ==========================================================================

  logic [    SIDE_W-1:0] smooth_side_bits;
  logic [TONE_IDX_W-1:0] smooth_unused_active;

  amr_ch_smooth #(
      .IN_W    (ROT_W),
      .SIDE_W  (SIDE_W),
      .ERR_DROP(EST_FRAC)
  ) u_smooth (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (smooth_enable),
      .guard       (smooth_guard),
      .in_valid    (derot_valid[0]),
      .in_active   (derot_side_q[ROT_LATENCY-1].active),
      .in_re       (derot_re),
      .in_im       (derot_im),
      .in_side     (derot_side_q[ROT_LATENCY-1]),
      .out_valid   (smooth_valid),
      .out_active  (smooth_unused_active),
      .out_re      (smooth_re),
      .out_im      (smooth_im),
      .out_err_re  (smooth_err_re),
      .out_err_im  (smooth_err_im),
      .out_interior(smooth_interior),
      .out_side    (smooth_side_bits)
  );

  assign smooth_side = est_side_t'(smooth_side_bits);

  // The lanes run in step and only the valid of lane 0 is used.
  logic unused_signals;
  assign unused_signals = ^{
      derot_valid, derot_side_valid_q, smooth_unused_active, fft_ch_beat.pilot, fft_ch_beat.first,
      fft_ch_beat.last, fft_ch_beat.info
  };

endmodule
