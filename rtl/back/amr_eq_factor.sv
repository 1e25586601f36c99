// ============================================================================
// amr_eq_factor.sv : per-symbol noise factor from the pilot EVM
// ============================================================================

module amr_eq_factor
  import amr_pkg::*;
  import amr_math_pkg::*;
#(
    parameter int unsigned BEAT_W    = 9,
    parameter int unsigned EVM_SUM_W = 42
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    input  logic        [        BEAT_W-1:0] in_beat,
    input  eq_weight_t  [TONES_PER_BEAT-1:0] in_weight,
    input  eq_bias_t    [TONES_PER_BEAT-1:0] in_bias,
    input  logic        [TONES_PER_BEAT-1:0] in_pilot,
    input  logic        [TONES_PER_BEAT-1:0] in_h_bad,
    input  logic                             in_erase,
    input  logic                             evm_valid,
    input  logic signed [     EVM_SUM_W-1:0] evm_sum,
    input  logic                             result_valid,
    input  logic                             result_unity,
    input  logic                             result_parity,
    output logic                             factor_valid,
    output logic                             factor_parity,
    output eq_factor_t                       factor
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // The predicted pilot variances 1 / w are summed in 2^-30 units, each
  // limited to just under 64. A limited term only lowers the sum, which
  // raises f. The measured sum E and the pilots' biases come in 2^-26 units.
  localparam int unsigned TERM_W = 36;
  localparam int unsigned BIAS_SUM_W = BIAS_W + 6;
  localparam int unsigned TERM_SHIFT_MIN = 8;
  localparam int unsigned SUM_W = TERM_W + 6;
  localparam int unsigned INV_W = 16;
  localparam int unsigned INV_IDX_W = WEIGHT_MANT_W;
  localparam int unsigned INVS = 1 << INV_IDX_W;
  localparam int unsigned RECIP_W = 18;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned NORM_W = 17;
  localparam int unsigned PROD_W = NORM_W + RECIP_W;
  localparam int unsigned LEAD_W = 6;
  localparam int unsigned FEXP_W = 8;
  localparam int unsigned FRAC_W = 7;
  localparam int unsigned FRACS = 1 << FRAC_W;
  localparam int unsigned UNITY = 1 << (FACTOR_MANT_W - 1);
  localparam logic signed [FEXP_W-1:0] EXP_LIMIT = FEXP_W'((1 << FACTOR_SHIFT_W) - 1);

  // The reciprocal is raised by two LSBs, more than its rounding error, so
  // that the quotient is never below the exact one.
  localparam logic [RECIP_W-1:0] RECIP_MARGIN = RECIP_W'(2);

  // f = E / E_p = evm_sum x 2^-26 / (sum x 2^-30) with 1 / sum as
  // mant x 2^(-17 - shift)
  localparam logic signed [FEXP_W-1:0] QUOTIENT_EXP = FEXP_W'(4 - 17);

  // 1 / w taken one mantissa step up, so that the sum never exceeds the
  // true one: 256 / (257 + m) in Q0.16, rounded down
  function automatic logic [INVS-1:0][INV_W-1:0] inverse_weight_table();
    logic [INVS-1:0][INV_W-1:0] table_bits;
    for (int unsigned m = 0; m < INVS; m++) begin
      table_bits[m] = INV_W'((INVS << INV_W) / (INVS + 1 + m));
    end
    return table_bits;
  endfunction

  // 1 / f for f = 1 + m / 128, in 2^-8, rounded down
  function automatic logic [FRACS-1:0][FACTOR_MANT_W-1:0] inverse_factor_table();
    logic [FRACS-1:0][FACTOR_MANT_W-1:0] table_bits;
    for (int unsigned m = 0; m < FRACS; m++) begin
      table_bits[m] = FACTOR_MANT_W'((FRACS * UNITY) / (FRACS + m));
    end
    return table_bits;
  endfunction

  localparam logic [INVS-1:0][INV_W-1:0] INV_WEIGHT = inverse_weight_table();
  localparam logic [FRACS-1:0][FACTOR_MANT_W-1:0] INV_FACTOR = inverse_factor_table();

  // ==========================================================================
  // Stage 1 and 2: predicted variance of each valid pilot
  // ==========================================================================

  // 1 / w = 2^(14 - e) x 256 / (257 + m) is inv x 2^(28 - e) in 2^-30 units.
  // An invalid pilot enters as a zero inverse at the least shift.
  logic                                            pilot_beat;
  logic     [TONES_PER_BEAT-1:0][       INV_W-1:0] pilot_inverse_q;
  logic     [TONES_PER_BEAT-1:0][WEIGHT_EXP_W-1:0] pilot_exponent_q;
  logic     [TONES_PER_BEAT-1:0][      TERM_W-1:0] term_q;
  eq_bias_t [TONES_PER_BEAT-1:0]                   bias_q;

  assign pilot_beat = in_valid && in_beat < BEAT_W'(PILOT_BEATS);

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      if (pilot_beat && in_pilot[l] && !in_h_bad[l] && !in_erase) begin
        pilot_inverse_q[l]  <= INV_WEIGHT[in_weight[l].mantissa];
        pilot_exponent_q[l] <= in_weight[l].exponent;
        bias_q[l]           <= in_bias[l];
      end else begin
        pilot_inverse_q[l]  <= '0;
        pilot_exponent_q[l] <= WEIGHT_EXP_W'(TERM_SHIFT_MIN);
        bias_q[l]           <= '0;
      end
      if (pilot_exponent_q[l] < WEIGHT_EXP_W'(TERM_SHIFT_MIN)) begin
        term_q[l] <= '1;
      end else begin
        term_q[l] <= TERM_W'({pilot_inverse_q[l], {(TERM_W - INV_W) {1'b0}}} >>
                             (pilot_exponent_q[l] - WEIGHT_EXP_W'(TERM_SHIFT_MIN)));
      end
    end
  end

  logic [3:0] stage_valid_q;
  logic [3:0] stage_first_q;
  logic [3:0] stage_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_first_q <= '0;
      stage_last_q  <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[2:0], pilot_beat};
      stage_first_q <= {stage_first_q[2:0], in_beat == '0};
      stage_last_q  <= {stage_last_q[2:0], in_beat == BEAT_W'(PILOT_BEATS - 1)};
    end
  end

  // ==========================================================================
  // Stage 3 to 6: pair sums, beat sums, symbol sum
  // ==========================================================================

  // The sums run in two halves split at bit 18 and are joined once per
  // symbol, which keeps every stage to one add of at most 24 bits at the
  // slow corner.
  localparam int unsigned SPLIT = TERM_W / 2;
  localparam int unsigned HALF_W = SPLIT + 6;

  logic [       1:0][SPLIT:0] pair_low_q;
  logic [       1:0][SPLIT:0] pair_high_q;
  logic [ SPLIT+1:0]          beat_low_q;
  logic [ SPLIT+1:0]          beat_high_q;
  logic [HALF_W-1:0]          sum_low_q;
  logic [HALF_W-1:0]          sum_high_q;
  logic                       sum_done_q;
  logic [ SUM_W-1:0]          sum_q;
  logic                       total_valid_q;

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < 2; h++) begin
      pair_low_q[h]  <= (SPLIT + 1)'(term_q[2*h][SPLIT-1:0]) +
          (SPLIT + 1)'(term_q[2*h+1][SPLIT-1:0]);
      pair_high_q[h] <= (SPLIT + 1)'(term_q[2*h][TERM_W-1:SPLIT]) +
          (SPLIT + 1)'(term_q[2*h+1][TERM_W-1:SPLIT]);
    end
    beat_low_q  <= (SPLIT + 2)'(pair_low_q[0]) + (SPLIT + 2)'(pair_low_q[1]);
    beat_high_q <= (SPLIT + 2)'(pair_high_q[0]) + (SPLIT + 2)'(pair_high_q[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_low_q     <= '0;
      sum_high_q    <= '0;
      sum_done_q    <= 1'b0;
      total_valid_q <= 1'b0;
    end else begin
      if (stage_valid_q[3]) begin
        sum_low_q  <= (stage_first_q[3] ? '0 : sum_low_q) + HALF_W'(beat_low_q);
        sum_high_q <= (stage_first_q[3] ? '0 : sum_high_q) + HALF_W'(beat_high_q);
      end
      sum_done_q    <= stage_valid_q[3] && stage_last_q[3];
      total_valid_q <= sum_done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_done_q) begin
      sum_q <= {HALF_W'(sum_high_q + (sum_low_q >> SPLIT)), sum_low_q[SPLIT-1:0]};
    end
  end

  // Bias sum of the valid pilots, one stage ahead of the predicted sum
  logic [           1:0][BIAS_W:0] bias_pair_q;
  logic [    BIAS_W+1:0]           bias_beat_q;
  logic [BIAS_SUM_W-1:0]           bias_sum_q;

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < 2; h++) begin
      bias_pair_q[h] <= (BIAS_W + 1)'(bias_q[2*h]) + (BIAS_W + 1)'(bias_q[2*h+1]);
    end
    bias_beat_q <= (BIAS_W + 2)'(bias_pair_q[0]) + (BIAS_W + 2)'(bias_pair_q[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bias_sum_q <= '0;
    end else if (stage_valid_q[2]) begin
      bias_sum_q <= (stage_first_q[2] ? '0 : bias_sum_q) + BIAS_SUM_W'(bias_beat_q);
    end
  end

  // ==========================================================================
  // Inverse of the predicted sum
  // ==========================================================================

  logic               recip_valid;
  logic [RECIP_W-1:0] recip_mant;
  logic [SHIFT_W-1:0] recip_shift;
  logic [RECIP_W-1:0] inverse_q;
  logic [SHIFT_W-1:0] inverse_shift_q;

  amr_recip #(
      .IN_W (SUM_W),
      .OUT_W(RECIP_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (total_valid_q),
      .in_x     (sum_q),
      .out_valid(recip_valid),
      .out_mant (recip_mant),
      .out_shift(recip_shift)
  );

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      inverse_q       <= recip_mant + RECIP_MARGIN;
      inverse_shift_q <= recip_shift;
    end
  end

  // ==========================================================================
  // Measured sum less the bias sum, to 17 bits and rounded up
  // ==========================================================================

  logic                     measure_valid_q;
  logic        [NORM_W-2:0] measure_top_q;
  logic                     measure_rest_q;
  logic        [LEAD_W-1:0] measure_drop_q;
  logic signed [FEXP_W-1:0] measure_exp_q;
  logic        [NORM_W-1:0] measure_q;
  logic signed [FEXP_W-1:0] measure_exp2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measure_valid_q <= 1'b0;
    end else begin
      measure_valid_q <= evm_valid;
    end
  end

  // A negative sum, which rounding can give, counts as zero. The bias sum is
  // taken off at the measured sum's scale, rounded down, after the measured
  // sum has been rounded up.
  always_ff @(posedge clk) begin
    if (evm_valid) begin
      logic [EVM_SUM_W-1:0] magnitude;
      logic [   LEAD_W-1:0] lead;
      logic [   LEAD_W-1:0] drop;
      magnitude = evm_sum[EVM_SUM_W-1] ? '0 : evm_sum;
      lead = LEAD_W'(lead_one(64'(magnitude)));
      drop = (lead > LEAD_W'(NORM_W - 2)) ? lead - LEAD_W'(NORM_W - 2) : '0;
      measure_top_q  <= (NORM_W - 1)'(magnitude >> drop);
      measure_rest_q <= (magnitude & ~({EVM_SUM_W{1'b1}} << drop)) != '0;
      measure_exp_q  <= FEXP_W'(drop);
      measure_drop_q <= drop;
    end
    if (measure_valid_q) begin
      logic        [BIAS_SUM_W-1:0] bias;
      logic signed [    NORM_W+1:0] difference;
      bias = bias_sum_q >> measure_drop_q;
      difference = (NORM_W + 2)'(measure_top_q) + (NORM_W + 2)'(measure_rest_q) -
          (NORM_W + 2)'(bias[NORM_W-1:0]);
      if (bias[BIAS_SUM_W-1:NORM_W] != '0 || difference < 0) begin
        measure_q <= '0;
      end else begin
        measure_q <= NORM_W'(difference);
      end
      measure_exp2_q <= measure_exp_q + QUOTIENT_EXP - FEXP_W'(inverse_shift_q);
    end
  end

  // ==========================================================================
  // Factor of the decided symbol
  // ==========================================================================

  logic                     prod_valid_q;
  logic        [PROD_W-1:0] prod_q;
  logic signed [FEXP_W-1:0] prod_exp_q;
  logic                     prod_unity_q;
  logic                     prod_parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      prod_q        <= measure_q * inverse_q;
      prod_exp_q    <= measure_exp2_q;
      prod_unity_q  <= result_unity;
      prod_parity_q <= result_parity;
    end
  end

  // f = prod x 2^exp, normalized with its leading one dropped
  logic                     frac_valid_q;
  logic        [PROD_W-1:0] frac_q;
  logic signed [FEXP_W-1:0] frac_exp_q;
  logic                     frac_unity_q;
  logic                     frac_parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_valid_q <= 1'b0;
    end else begin
      frac_valid_q <= prod_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid_q) begin
      logic        [LEAD_W-1:0] lead;
      logic signed [FEXP_W-1:0] exponent;
      lead     = LEAD_W'(lead_one(64'(prod_q)));
      exponent = prod_exp_q + FEXP_W'(lead);
      frac_q        <= prod_q << (LEAD_W'(PROD_W) - lead);
      frac_exp_q    <= exponent;
      frac_unity_q  <= prod_unity_q || prod_q == '0 || exponent < 0;
      frac_parity_q <= prod_parity_q;
    end
  end

  // max(1, f) rounded up to eight significant bits, then inverted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      factor_valid <= 1'b0;
    end else begin
      factor_valid <= frac_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (frac_valid_q) begin
      logic        [  FRAC_W:0] fraction;
      logic signed [FEXP_W-1:0] exponent;
      fraction = (FRAC_W + 1)'(frac_q[PROD_W-1-:FRAC_W]) +
          (FRAC_W + 1)'(frac_q[PROD_W-FRAC_W-1:0] != '0);
      exponent = frac_exp_q + FEXP_W'(fraction[FRAC_W]);
      factor_parity <= frac_parity_q;
      if (frac_unity_q) begin
        factor.shift    <= '0;
        factor.mantissa <= FACTOR_MANT_W'(UNITY);
      end else if (exponent > EXP_LIMIT) begin
        factor.shift    <= FACTOR_SHIFT_W'(EXP_LIMIT);
        factor.mantissa <= INV_FACTOR[FRACS-1];
      end else begin
        factor.shift    <= FACTOR_SHIFT_W'(exponent);
        factor.mantissa <= INV_FACTOR[fraction[FRAC_W-1:0]];
      end
    end
  end

endmodule
