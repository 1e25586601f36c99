// ============================================================================
// amr_eq_leakage.sv : sample-clock leakage of the data-tone weight
// ============================================================================

module amr_eq_leakage
  import amr_pkg::*;
#(
    parameter int unsigned POWER_W    = 25,
    parameter int unsigned POWER_FRAC = 18
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 apply_valid,
    input  logic                                                 apply_parity,
    input  logic signed     [        RATE_W-1:0]                 apply_rate,
    input  logic            [TONES_PER_BEAT-1:0][   POWER_W-1:0] in_power_c2,
    input  logic            [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] in_k_c7,
    input  logic                                                 in_parity_c8,
    input  eq_wide_weight_t [TONES_PER_BEAT-1:0]                 in_point_c9,
    input  logic                                                 in_valid_c14,
    output logic            [TONES_PER_BEAT-1:0][     SNR_W-1:0] out_snr_c23
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // The point weight S becomes S / (1 + (1 + Q) c(k) S), where
  // c(k) = k^2 r^2 K and K = (2 pi / 2,304)^2 / 12. Every product is
  // rounded up, so that the divisor is never below the exact one.
  localparam int unsigned NORM_W = 36;
  localparam int unsigned LEAD_W = $clog2(NORM_W);
  localparam int unsigned MAG_RATE_W = RATE_W - 1;
  localparam int unsigned KR_MANT_W = 16;
  localparam int unsigned KR_SHIFT_W = 8;
  localparam int unsigned K_MANT = 42_589;
  localparam int unsigned K_SHIFT = 36;
  localparam int unsigned KR_BIAS = 2 * RATE_FRAC + K_SHIFT + 4 * (KR_MANT_W - 1);
  localparam int unsigned SQUARE_W = 2 * (KR_MANT_W + 1);
  localparam int unsigned KP_W = KR_MANT_W + 1 + KR_MANT_W;
  localparam int unsigned K_ABS_W = TONE_IDX_W - 1;
  localparam int unsigned K_SQ_W = 2 * K_ABS_W - 1;
  localparam int unsigned C_PROD_W = K_SQ_W + KR_MANT_W + 1;
  localparam int unsigned C_MANT_W = 12;
  localparam int unsigned S_MANT_W = WIDE_MANT_W + 1;
  localparam int unsigned CS_W = C_MANT_W + 1 + S_MANT_W;
  localparam int unsigned POWER_ONE = 1 << POWER_FRAC;
  localparam int unsigned Q1_DROP = 12;
  localparam int unsigned Q1_FRAC = POWER_FRAC - Q1_DROP;
  localparam int unsigned Q1_W = POWER_W - Q1_DROP;
  localparam int unsigned XS_W = CS_W + Q1_W;
  localparam int unsigned D_FRAC = 16;
  localparam int unsigned D_GUARD = 2;
  localparam int unsigned D_W = XS_W + D_GUARD;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned WEIGHT_BIAS = 14;
  localparam int unsigned SHIFT_BIAS = C_MANT_W - 1 + WEIGHT_BIAS + WIDE_MANT_W + Q1_FRAC - D_FRAC +
      D_GUARD;
  localparam int unsigned SNR_MANT_W = SNR_W - WEIGHT_EXP_W;
  localparam int unsigned RECIP_W = 18;
  localparam int unsigned RECIP_LOWER = 2;
  localparam int unsigned P_W = S_MANT_W + RECIP_W;
  localparam int unsigned QUOTIENT_BIAS = P_W - 2 - (WIDE_MANT_W + RECIP_W - 1 - D_FRAC);
  localparam int unsigned LEAK_STAGES = 5;
  localparam int unsigned Q1_STAGES = 8;
  localparam int unsigned POINT_STAGES = 13;

  typedef struct packed {
    logic [LEAD_W-1:0] lead;
    logic [NORM_W-1:0] bits;
  } norm_t;

  typedef struct packed {
    logic                  zero;
    logic [KR_SHIFT_W-1:0] shift;
    logic [KR_MANT_W:0]    mantissa;
  } leak_t;

  // Leading one, and the value shifted up to it
  function automatic norm_t normalize(input logic [NORM_W-1:0] value);
    norm_t result;
    result.lead = '0;
    for (int unsigned i = 0; i < NORM_W; i++) begin
      if (value[i]) result.lead = LEAD_W'(i);
    end
    result.bits = value << (LEAD_W'(NORM_W - 1) - result.lead);
    return result;
  endfunction

  // Top KR_MANT_W bits rounded up, from 2^15 to 2^16
  function automatic logic [KR_MANT_W:0] round_up(input logic [NORM_W-1:0] bits);
    return (KR_MANT_W + 1)'(bits[NORM_W-1-:KR_MANT_W]) +
        (KR_MANT_W + 1)'(bits[NORM_W-KR_MANT_W-1:0] != '0);
  endfunction

  // Point weight cut to the output field
  function automatic logic [SNR_W-1:0] snr_code(input eq_wide_weight_t point);
    if (point.top) return '1;
    if (point.least) return '0;
    return {point.exponent, point.mantissa[WIDE_MANT_W-1-:SNR_MANT_W]};
  endfunction

  // ==========================================================================
  // Per-symbol constant r^2 K
  // ==========================================================================

  // The constant of a symbol is written into the set of its parity six
  // cycles after its results, well before its first data tone reads it in
  // cycle 8 after the wait line.
  localparam leak_t LEAK_NONE = '{zero: 1'b1, shift: '0, mantissa: '0};

  logic  [LEAK_STAGES-1:0] leak_valid_q;
  logic                    leak_parity_q;
  logic                    rate_zero_q;
  norm_t                   rate_norm_q;
  logic  [    KR_MANT_W:0] rate_mant_q;
  logic  [     LEAD_W-1:0] rate_lead_q;
  logic  [   SQUARE_W-1:0] square_q;
  logic  [ KR_SHIFT_W-1:0] square_lead_q;
  logic  [    KR_MANT_W:0] square_mant_q;
  logic  [       KP_W-1:0] kp_q;
  logic  [ KR_SHIFT_W-1:0] kp_exp_q;
  leak_t [            1:0] leak_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leak_valid_q <= '0;
    end else begin
      leak_valid_q <= {leak_valid_q[LEAK_STAGES-2:0], apply_valid};
    end
  end

  // |r| and its leading one
  always_ff @(posedge clk) begin
    if (apply_valid) begin
      logic [MAG_RATE_W-1:0] rate_magnitude;
      rate_magnitude = apply_rate[RATE_W-1] ? MAG_RATE_W'(-apply_rate) : MAG_RATE_W'(apply_rate);
      leak_parity_q <= apply_parity;
      rate_zero_q   <= rate_magnitude == '0;
      rate_norm_q   <= normalize(NORM_W'(rate_magnitude));
    end
  end

  // Mantissa of |r| rounded up, r^2, r^2 rounded up, times K
  always_ff @(posedge clk) begin
    if (leak_valid_q[0]) begin
      rate_mant_q <= round_up(rate_norm_q.bits);
      rate_lead_q <= rate_norm_q.lead;
    end
    if (leak_valid_q[1]) begin
      square_q      <= rate_mant_q * rate_mant_q;
      square_lead_q <= KR_SHIFT_W'(2) * KR_SHIFT_W'(rate_lead_q);
    end
    if (leak_valid_q[2]) begin
      norm_t square_norm;
      square_norm = normalize(NORM_W'(square_q));
      square_mant_q <= round_up(square_norm.bits);
      kp_exp_q      <= square_lead_q + KR_SHIFT_W'(square_norm.lead);
    end
    if (leak_valid_q[3]) begin
      kp_q <= square_mant_q * KR_MANT_W'(K_MANT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leak_q <= {LEAK_NONE, LEAK_NONE};
    end else if (leak_valid_q[LEAK_STAGES-1]) begin
      norm_t kp_norm;
      kp_norm = normalize(NORM_W'(kp_q));
      leak_q[leak_parity_q].zero     <= rate_zero_q;
      leak_q[leak_parity_q].mantissa <= round_up(kp_norm.bits);
      leak_q[leak_parity_q].shift    <= KR_SHIFT_W'(KR_BIAS) - kp_exp_q - KR_SHIFT_W'(kp_norm.lead);
    end
  end

  // ==========================================================================
  // Leakage of each tone
  // ==========================================================================

  // c(k) <= c_mant x 2^(lead - 11 - shift), and with S = s_mant x
  // 2^(exponent - 22) and 1 + Q <= q1 x 2^-6 the divisor's excess in
  // 2^-16 units is at most xs x 2^(lead + exponent - shift - 23).
  logic            [TONES_PER_BEAT-1:0][          Q1_W-1:0]           q1_c3;
  logic            [     Q1_STAGES-1:0][TONES_PER_BEAT-1:0][Q1_W-1:0] q1_q;
  logic            [TONES_PER_BEAT-1:0][        K_SQ_W-1:0]           k_square_c8;
  logic            [TONES_PER_BEAT-1:0][      C_PROD_W-1:0]           c_prod_c9;
  logic            [    KR_SHIFT_W-1:0]                               c_shift_c9;
  logic            [TONES_PER_BEAT-1:0]                               flat_c9;
  logic            [TONES_PER_BEAT-1:0][      C_MANT_W-1:0]           c_mant_c10;
  logic            [TONES_PER_BEAT-1:0]                               c_sticky_c10;
  logic            [TONES_PER_BEAT-1:0][    KR_SHIFT_W-1:0]           part_c10;
  logic            [TONES_PER_BEAT-1:0][          CS_W-1:0]           cs_c11;
  logic            [TONES_PER_BEAT-1:0][    KR_SHIFT_W-1:0]           part_c11;
  logic            [TONES_PER_BEAT-1:0][          XS_W-1:0]           xs_c12;
  logic            [TONES_PER_BEAT-1:0][       SHIFT_W-1:0]           shift_c12;
  logic            [TONES_PER_BEAT-1:0][           D_W-1:0]           excess_c13;
  logic            [TONES_PER_BEAT-1:0]                               excess_sticky_c13;
  logic            [TONES_PER_BEAT-1:0][           D_W-1:0]           divisor_c14;
  logic            [  POINT_STAGES-1:0][TONES_PER_BEAT-1:0]           flat_q;
  eq_wide_weight_t [  POINT_STAGES-1:0][TONES_PER_BEAT-1:0]           point_q;

  // 1 + Q in 2^-6 units, rounded up
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic [POWER_W-1:0] q;
      q = (in_power_c2[l] > POWER_W'(POWER_ONE)) ? in_power_c2[l] : POWER_W'(POWER_ONE);
      q = q + POWER_W'(POWER_ONE);
      q1_c3[l] <= Q1_W'((q + POWER_W'((1 << Q1_DROP) - 1)) >> Q1_DROP);
    end
    q1_q <= {q1_q[Q1_STAGES-2:0], q1_c3};
  end

  // k^2, then k^2 r^2 K and its leading one
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic [K_ABS_W-1:0] k_abs;
      k_abs = in_k_c7[l][TONE_IDX_W-1] ? K_ABS_W'(-$signed(in_k_c7[l])) : K_ABS_W'(in_k_c7[l]);
      k_square_c8[l] <= k_abs * k_abs;
      c_prod_c9[l] <= k_square_c8[l] * leak_q[in_parity_c8].mantissa;
      flat_c9[l] <= leak_q[in_parity_c8].zero || k_square_c8[l] == '0;
    end
    c_shift_c9 <= leak_q[in_parity_c8].shift;
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      norm_t c_norm;
      c_norm = normalize(NORM_W'(c_prod_c9[l]));
      c_mant_c10[l] <= c_norm.bits[NORM_W-1-:C_MANT_W];
      c_sticky_c10[l] <= c_norm.bits[NORM_W-C_MANT_W-1:0] != '0;
      part_c10[l] <= c_shift_c9 + KR_SHIFT_W'(SHIFT_BIAS) - KR_SHIFT_W'(c_norm.lead);
    end
  end

  // Point weights and the bypass beside the leakage
  always_ff @(posedge clk) begin
    flat_q  <= {flat_q[POINT_STAGES-2:0], flat_c9};
    point_q <= {point_q[POINT_STAGES-2:0], in_point_c9};
  end

  // c S, then (1 + Q) c S, then its excess over one in 2^-16 units
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic [    C_MANT_W:0] c_up;
      logic [KR_SHIFT_W-1:0] shift;
      logic [       D_W-1:0] wide;
      c_up = (C_MANT_W + 1)'(c_mant_c10[l]) + (C_MANT_W + 1)'(c_sticky_c10[l]);
      cs_c11[l]   <= CS_W'(c_up) * CS_W'({1'b1, point_q[0][l].mantissa});
      part_c11[l] <= part_c10[l];
      xs_c12[l]   <= cs_c11[l] * q1_q[Q1_STAGES-1][l];
      shift = part_c11[l] - KR_SHIFT_W'(point_q[1][l].exponent);
      shift_c12[l] <= (shift > KR_SHIFT_W'((1 << SHIFT_W) - 1)) ? '1 : SHIFT_W'(shift);
      wide = {xs_c12[l], D_GUARD'(0)};
      excess_c13[l] <= wide >> shift_c12[l];
      excess_sticky_c13[l] <= (wide & ((D_W'(1) << shift_c12[l]) - D_W'(1))) != '0;
      divisor_c14[l] <= (D_W'(1) << D_FRAC) + excess_c13[l] + D_W'(excess_sticky_c13[l]);
    end
  end

  // ==========================================================================
  // Divisor reciprocal and the output field
  // ==========================================================================

  logic [TONES_PER_BEAT-1:0]              recip_unused_valid;
  logic [TONES_PER_BEAT-1:0][RECIP_W-1:0] recip_mant;
  logic [TONES_PER_BEAT-1:0][        5:0] recip_shift;
  logic [TONES_PER_BEAT-1:0][    P_W-1:0] quotient_c22;
  logic [TONES_PER_BEAT-1:0][        5:0] d_lead_c22;

  for (genvar l = 0; l < TONES_PER_BEAT; l++) begin : g_leak_recip
    amr_recip #(
        .IN_W (D_W),
        .OUT_W(RECIP_W)
    ) u_recip (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid_c14),
        .in_x     (divisor_c14[l]),
        .out_valid(recip_unused_valid[l]),
        .out_mant (recip_mant[l]),
        .out_shift(recip_shift[l])
    );
  end

  // The reciprocal is lowered by two LSBs, more than its rounding error, so
  // that no weight exceeds the exact one. The quotient S x 2^16 / D then
  // has its leading one at bit 23 to 25.
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic [RECIP_W-1:0] lowered;
      lowered = recip_mant[l] - RECIP_W'(RECIP_LOWER);
      quotient_c22[l] <= P_W'({1'b1, point_q[11][l].mantissa}) * P_W'(lowered);
      d_lead_c22[l]   <= recip_shift[l];
    end
  end

  // The all-ones weight of a zero noise variance comes as the top of the
  // field, which the division bounds by 1 / ((1 + Q) c).
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      eq_wide_weight_t                  point;
      logic            [       P_W-1:0] quotient;
      logic signed     [   SHIFT_W+1:0] exponent;
      logic            [SNR_MANT_W-1:0] mantissa;
      point = point_q[12][l];
      quotient = quotient_c22[l];
      exponent = (SHIFT_W + 2)'(point.exponent) - (SHIFT_W + 2)'(d_lead_c22[l]) +
          (SHIFT_W + 2)'(QUOTIENT_BIAS);
      if (quotient[P_W-2]) begin
        mantissa = quotient[P_W-3-:SNR_MANT_W];
      end else if (quotient[P_W-3]) begin
        mantissa = quotient[P_W-4-:SNR_MANT_W];
        exponent = exponent - (SHIFT_W + 2)'(1);
      end else begin
        mantissa = quotient[P_W-5-:SNR_MANT_W];
        exponent = exponent - (SHIFT_W + 2)'(2);
      end
      if (flat_q[12][l]) begin
        out_snr_c23[l] <= snr_code(point);
      end else if (point.least || exponent < 0) begin
        out_snr_c23[l] <= '0;
      end else begin
        out_snr_c23[l] <= {WEIGHT_EXP_W'(exponent), mantissa};
      end
    end
  end

  logic unused_signals;
  assign unused_signals = ^recip_unused_valid;

endmodule
