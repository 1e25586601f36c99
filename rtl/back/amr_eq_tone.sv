// ============================================================================
// amr_eq_tone.sv : one-tap MMSE equalization and SNR weight of a tone
// ============================================================================

module amr_eq_tone
  import amr_pkg::*;
  import amr_ch_guard_pkg::*;
#(
    localparam int unsigned POWER_W = 32
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  cplx_t                           in_y,
    input  cplx_t                           in_h,
    input  logic        [      POWER_W-1:0] in_noise,
    input  logic        [      POWER_W-1:0] in_distortion,
    input  logic                            in_smoothed,
    input  filter_e                         in_filter,
    input  logic        [   TONE_IDX_W-1:0] in_k,
    input  logic signed [        EXP_W-1:0] in_exp_diff,
    input  logic                            in_pilot,
    output cplx_t                           out_y,
    output eq_weight_t                      out_weight,
    output logic        [ERROR_SHARE_W-1:0] out_error_share,
    output eq_gain_t                        out_gain,
    output eq_bias_t                        out_bias
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  // The output is Q2.13. 1 / (|H|^2 + sigma^2) comes as an 18-bit mantissa
  // and a shift, conj(H) times that mantissa is cut back to 18 bits.
  localparam int unsigned RECIP_W = 18;
  localparam int unsigned RECIP_LATENCY = 7;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned MANT_W = 16;
  localparam int unsigned RATIO_W = MANT_W + RECIP_W;
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned G_W = 18;
  localparam int unsigned PROD_W = TONE_W + G_W + 1;
  localparam logic signed [PROD_W+8:0] Y_MAX = (PROD_W + 9)'((1 << (TONE_W - 1)) - 1);

  // Weight exponents stay signed until the output. A weight product with
  // its leading one at bit 30 and exponent x is 2^(x + 28), which the output
  // exponent carries with a bias of 14.
  localparam int unsigned W_EXP_W = 9;
  localparam logic signed [W_EXP_W-1:0] WEIGHT_OFFSET = 9'sd42;
  localparam logic signed [W_EXP_W-1:0] WEIGHT_EXP_MAX = W_EXP_W'((1 << WEIGHT_EXP_W) - 1);
  localparam eq_weight_t WEIGHT_TOP = '{
      exponent: '1,
      mantissa: WEIGHT_MANT_W'((1 << WEIGHT_MANT_W) - 2)
  };

  // Share of the least-squares noise that each smoother filter keeps, in
  // 2^-8: (1 2 2 2 1) / 8 keeps 14/64, (1 2 1) / 4 keeps 6/16 and the edge
  // filter (10 6 3 0 -3) / 16 keeps 154/256.
  localparam int unsigned SHARE_W = 8;
  localparam logic [SHARE_W-1:0] SHARE_INNER = 8'd56;
  localparam logic [SHARE_W-1:0] SHARE_NEAR = 8'd96;
  localparam logic [SHARE_W-1:0] SHARE_EDGE = 8'd154;

  // ==========================================================================
  // Stage 1 and 2: power of the estimate, share of the estimate error
  // ==========================================================================

  function automatic logic [POWER_W-1:0] double_power(input logic [POWER_W-1:0] power);
    if (power[POWER_W-1]) return '1;
    return power << 1;
  endfunction

  cplx_t                             y_s1;
  cplx_t                             h_s1;
  logic        [        POWER_W-1:0] noise_s1;
  logic        [        POWER_W-1:0] distortion_s1;
  logic                              smoothed_s1;
  logic                              pilot_s1;
  logic                              double_s1;
  logic        [        SHARE_W-1:0] share_s1;
  logic signed [          EXP_W-1:0] exp_s1;
  logic        [        POWER_W-1:0] hre_sq_s2;
  logic        [        POWER_W-1:0] him_sq_s2;
  logic        [        POWER_W-1:0] noise_s2;
  logic        [POWER_W+SHARE_W-1:0] share_s2;
  logic        [        POWER_W-1:0] distortion_s2;
  logic                              smoothed_s2;
  logic                              pilot_s2;
  cplx_t                             y_s2;
  cplx_t                             h_s2;
  logic signed [          EXP_W-1:0] exp_s2;

  // Filter of the tone. A tone that keeps its least-squares value counts as
  // unsmoothed, and a one-sided filter beside the DC guard takes twice its
  // group's distortion, because the distortion figure scales only the
  // band edges.
  logic        [     TONE_IDX_W-1:0] k_abs;
  logic        [        SHARE_W-1:0] share;
  logic                              band_edge;
  logic                              double_distortion;

  always_comb begin
    k_abs = in_k[TONE_IDX_W-1] ? -in_k : in_k;
    band_edge = k_abs == TONE_IDX_W'(1) || k_abs == TONE_IDX_W'(ACTIVE_TONES / 2);
    double_distortion = 1'b0;
    case (in_filter)
      FILTER_UP, FILTER_DOWN: begin
        share             = SHARE_EDGE;
        double_distortion = !band_edge;
      end
      FILTER_NEAR: share = SHARE_NEAR;
      default:     share = SHARE_INNER;
    endcase
  end

  always_ff @(posedge clk) begin
    y_s1          <= in_y;
    h_s1          <= in_h;
    noise_s1      <= in_noise;
    distortion_s1 <= in_distortion;
    smoothed_s1   <= in_smoothed && in_filter != FILTER_NONE;
    pilot_s1      <= in_pilot;
    double_s1     <= double_distortion;
    share_s1      <= share;
    exp_s1        <= in_exp_diff;
    hre_sq_s2     <= POWER_W'($signed(h_s1.re) * $signed(h_s1.re));
    him_sq_s2     <= POWER_W'($signed(h_s1.im) * $signed(h_s1.im));
    noise_s2      <= noise_s1;
    share_s2      <= noise_s1 * share_s1;
    distortion_s2 <= double_s1 ? double_power(distortion_s1) : distortion_s1;
    smoothed_s2   <= smoothed_s1;
    pilot_s2      <= pilot_s1;
    y_s2          <= y_s1;
    h_s2          <= h_s1;
    exp_s2        <= exp_s1;
  end

  // ==========================================================================
  // Stage 3 and 4: denominator, LLR noise variance
  // ==========================================================================

  // v = sigma^2 + e, with e = sigma^2 unsmoothed or c sigma^2 + D smoothed.
  // A pilot's D is limited to sigma^2, because the pilots' weights only set
  // the noise factor's prediction, which must not hide a CE symbol's error
  // behind a few groups whose D is far too large.
  logic [POWER_W-1:0] power_s3;
  logic [POWER_W-1:0] noise_s3;
  logic [  POWER_W:0] variance_part_s3;
  logic [POWER_W-1:0] distortion_s3;
  logic [  POWER_W:0] den_sum_s4;
  logic [POWER_W-1:0] den_s4;
  logic [POWER_W-1:0] power_s4;
  logic [POWER_W+1:0] variance_sum_s4;
  logic [POWER_W-1:0] variance_s4;
  logic               den_valid_s4;
  logic [        3:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], in_valid};
    end
  end

  assign den_valid_s4 = valid_q[3];

  always_ff @(posedge clk) begin
    power_s3 <= hre_sq_s2 + him_sq_s2;
    noise_s3 <= noise_s2;
    if (smoothed_s2) begin
      variance_part_s3 <= {1'b0, noise_s2} + (POWER_W + 1)'(share_s2 >> SHARE_W);
      distortion_s3    <= (pilot_s2 && distortion_s2 > noise_s2) ? noise_s2 : distortion_s2;
    end else begin
      variance_part_s3 <= {noise_s2, 1'b0};
      distortion_s3    <= '0;
    end
    den_sum_s4      <= {1'b0, power_s3} + {1'b0, noise_s3};
    variance_sum_s4 <= {1'b0, variance_part_s3} + (POWER_W + 2)'(distortion_s3);
    power_s4        <= power_s3;
  end

  // The sum saturates after its register, ahead of the leading-one search
  // of the reciprocal, because the select on the carry did not fit behind
  // the add in the whole-design synthesis.
  assign den_s4 = den_sum_s4[POWER_W] ? '1 : den_sum_s4[POWER_W-1:0];
  assign variance_s4 = (variance_sum_s4[POWER_W+1:POWER_W] != '0) ? '1 :
      variance_sum_s4[POWER_W-1:0];

  // ==========================================================================
  // Noise mantissa for the estimate's share
  // ==========================================================================

  // sigma^2 and |H|^2 taken as their upper 16 bits from the leading one,
  // rounded down
  localparam int unsigned NOISE_TOP_W = 16;
  localparam int unsigned LEAD_W = $clog2(POWER_W);

  logic [NOISE_TOP_W-1:0] noise_top_s4;
  logic [     LEAD_W-1:0] noise_lead_s4;
  logic [NOISE_TOP_W-1:0] power_top_s4;
  logic [     LEAD_W-1:0] power_lead_s4;

  always_ff @(posedge clk) begin
    logic [LEAD_W-1:0] lead;
    lead = '0;
    for (int unsigned i = 0; i < POWER_W; i++) begin
      if (noise_s3[i]) lead = LEAD_W'(i);
    end
    noise_lead_s4 <= lead;
    if (lead >= LEAD_W'(NOISE_TOP_W - 1)) begin
      noise_top_s4 <= NOISE_TOP_W'(noise_s3 >> (lead - LEAD_W'(NOISE_TOP_W - 1)));
    end else begin
      noise_top_s4 <= NOISE_TOP_W'(noise_s3 << (LEAD_W'(NOISE_TOP_W - 1) - lead));
    end
  end

  always_ff @(posedge clk) begin
    logic [LEAD_W-1:0] lead;
    lead = '0;
    for (int unsigned i = 0; i < POWER_W; i++) begin
      if (power_s3[i]) lead = LEAD_W'(i);
    end
    power_lead_s4 <= lead;
    if (lead >= LEAD_W'(NOISE_TOP_W - 1)) begin
      power_top_s4 <= NOISE_TOP_W'(power_s3 >> (lead - LEAD_W'(NOISE_TOP_W - 1)));
    end else begin
      power_top_s4 <= NOISE_TOP_W'(power_s3 << (LEAD_W'(NOISE_TOP_W - 1) - lead));
    end
  end

  // ==========================================================================
  // Reciprocals
  // ==========================================================================

  logic               den_recip_valid;
  logic [RECIP_W-1:0] den_mant;
  logic [SHIFT_W-1:0] den_shift;
  logic               variance_recip_valid;
  logic [RECIP_W-1:0] variance_recip_mant;
  logic [SHIFT_W-1:0] variance_recip_shift;
  logic               power_recip_valid;
  logic [RECIP_W-1:0] power_recip_mant;
  logic [SHIFT_W-1:0] power_recip_shift;

  amr_recip #(
      .IN_W (POWER_W),
      .OUT_W(RECIP_W)
  ) u_den_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (den_valid_s4),
      .in_x     (den_s4),
      .out_valid(den_recip_valid),
      .out_mant (den_mant),
      .out_shift(den_shift)
  );

  amr_recip #(
      .IN_W (POWER_W),
      .OUT_W(RECIP_W)
  ) u_variance_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (den_valid_s4),
      .in_x     (variance_s4),
      .out_valid(variance_recip_valid),
      .out_mant (variance_recip_mant),
      .out_shift(variance_recip_shift)
  );

  amr_recip #(
      .IN_W (POWER_W),
      .OUT_W(RECIP_W)
  ) u_power_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (den_valid_s4),
      .in_x     (power_s4),
      .out_valid(power_recip_valid),
      .out_mant (power_recip_mant),
      .out_shift(power_recip_shift)
  );

  // Operands wait for the reciprocals. The stage 2 values are two stages
  // ahead of the denominator.
  localparam int unsigned OP_DELAY = RECIP_LATENCY + 2;

  cplx_t       [     OP_DELAY-1:0]                  y_dly_q;
  cplx_t       [     OP_DELAY-1:0]                  h_dly_q;
  logic signed [     OP_DELAY-1:0][      EXP_W-1:0] exp_dly_q;
  logic        [     OP_DELAY-1:0]                  pilot_dly_q;
  logic        [RECIP_LATENCY-1:0][    POWER_W-1:0] den_dly_q;
  logic        [RECIP_LATENCY-1:0]                  power_zero_dly_q;
  logic        [RECIP_LATENCY-1:0]                  variance_zero_dly_q;
  logic        [RECIP_LATENCY-1:0][NOISE_TOP_W-1:0] noise_top_dly_q;
  logic        [RECIP_LATENCY-1:0][     LEAD_W-1:0] noise_lead_dly_q;
  logic        [RECIP_LATENCY-1:0][NOISE_TOP_W-1:0] power_top_dly_q;
  logic        [RECIP_LATENCY-1:0][     LEAD_W-1:0] power_lead_dly_q;

  always_ff @(posedge clk) begin
    y_dly_q             <= {y_dly_q[OP_DELAY-2:0], y_s2};
    h_dly_q             <= {h_dly_q[OP_DELAY-2:0], h_s2};
    exp_dly_q           <= {exp_dly_q[OP_DELAY-2:0], exp_s2};
    pilot_dly_q         <= {pilot_dly_q[OP_DELAY-2:0], pilot_s2};
    den_dly_q           <= {den_dly_q[RECIP_LATENCY-2:0], den_s4};
    power_zero_dly_q    <= {power_zero_dly_q[RECIP_LATENCY-2:0], power_s4 == '0};
    variance_zero_dly_q <= {variance_zero_dly_q[RECIP_LATENCY-2:0], variance_s4 == '0};
    noise_top_dly_q     <= {noise_top_dly_q[RECIP_LATENCY-2:0], noise_top_s4};
    noise_lead_dly_q    <= {noise_lead_dly_q[RECIP_LATENCY-2:0], noise_lead_s4};
    power_top_dly_q     <= {power_top_dly_q[RECIP_LATENCY-2:0], power_top_s4};
    power_lead_dly_q    <= {power_lead_dly_q[RECIP_LATENCY-2:0], power_lead_s4};
  end

  cplx_t                     y_r;
  cplx_t                     h_r;
  logic signed [  EXP_W-1:0] exp_r;
  logic        [POWER_W-1:0] den_r;

  assign y_r   = y_dly_q[OP_DELAY-1];
  assign h_r   = h_dly_q[OP_DELAY-1];
  assign exp_r = exp_dly_q[OP_DELAY-1];
  assign den_r = den_dly_q[RECIP_LATENCY-1];

  // ==========================================================================
  // Stage 5: conj(H) times the reciprocal mantissa
  // ==========================================================================

  // A pilot's weight (|H|^2 + sigma^2)^2 / (v |H|^2) is formed as the
  // product of the two ratios (|H|^2 + sigma^2) / |H|^2 and
  // (|H|^2 + sigma^2) / v. A data tone's weight is |H|^2 / v alone, and the
  // first ratio is its inverse gain.
  logic signed [       TONE_W+RECIP_W:0] g_re_s5;
  logic signed [       TONE_W+RECIP_W:0] g_im_s5;
  logic        [            SHIFT_W-1:0] g_drop_s5;
  logic        [            SHIFT_W-1:0] den_shift_s5;
  cplx_t                                 y_s5;
  logic signed [              EXP_W-1:0] exp_s5;
  logic        [             MANT_W-1:0] den_val_mant_s5;
  logic signed [            W_EXP_W-1:0] den_val_exp_s5;
  logic        [             MANT_W-1:0] num_mant_s5;
  logic signed [            W_EXP_W-1:0] num_exp_s5;
  logic                                  pilot_s5;
  logic        [            RECIP_W-1:0] power_recip_mant_s5;
  logic        [            SHIFT_W-1:0] power_recip_shift_s5;
  logic        [            RECIP_W-1:0] variance_recip_mant_s5;
  logic        [            SHIFT_W-1:0] variance_recip_shift_s5;
  logic                                  power_zero_s5;
  logic                                  variance_zero_s5;
  logic        [NOISE_TOP_W+RECIP_W-1:0] error_product_s5;
  logic signed [            SHIFT_W+1:0] error_shift_s5;
  logic        [NOISE_TOP_W+RECIP_W-1:0] bias_product_s5;
  logic signed [            SHIFT_W+1:0] bias_exp_s5;

  // The reciprocal of v is lowered by two LSBs, more than its rounding
  // error, so that no weight is above the exact one.
  localparam logic [RECIP_W-1:0] RECIP_MARGIN = RECIP_W'(2);

  always_ff @(posedge clk) begin
    logic [SHIFT_W-1:0] msb;
    logic [ MANT_W-1:0] den_val_mant;
    g_re_s5      <= $signed(h_r.re) * $signed({1'b0, den_mant});
    g_im_s5      <= -($signed(h_r.im) * $signed({1'b0, den_mant}));
    g_drop_s5    <= (den_shift + 6'd2) >> 1;
    den_shift_s5 <= den_shift;
    y_s5         <= y_r;
    exp_s5       <= exp_r;

    // Mantissa of |H|^2 + sigma^2 with its leading one at bit 15
    msb = '0;
    for (int unsigned i = 0; i < POWER_W; i++) begin
      if (den_r[i]) msb = SHIFT_W'(i);
    end
    if (msb >= SHIFT_W'(MANT_W - 1)) begin
      den_val_mant = MANT_W'(den_r >> (msb - SHIFT_W'(MANT_W - 1)));
    end else begin
      den_val_mant = MANT_W'(den_r << (SHIFT_W'(MANT_W - 1) - msb));
    end
    den_val_mant_s5 <= den_val_mant;
    den_val_exp_s5 <= W_EXP_W'(msb) - W_EXP_W'(MANT_W - 1);
    pilot_s5 <= pilot_dly_q[OP_DELAY-1];

    // Numerator of the second ratio
    if (pilot_dly_q[OP_DELAY-1]) begin
      num_mant_s5 <= den_val_mant;
      num_exp_s5  <= W_EXP_W'(msb) - W_EXP_W'(MANT_W - 1);
    end else begin
      num_mant_s5 <= power_top_dly_q[RECIP_LATENCY-1];
      num_exp_s5  <= W_EXP_W'(power_lead_dly_q[RECIP_LATENCY-1]) - W_EXP_W'(MANT_W - 1);
    end
    power_recip_mant_s5 <= power_recip_mant;
    power_recip_shift_s5 <= power_recip_shift;
    variance_recip_mant_s5 <= variance_recip_mant - RECIP_MARGIN;
    variance_recip_shift_s5 <= variance_recip_shift;
    power_zero_s5 <= power_zero_dly_q[RECIP_LATENCY-1];
    variance_zero_s5 <= variance_zero_dly_q[RECIP_LATENCY-1];

    // 64 sigma^2 / v = product x 2^(lead - 26 - shift)
    error_product_s5 <= noise_top_dly_q[RECIP_LATENCY-1] * variance_recip_mant;
    error_shift_s5 <= (SHIFT_W + 2)'(20) + $signed(
        {2'b0, variance_recip_shift}
    ) - $signed(
        (SHIFT_W + 2)'(noise_lead_dly_q[RECIP_LATENCY-1])
    );

    // 1 - g = sigma^2 / (|H|^2 + sigma^2) = product x 2^(exponent - 32)
    bias_product_s5 <= noise_top_dly_q[RECIP_LATENCY-1] * den_mant;
    bias_exp_s5 <= $signed(
        (SHIFT_W + 2)'(noise_lead_dly_q[RECIP_LATENCY-1])
    ) - $signed(
        {2'b0, den_shift}
    );
  end

  // ==========================================================================
  // Stage 6: gain to 18 bits, weight ratios, estimate's share
  // ==========================================================================

  // The share e / v = 1 - sigma^2 / v in 1/64 steps, rounded up. The 2^-12
  // added before the floor keeps an exact half (v = 2 sigma^2) at 32/64,
  // which the rounded-down mantissas would otherwise move to 33/64.
  localparam int unsigned SHARE_FRAC = 6;
  localparam int unsigned SHARE_MAX = 64;

  function automatic logic [ERROR_SHARE_W-1:0] error_share_code(
      input logic [NOISE_TOP_W+RECIP_W-1:0] product, input logic signed [SHIFT_W+1:0] shift);
    logic [NOISE_TOP_W+RECIP_W-1:0] scaled;
    logic [NOISE_TOP_W+RECIP_W-1:0] whole;
    if (shift < 0) return '0;
    scaled = product >> shift;
    whole  = (scaled + (NOISE_TOP_W + RECIP_W)'(1)) >> SHARE_FRAC;
    if (whole >= (NOISE_TOP_W + RECIP_W)'(SHARE_MAX)) return '0;
    return ERROR_SHARE_W'(SHARE_MAX) - ERROR_SHARE_W'(whole);
  endfunction

  logic signed [          G_W-1:0] g_re_s6;
  logic signed [          G_W-1:0] g_im_s6;
  logic signed [          G_W-1:0] g_neg_s6;
  logic signed [      SCALE_W-1:0] out_shift_s6;
  cplx_t                           y_s6;
  logic        [      RATIO_W-1:0] power_ratio_s6;
  logic signed [      W_EXP_W-1:0] power_ratio_exp_s6;
  logic        [      RATIO_W-1:0] variance_ratio_s6;
  logic signed [      W_EXP_W-1:0] variance_ratio_exp_s6;
  logic                            power_zero_s6;
  logic                            variance_zero_s6;
  logic        [ERROR_SHARE_W-1:0] error_share_s6;
  logic                            pilot_s6;
  logic        [       MANT_W-1:0] bias_mant_s6;
  logic signed [      SHIFT_W+1:0] bias_exp_s6;

  localparam logic [MANT_W-1:0] BIAS_MARGIN = MANT_W'(2);

  always_ff @(posedge clk) begin
    logic [MANT_W-1:0] bias_top;
    g_re_s6 <= G_W'(g_re_s5 >>> g_drop_s5);
    g_im_s6 <= G_W'(g_im_s5 >>> g_drop_s5);
    g_neg_s6 <= G_W'(-(g_im_s5 >>> g_drop_s5));
    out_shift_s6 <= 8'sd4 + $signed({2'b0, den_shift_s5}) - $signed({2'b0, g_drop_s5}) - 8'(exp_s5);
    y_s6 <= y_s5;
    // ratio = product x 2^(exponent - 17)
    power_ratio_s6 <= den_val_mant_s5 * power_recip_mant_s5;
    power_ratio_exp_s6 <= den_val_exp_s5 - W_EXP_W'(power_recip_shift_s5);
    variance_ratio_s6 <= num_mant_s5 * variance_recip_mant_s5;
    variance_ratio_exp_s6 <= num_exp_s5 - W_EXP_W'(variance_recip_shift_s5);
    power_zero_s6 <= power_zero_s5;
    variance_zero_s6 <= variance_zero_s5;
    error_share_s6 <= error_share_code(error_product_s5, error_shift_s5);
    pilot_s6 <= pilot_s5;

    // 1 - g = mantissa x 2^exponent. The reciprocal may lie up to two LSBs
    // above the exact one, which raises the upper 16 bits of the product by
    // less than two, so two are taken off and the bias is never above the
    // exact one.
    if (bias_product_s5[RATIO_W-2]) begin
      bias_top = bias_product_s5[RATIO_W-2-:MANT_W];
      bias_exp_s6 <= bias_exp_s5 - $signed((SHIFT_W + 2)'(MANT_W - 1));
    end else begin
      bias_top = bias_product_s5[RATIO_W-3-:MANT_W];
      bias_exp_s6 <= bias_exp_s5 - $signed((SHIFT_W + 2)'(MANT_W));
    end
    bias_mant_s6 <= (bias_top > BIAS_MARGIN) ? bias_top - BIAS_MARGIN : '0;
  end

  // ==========================================================================
  // Stage 7: complex products, ratios to 16 bits
  // ==========================================================================

  // Both ratios lie in [2^31, 2^33), so one bit decides the alignment. The
  // dropped bits only lower the weight. Each 16-bit ratio m stands for
  // m x 2^(e - 1). A data tone's weight takes a ratio of one in place of
  // the first.
  localparam logic [MANT_W-1:0] RATIO_ONE = MANT_W'(1 << (MANT_W - 1));
  localparam logic signed [W_EXP_W-1:0] RATIO_ONE_EXP = -$signed(W_EXP_W'(MANT_W - 2));

  logic signed [       PROD_W-1:0] p_rr_s7;
  logic signed [       PROD_W-1:0] p_ii_s7;
  logic signed [       PROD_W-1:0] p_ri_s7;
  logic signed [       PROD_W-1:0] p_ir_s7;
  logic signed [      SCALE_W-1:0] out_shift_s7;
  logic        [  GAIN_MANT_W-1:0] gain_mant_s7;
  logic signed [      W_EXP_W-1:0] power_exp_s7;
  logic        [       MANT_W-1:0] variance_ratio_s7;
  logic signed [      W_EXP_W-1:0] variance_exp_s7;
  logic                            power_zero_s7;
  logic                            variance_zero_s7;
  logic        [ERROR_SHARE_W-1:0] error_share_s7;
  logic        [       MANT_W-1:0] weight_factor_s7;
  logic signed [      W_EXP_W-1:0] weight_factor_exp_s7;
  logic        [     2*MANT_W-1:0] bias_square_s7;
  logic signed [      SHIFT_W+2:0] bias_exp_s7;

  always_ff @(posedge clk) begin
    logic        [ MANT_W-1:0] power_ratio;
    logic signed [W_EXP_W-1:0] power_exp;
    p_rr_s7      <= $signed(y_s6.re) * g_re_s6;
    p_ii_s7      <= $signed(y_s6.im) * g_neg_s6;
    p_ri_s7      <= $signed(y_s6.re) * g_im_s6;
    p_ir_s7      <= $signed(y_s6.im) * g_re_s6;
    out_shift_s7 <= out_shift_s6;

    if (power_ratio_s6[RATIO_W-2]) begin
      power_ratio = power_ratio_s6[RATIO_W-2-:MANT_W];
      power_exp   = power_ratio_exp_s6 + W_EXP_W'(1);
    end else begin
      power_ratio = power_ratio_s6[RATIO_W-3-:MANT_W];
      power_exp   = power_ratio_exp_s6;
    end
    gain_mant_s7         <= power_ratio[MANT_W-2-:GAIN_MANT_W];
    power_exp_s7         <= power_exp;
    weight_factor_s7     <= pilot_s6 ? power_ratio : RATIO_ONE;
    weight_factor_exp_s7 <= pilot_s6 ? power_exp : RATIO_ONE_EXP;
    if (variance_ratio_s6[RATIO_W-2]) begin
      variance_ratio_s7 <= variance_ratio_s6[RATIO_W-2-:MANT_W];
      variance_exp_s7   <= variance_ratio_exp_s6 + W_EXP_W'(1);
    end else begin
      variance_ratio_s7 <= variance_ratio_s6[RATIO_W-3-:MANT_W];
      variance_exp_s7   <= variance_ratio_exp_s6;
    end
    power_zero_s7    <= power_zero_s6;
    variance_zero_s7 <= variance_zero_s6;
    error_share_s7   <= error_share_s6;
    bias_square_s7   <= bias_mant_s6 * bias_mant_s6;
    bias_exp_s7      <= (SHIFT_W + 3)'(bias_exp_s6) <<< 1;
  end

  // ==========================================================================
  // Stages 8 to 10: sums in two halves, then scaling
  // ==========================================================================

  // The 35-bit sums are split at bit 18 with the carry registered, which
  // keeps each stage to one short add at the slow corner.
  localparam int unsigned LOW_W = 18;
  localparam int unsigned HIGH_W = PROD_W - LOW_W;

  logic        [          LOW_W:0] low_re_s8;
  logic        [          LOW_W:0] low_im_s8;
  logic signed [       HIGH_W-1:0] high_rr_s8;
  logic signed [       HIGH_W-1:0] high_ii_s8;
  logic signed [       HIGH_W-1:0] high_ri_s8;
  logic signed [       HIGH_W-1:0] high_ir_s8;
  logic signed [      SCALE_W-1:0] out_shift_s8;
  logic        [     2*MANT_W-1:0] weight_prod_s8;
  logic signed [      W_EXP_W-1:0] weight_exp_s8;
  logic                            power_zero_s8;
  logic                            variance_zero_s8;
  logic        [ERROR_SHARE_W-1:0] error_share_s8;
  eq_gain_t                        gain_s8;
  logic        [       BIAS_W-1:0] bias_s8;

  // 1 / g = (m / 2^15) x 2^(e + 14). Rounding can take it just below one,
  // which is sent as one, and a gain beyond the code's range takes the
  // all-ones code.
  localparam logic signed [W_EXP_W-1:0] GAIN_OFFSET = W_EXP_W'(MANT_W - 2);
  localparam logic signed [W_EXP_W-1:0] GAIN_EXP_MAX = W_EXP_W'((1 << GAIN_EXP_W) - 1);

  always_ff @(posedge clk) begin
    low_re_s8        <= {1'b0, p_rr_s7[LOW_W-1:0]} + {1'b0, p_ii_s7[LOW_W-1:0]};
    low_im_s8        <= {1'b0, p_ri_s7[LOW_W-1:0]} + {1'b0, p_ir_s7[LOW_W-1:0]};
    high_rr_s8       <= p_rr_s7[PROD_W-1:LOW_W];
    high_ii_s8       <= p_ii_s7[PROD_W-1:LOW_W];
    high_ri_s8       <= p_ri_s7[PROD_W-1:LOW_W];
    high_ir_s8       <= p_ir_s7[PROD_W-1:LOW_W];
    out_shift_s8     <= out_shift_s7;
    weight_prod_s8   <= weight_factor_s7 * variance_ratio_s7;
    weight_exp_s8    <= weight_factor_exp_s7 + variance_exp_s7;
    power_zero_s8    <= power_zero_s7;
    variance_zero_s8 <= variance_zero_s7;
    error_share_s8   <= error_share_s7;
  end

  // Inverse gain code
  always_ff @(posedge clk) begin
    logic signed [W_EXP_W-1:0] exponent;
    exponent = power_exp_s7 + GAIN_OFFSET;
    if (power_zero_s7 || exponent > GAIN_EXP_MAX) begin
      gain_s8 <= '1;
    end else if (exponent < 0) begin
      gain_s8 <= '0;
    end else begin
      gain_s8.exponent <= GAIN_EXP_W'(exponent);
      gain_s8.mantissa <= gain_mant_s7;
    end
  end

  // (1 - g)^2 in 2^-26 units, rounded down. Because sigma^2 never exceeds
  // |H|^2 + sigma^2 and every cut rounds down, 1 - g stays below one, so
  // the shift is at least 4 and the result fits its 27 bits.
  localparam logic signed [SHIFT_W+2:0] BIAS_SHIFT_MAX = (SHIFT_W + 3)'(2 * MANT_W);

  always_ff @(posedge clk) begin
    logic signed [SHIFT_W+2:0] shift;
    shift = -(bias_exp_s7 + $signed((SHIFT_W + 3)'(BIAS_FRAC)));
    if (shift >= BIAS_SHIFT_MAX) begin
      bias_s8 <= '0;
    end else begin
      bias_s8 <= BIAS_W'(bias_square_s7 >> shift);
    end
  end

  // The weight is (1 + mantissa / 256) x 2^(exponent - 14). A zero variance
  // gives the all-ones code and a zero channel the least weight, which the
  // reciprocals of zero would not. The all-ones code is kept for the zero
  // variance, so a finite weight stops one step below it.
  logic signed [         PROD_W:0] sum_re_s9;
  logic signed [         PROD_W:0] sum_im_s9;
  logic signed [      SCALE_W-1:0] out_shift_s9;
  eq_weight_t                      weight_s9;
  logic        [ERROR_SHARE_W-1:0] error_share_s9;
  eq_gain_t                        gain_s9;
  logic        [       BIAS_W-1:0] bias_s9;

  always_ff @(posedge clk) begin
    logic signed [HIGH_W:0] high_re;
    logic signed [HIGH_W:0] high_im;
    logic signed [W_EXP_W-1:0] exponent;
    logic [WEIGHT_MANT_W-1:0] mantissa;
    high_re = (HIGH_W + 1)'(high_rr_s8) + (HIGH_W + 1)'(high_ii_s8) +
        (HIGH_W + 1)'($signed({1'b0, low_re_s8[LOW_W]}));
    high_im = (HIGH_W + 1)'(high_ri_s8) + (HIGH_W + 1)'(high_ir_s8) +
        (HIGH_W + 1)'($signed({1'b0, low_im_s8[LOW_W]}));
    sum_re_s9      <= {high_re, low_re_s8[LOW_W-1:0]};
    sum_im_s9      <= {high_im, low_im_s8[LOW_W-1:0]};
    out_shift_s9   <= out_shift_s8;
    error_share_s9 <= error_share_s8;
    gain_s9        <= gain_s8;
    bias_s9        <= bias_s8;

    if (weight_prod_s8[2*MANT_W-1]) begin
      mantissa = weight_prod_s8[2*MANT_W-2-:WEIGHT_MANT_W];
      exponent = weight_exp_s8 + WEIGHT_OFFSET + W_EXP_W'(1);
    end else begin
      mantissa = weight_prod_s8[2*MANT_W-3-:WEIGHT_MANT_W];
      exponent = weight_exp_s8 + WEIGHT_OFFSET;
    end
    if (variance_zero_s8) begin
      weight_s9 <= '1;
    end else if (power_zero_s8 || exponent < 0) begin
      weight_s9 <= '0;
    end else if (exponent > WEIGHT_EXP_MAX || {exponent[WEIGHT_EXP_W-1:0], mantissa} == '1) begin
      weight_s9 <= WEIGHT_TOP;
    end else begin
      weight_s9.exponent <= WEIGHT_EXP_W'(exponent);
      weight_s9.mantissa <= mantissa;
    end
  end

  function automatic logic signed [TONE_W-1:0] scale(input logic signed [PROD_W:0] value,
                                                     input logic signed [SCALE_W-1:0] shift);
    logic signed [PROD_W+8:0] wide;
    if (shift <= 0) begin
      wide = (PROD_W + 9)'(value) <<< 6'(-shift);
    end else begin
      wide = ((PROD_W + 9)'(value) + ((PROD_W + 9)'(1) <<< 6'(shift - 1))) >>> 6'(shift);
    end
    if (wide > Y_MAX) return TONE_W'(Y_MAX);
    if (wide < -Y_MAX) return TONE_W'(-Y_MAX);
    return TONE_W'(wide);
  endfunction

  always_ff @(posedge clk) begin
    out_y.re <= scale(sum_re_s9, out_shift_s9);
    out_y.im <= scale(sum_im_s9, out_shift_s9);
    out_weight <= weight_s9;
    out_error_share <= error_share_s9;
    out_gain <= gain_s9;
    out_bias <= bias_s9;
  end

  logic unused_valid;
  assign unused_valid = ^{den_recip_valid, variance_recip_valid, power_recip_valid};

endmodule
