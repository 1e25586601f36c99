// ============================================================================
// amr_ch_front.sv : least squares, ramp removal and smoothing
// ============================================================================

module amr_ch_front
  import amr_pkg::*;
  import amr_seq_pkg::*;
  import amr_ch_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        smooth_enable,
    input  logic                                        fft_ch_valid,
    input  tone_beat_t                                  fft_ch_beat,
    input  sym_info_t                                   info,
    input  logic        [        BEAT_W-1:0]            beat,
    input  logic        [         EXP_W-1:0]            ce_exponent,
    input  logic        [               7:0]            backoff,
    output logic                                        smooth_valid,
    output rot_t        [TONES_PER_BEAT-1:0]            smooth_re,
    output rot_t        [TONES_PER_BEAT-1:0]            smooth_im,
    output logic signed [TONES_PER_BEAT-1:0][ERR_W-1:0] smooth_err_re,
    output logic signed [TONES_PER_BEAT-1:0][ERR_W-1:0] smooth_err_im,
    output logic        [TONES_PER_BEAT-1:0]            smooth_interior,
    output est_side_t                                   smooth_side
);

  // Sequences padded to the reach of their indices
  localparam logic [2047:0] CE_SIGN_PAD = 2048'(CE_SIGN);
  localparam logic [1023:0] TRAIN_SIGN_PAD = 1024'(TRAIN_SIGN);

  // ==========================================================================
  // Least squares
  // ==========================================================================

  slot_type_e                       slot;
  logic                             sym_bad;
  logic                             pair_half;
  logic                             est_in;
  logic signed [               5:0] exp_diff;
  est_t        [TONES_PER_BEAT-1:0] ls_re;
  est_t        [TONES_PER_BEAT-1:0] ls_im;
  est_side_t                        ls_side;
  logic                             ls_valid_q;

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
      if (slot == SLOT_CE) begin
        negate = CE_SIGN_PAD[active];
        re     = (EST_W + 9)'(fft_ch_beat.tone[l].re);
        im     = (EST_W + 9)'(fft_ch_beat.tone[l].im);
      end else begin
        // Training tones are brought to the CE symbol's exponent
        negate = TRAIN_SIGN_PAD[10'(magnitude-TONE_IDX_W'(1))];
        if (exp_diff >= 0) begin
          re = (EST_W + 9)'(fft_ch_beat.tone[l].re) <<< exp_diff[2:0];
          im = (EST_W + 9)'(fft_ch_beat.tone[l].im) <<< exp_diff[2:0];
        end else begin
          re = (EST_W + 9)'(fft_ch_beat.tone[l].re) >>> 3'(-exp_diff);
          im = (EST_W + 9)'(fft_ch_beat.tone[l].im) >>> 3'(-exp_diff);
        end
      end
      ls_re[l] <= saturate_est((ROT_W + 2)'(negate ? -re : re));
      ls_im[l] <= saturate_est((ROT_W + 2)'(negate ? -im : im));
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_valid_q <= 1'b0;
    end else begin
      ls_valid_q <= est_in;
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
        .in_valid (ls_valid_q),
        .in_x     (ls_re[l]),
        .in_y     (ls_im[l]),
        .in_angle (ramp_angle(ls_side.k[l], backoff)),
        .out_valid(derot_valid[l]),
        .out_x    (derot_re[l]),
        .out_y    (derot_im[l])
    );
  end

  always_ff @(posedge clk) begin
    derot_side_q <= {derot_side_q[ROT_LATENCY-2:0], ls_side};
  end

  // Valid beside the side information, to check the rotator latency
  logic [ROT_LATENCY-1:0] derot_valid_q;
  logic                   derot_side_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derot_valid_q <= '0;
    end else begin
      derot_valid_q <= {derot_valid_q[ROT_LATENCY-2:0], ls_valid_q};
    end
  end

  assign derot_side_valid_q = derot_valid_q[ROT_LATENCY-1];

  // ==========================================================================
  // Smoothing
  // ==========================================================================

  logic [    SIDE_W-1:0] smooth_side_bits;
  logic [TONE_IDX_W-1:0] smooth_unused_active;

  amr_ch_smooth #(
      .IN_W  (ROT_W),
      .SIDE_W(SIDE_W)
  ) u_smooth (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (smooth_enable),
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

  // Only lane 0 valids are used, the lanes run in step.
  logic unused_signals;
  assign unused_signals = ^{
      derot_valid, derot_side_valid_q, smooth_unused_active, fft_ch_beat.pilot, fft_ch_beat.first,
      fft_ch_beat.last, fft_ch_beat.info
  };

endmodule
