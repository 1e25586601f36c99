// ============================================================================
// amr_eq_tone.sv : one-tap MMSE equalization and SNR weight of a tone
// ============================================================================

module amr_eq_tone
  import amr_pkg::*;
#(
    localparam int unsigned POWER_W = 32
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  cplx_t                     in_y,
    input  cplx_t                     in_h,
    input  logic        [POWER_W-1:0] in_noise,
    input  logic signed [  EXP_W-1:0] in_exp_diff,
    output cplx_t                     out_y,
    output logic        [  SNR_W-1:0] out_snr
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
  localparam int unsigned MANT_EXP_W = 5;
  localparam int unsigned RATIO_W = MANT_W + RECIP_W;
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned G_W = 18;
  localparam int unsigned PROD_W = TONE_W + G_W + 1;

  // The weight is summed in fixed point with 8 fractional bits, saturated
  // to 32 bits, and sent as (16 + f) x 2^(e - 2).
  localparam int unsigned FIX_FRAC = 8;
  localparam int unsigned FIX_W = 32;
  localparam int unsigned WEIGHT_W = FIX_W + 2;
  localparam logic [WEIGHT_W-1:0] WEIGHT_TWO = WEIGHT_W'(2 << FIX_FRAC);
  localparam logic signed [PROD_W+8:0] Y_MAX = (PROD_W + 9)'((1 << (TONE_W - 1)) - 1);

  // ==========================================================================
  // Stage 1 and 2: power of the estimate
  // ==========================================================================

  cplx_t                     y_s1;
  cplx_t                     h_s1;
  logic        [POWER_W-1:0] noise_s1;
  logic signed [  EXP_W-1:0] exp_s1;
  logic        [POWER_W-1:0] hre_sq_s2;
  logic        [POWER_W-1:0] him_sq_s2;
  logic        [POWER_W-1:0] noise_s2;
  cplx_t                     y_s2;
  cplx_t                     h_s2;
  logic signed [  EXP_W-1:0] exp_s2;

  always_ff @(posedge clk) begin
    y_s1      <= in_y;
    h_s1      <= in_h;
    noise_s1  <= in_noise;
    exp_s1    <= in_exp_diff;
    hre_sq_s2 <= POWER_W'($signed(h_s1.re) * $signed(h_s1.re));
    him_sq_s2 <= POWER_W'($signed(h_s1.im) * $signed(h_s1.im));
    noise_s2  <= noise_s1;
    y_s2      <= y_s1;
    h_s2      <= h_s1;
    exp_s2    <= exp_s1;
  end

  // ==========================================================================
  // Stage 3 and 4: denominator
  // ==========================================================================

  logic [POWER_W-1:0] power_s3;
  logic [POWER_W-1:0] noise_s3;
  logic [  POWER_W:0] den_sum_s4;
  logic [POWER_W-1:0] den_s4;
  logic [POWER_W-1:0] power_s4;
  logic [POWER_W-1:0] noise_s4;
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
    power_s3   <= hre_sq_s2 + him_sq_s2;
    noise_s3   <= noise_s2;
    den_sum_s4 <= {1'b0, power_s3} + {1'b0, noise_s3};
    power_s4   <= power_s3;
    noise_s4   <= noise_s3;
  end

  // The sum saturates after its register, ahead of the leading-one search
  // of the reciprocal, because the select on the carry did not fit behind
  // the add in the whole-design synthesis.
  assign den_s4 = den_sum_s4[POWER_W] ? '1 : den_sum_s4[POWER_W-1:0];

  // ==========================================================================
  // Reciprocals
  // ==========================================================================

  logic               den_recip_valid;
  logic [RECIP_W-1:0] den_mant;
  logic [SHIFT_W-1:0] den_shift;
  logic               noise_recip_valid;
  logic [RECIP_W-1:0] noise_mant;
  logic [SHIFT_W-1:0] noise_shift;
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
  ) u_noise_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (den_valid_s4),
      .in_x     (noise_s4),
      .out_valid(noise_recip_valid),
      .out_mant (noise_mant),
      .out_shift(noise_shift)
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

  cplx_t       [     OP_DELAY-1:0]              y_dly_q;
  cplx_t       [     OP_DELAY-1:0]              h_dly_q;
  logic signed [     OP_DELAY-1:0][  EXP_W-1:0] exp_dly_q;
  logic        [RECIP_LATENCY-1:0][POWER_W-1:0] power_dly_q;
  logic        [RECIP_LATENCY-1:0][POWER_W-1:0] noise_dly_q;

  always_ff @(posedge clk) begin
    y_dly_q     <= {y_dly_q[OP_DELAY-2:0], y_s2};
    h_dly_q     <= {h_dly_q[OP_DELAY-2:0], h_s2};
    exp_dly_q   <= {exp_dly_q[OP_DELAY-2:0], exp_s2};
    power_dly_q <= {power_dly_q[RECIP_LATENCY-2:0], power_s4};
    noise_dly_q <= {noise_dly_q[RECIP_LATENCY-2:0], noise_s4};
  end

  cplx_t                     y_r;
  cplx_t                     h_r;
  logic signed [  EXP_W-1:0] exp_r;
  logic        [POWER_W-1:0] power_r;
  logic        [POWER_W-1:0] noise_r;

  assign y_r     = y_dly_q[OP_DELAY-1];
  assign h_r     = h_dly_q[OP_DELAY-1];
  assign exp_r   = exp_dly_q[OP_DELAY-1];
  assign power_r = power_dly_q[RECIP_LATENCY-1];
  assign noise_r = noise_dly_q[RECIP_LATENCY-1];

  // ==========================================================================
  // Stage 5: conj(H) times the reciprocal mantissa
  // ==========================================================================

  logic signed [TONE_W+RECIP_W:0] g_re_s5;
  logic signed [TONE_W+RECIP_W:0] g_im_s5;
  logic        [     SHIFT_W-1:0] g_drop_s5;
  logic        [     SHIFT_W-1:0] den_shift_s5;
  cplx_t                          y_s5;
  logic signed [       EXP_W-1:0] exp_s5;
  logic        [      MANT_W-1:0] power_mant_s5;
  logic        [  MANT_EXP_W-1:0] power_exp_s5;
  logic        [     RECIP_W-1:0] noise_mant_s5;
  logic        [     SHIFT_W-1:0] noise_shift_s5;
  logic        [      MANT_W-1:0] noise_val_mant_s5;
  logic        [  MANT_EXP_W-1:0] noise_val_exp_s5;
  logic                           noise_zero_s5;
  logic        [     RECIP_W-1:0] power_recip_mant_s5;
  logic        [     SHIFT_W-1:0] power_recip_shift_s5;

  always_ff @(posedge clk) begin
    logic [MANT_EXP_W-1:0] msb;
    logic [MANT_EXP_W-1:0] noise_msb;
    g_re_s5      <= $signed(h_r.re) * $signed({1'b0, den_mant});
    g_im_s5      <= -($signed(h_r.im) * $signed({1'b0, den_mant}));
    g_drop_s5    <= (den_shift + 6'd2) >> 1;
    den_shift_s5 <= den_shift;
    y_s5         <= y_r;
    exp_s5       <= exp_r;

    msb = '0;
    for (int unsigned i = 0; i < POWER_W; i++) begin
      if (power_r[i]) msb = MANT_EXP_W'(i);
    end
    power_exp_s5 <= (msb > MANT_EXP_W'(MANT_W - 1)) ? msb - MANT_EXP_W'(MANT_W - 1) : '0;
    power_mant_s5  <= MANT_W'(power_r >> ((msb > MANT_EXP_W'(MANT_W - 1)) ?
        msb - MANT_EXP_W'(MANT_W - 1) : MANT_EXP_W'(0)));
    noise_mant_s5 <= noise_mant;
    noise_shift_s5 <= noise_shift;

    noise_msb = '0;
    for (int unsigned i = 0; i < POWER_W; i++) begin
      if (noise_r[i]) noise_msb = MANT_EXP_W'(i);
    end
    noise_val_exp_s5 <= (noise_msb > MANT_EXP_W'(MANT_W - 1)) ?
        noise_msb - MANT_EXP_W'(MANT_W - 1) : '0;
    noise_val_mant_s5 <= MANT_W'(noise_r >> ((noise_msb > MANT_EXP_W'(MANT_W - 1)) ?
        noise_msb - MANT_EXP_W'(MANT_W - 1) : MANT_EXP_W'(0)));
    noise_zero_s5 <= noise_r == '0;
    power_recip_mant_s5 <= power_recip_mant;
    power_recip_shift_s5 <= power_recip_shift;
  end

  // ==========================================================================
  // Stage 6: gain to 18 bits, SNR product
  // ==========================================================================

  logic signed [    G_W-1:0] g_re_s6;
  logic signed [    G_W-1:0] g_im_s6;
  logic signed [    G_W-1:0] g_neg_s6;
  logic signed [SCALE_W-1:0] out_shift_s6;
  cplx_t                     y_s6;
  logic        [RATIO_W-1:0] snr_prod_s6;
  logic signed [SCALE_W-1:0] snr_exp_s6;
  logic        [RATIO_W-1:0] inv_prod_s6;
  logic signed [SCALE_W-1:0] inv_exp_s6;
  logic                      noise_zero_s6;

  always_ff @(posedge clk) begin
    g_re_s6 <= G_W'(g_re_s5 >>> g_drop_s5);
    g_im_s6 <= G_W'(g_im_s5 >>> g_drop_s5);
    g_neg_s6 <= G_W'(-(g_im_s5 >>> g_drop_s5));
    out_shift_s6 <= 8'sd4 + $signed({2'b0, den_shift_s5}) - $signed({2'b0, g_drop_s5}) - 8'(exp_s5);
    y_s6 <= y_s5;
    snr_prod_s6 <= power_mant_s5 * noise_mant_s5;
    // value = prod x 2^(power_exp - 17 - noise_shift)
    snr_exp_s6 <= $signed({3'b0, power_exp_s5}) - 8'sd17 - $signed({2'b0, noise_shift_s5});
    inv_prod_s6 <= noise_val_mant_s5 * power_recip_mant_s5;
    inv_exp_s6 <= 8'(noise_val_exp_s5) - 8'sd17 - 8'(power_recip_shift_s5);
    noise_zero_s6 <= noise_zero_s5;
  end

  // ==========================================================================
  // Stage 7: complex products, weight terms in fixed point
  // ==========================================================================

  // The weight is 1 / sigma_eq^2 = x + 2 + 1 / x with x = |H|^2 / sigma^2.
  function automatic logic [FIX_W-1:0] to_fixed(input logic [RATIO_W-1:0] product,
                                                input logic signed [SCALE_W-1:0] exponent);
    logic signed [       8:0] shift;
    logic        [FIX_W+33:0] wide;
    shift = 9'(exponent) + 9'sd8;
    wide  = (FIX_W + 34)'(product);
    if (shift >= 9'sd0) begin
      if (shift > 9'(FIX_W)) return (product == '0) ? '0 : '1;
      wide = wide << shift;
    end else begin
      if (shift < -9'sd34) return '0;
      wide = wide >> (-shift);
    end
    return (wide[FIX_W+33:FIX_W] != '0) ? '1 : FIX_W'(wide);
  endfunction

  logic signed [ PROD_W-1:0] p_rr_s7;
  logic signed [ PROD_W-1:0] p_ii_s7;
  logic signed [ PROD_W-1:0] p_ri_s7;
  logic signed [ PROD_W-1:0] p_ir_s7;
  logic signed [SCALE_W-1:0] out_shift_s7;
  logic        [  FIX_W-1:0] snr_fix_s7;
  logic        [  FIX_W-1:0] inv_fix_s7;

  always_ff @(posedge clk) begin
    p_rr_s7      <= $signed(y_s6.re) * g_re_s6;
    p_ii_s7      <= $signed(y_s6.im) * g_neg_s6;
    p_ri_s7      <= $signed(y_s6.re) * g_im_s6;
    p_ir_s7      <= $signed(y_s6.im) * g_re_s6;
    out_shift_s7 <= out_shift_s6;

    // A zero noise variance gives the largest weight and a zero channel the
    // least, which the reciprocals of zero would not.
    snr_fix_s7   <= noise_zero_s6 ? '1 : to_fixed(snr_prod_s6, snr_exp_s6);
    inv_fix_s7   <= (noise_zero_s6 || snr_prod_s6 == '0) ? '0 : to_fixed(inv_prod_s6, inv_exp_s6);
  end

  // ==========================================================================
  // Stages 8 to 10: sums in two halves, then scaling
  // ==========================================================================

  // The 35-bit sums are split at bit 18 with the carry registered, which
  // keeps each stage to one short add at the slow corner.
  localparam int unsigned LOW_W = 18;
  localparam int unsigned HIGH_W = PROD_W - LOW_W;

  logic        [    LOW_W:0] low_re_s8;
  logic        [    LOW_W:0] low_im_s8;
  logic signed [ HIGH_W-1:0] high_rr_s8;
  logic signed [ HIGH_W-1:0] high_ii_s8;
  logic signed [ HIGH_W-1:0] high_ri_s8;
  logic signed [ HIGH_W-1:0] high_ir_s8;
  logic signed [SCALE_W-1:0] out_shift_s8;
  logic        [    FIX_W:0] weight_sum_s8;

  always_ff @(posedge clk) begin
    low_re_s8    <= {1'b0, p_rr_s7[LOW_W-1:0]} + {1'b0, p_ii_s7[LOW_W-1:0]};
    low_im_s8    <= {1'b0, p_ri_s7[LOW_W-1:0]} + {1'b0, p_ir_s7[LOW_W-1:0]};
    high_rr_s8   <= p_rr_s7[PROD_W-1:LOW_W];
    high_ii_s8   <= p_ii_s7[PROD_W-1:LOW_W];
    high_ri_s8   <= p_ri_s7[PROD_W-1:LOW_W];
    high_ir_s8   <= p_ir_s7[PROD_W-1:LOW_W];
    out_shift_s8 <= out_shift_s7;
    weight_sum_s8 <= {1'b0, snr_fix_s7} + {1'b0, inv_fix_s7};
  end

  logic signed [    PROD_W:0] sum_re_s9;
  logic signed [    PROD_W:0] sum_im_s9;
  logic signed [ SCALE_W-1:0] out_shift_s9;
  logic        [WEIGHT_W-1:0] weight_s9;

  always_ff @(posedge clk) begin
    logic signed [HIGH_W:0] high_re;
    logic signed [HIGH_W:0] high_im;
    high_re = (HIGH_W + 1)'(high_rr_s8) + (HIGH_W + 1)'(high_ii_s8) +
        (HIGH_W + 1)'($signed({1'b0, low_re_s8[LOW_W]}));
    high_im = (HIGH_W + 1)'(high_ri_s8) + (HIGH_W + 1)'(high_ir_s8) +
        (HIGH_W + 1)'($signed({1'b0, low_im_s8[LOW_W]}));
    sum_re_s9    <= {high_re, low_re_s8[LOW_W-1:0]};
    sum_im_s9    <= {high_im, low_im_s8[LOW_W-1:0]};
    out_shift_s9 <= out_shift_s8;
    weight_s9    <= WEIGHT_W'(weight_sum_s8) + WEIGHT_TWO;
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

  // (16 + f) x 2^(e - 2) from the top five bits. A weight that rounds below
  // 4 is sent as 4, the least that the MMSE output can have.
  function automatic logic [SNR_W-1:0] encode_weight(input logic [WEIGHT_W-1:0] weight);
    logic [5:0] msb;
    msb = '0;
    for (int unsigned i = 0; i < WEIGHT_W; i++) begin
      if (weight[i]) msb = 6'(i);
    end
    if (msb < 6'(FIX_FRAC + 2)) return '0;
    if (msb > 6'(FIX_FRAC + 17)) return '1;
    return {4'(msb - 6'(FIX_FRAC + 2)), 4'(weight >> (msb - 6'd4))};
  endfunction

  always_ff @(posedge clk) begin
    out_y.re <= scale(sum_re_s9, out_shift_s9);
    out_y.im <= scale(sum_im_s9, out_shift_s9);
    out_snr  <= encode_weight(weight_s9);
  end

  logic unused_valid;
  assign unused_valid = ^{den_recip_valid, noise_recip_valid, power_recip_valid};

endmodule
