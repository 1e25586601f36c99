// ============================================================================
// amr_ch_noise.sv : noise variance and smoothing choice of a CE symbol
// ============================================================================

module amr_ch_noise
  import amr_pkg::*;
  import amr_math_pkg::*;
  import amr_ch_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        ce_valid,
    input  logic                                        ce_first,
    input  logic                                        ce_last,
    input  tone_beat_t                                  ce_beat,
    input  logic        [ NOISE_RATIO_W-1:0]            ce_ratio,
    input  logic                                        ce_smoothed,
    input  logic                                        smooth_valid,
    input  est_side_t                                   smooth_side,
    input  logic signed [TONES_PER_BEAT-1:0][ERR_W-1:0] smooth_err_re,
    input  logic signed [TONES_PER_BEAT-1:0][ERR_W-1:0] smooth_err_im,
    input  logic        [TONES_PER_BEAT-1:0]            smooth_interior,
    output logic                                        residual_valid,
    output logic        [    TONE_IDX_W-1:0]            residual_active,
    output logic        [    RES_BEAT_W-1:0]            residual_sum,
    output logic                                        noise_publish,
    output logic        [   NOISE_VAR_W-1:0]            noise_var,
    output logic                                        noise_smoothed,
    output logic                                        noise_smooth_next,
    output fig_t                                        noise_sigma,
    output fig_t                                        noise_sigma_edge
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned SQ_W = 2 * TONE_W;
  localparam int unsigned POWER_ACC_W = SQ_W + 10;
  localparam int unsigned RES_ACC_W = SQ_W + 11;
  localparam int unsigned VAL_W = 16;
  localparam int unsigned EXP_W8 = 8;
  localparam int unsigned LEAD_W = 6;

  // Mean over the 539 tones k = 12 to 550 as 2^25 / 539
  localparam int unsigned MEAN_TONES = 539;
  localparam logic [VAL_W-1:0] MEAN_SCALE = VAL_W'((2 ** 25 + MEAN_TONES / 2) / MEAN_TONES);
  localparam int K_FIRST = 12;
  localparam int K_LAST = 550;

  // Constants on sigma^2: 2 x 1112 x 46/64 as 3197 / 2 for the choice,
  // 46/64 x 2^4 as 23 / 2, and 1.6 times that as 37683 / 2^11
  localparam logic [VAL_W-1:0] CHOICE_SCALE = VAL_W'(3197);
  localparam int CHOICE_SHIFT = 1;
  localparam logic [VAL_W-1:0] SIGMA_SCALE = VAL_W'(23);
  localparam int SIGMA_SHIFT = 1;
  localparam logic [VAL_W-1:0] EDGE_SCALE = VAL_W'(37683);
  localparam int EDGE_SHIFT = 11;

  // ==========================================================================
  // Mean channel power over k = 12 to 550
  // ==========================================================================

  logic [TONES_PER_BEAT-1:0][SQ_W-1:0] power_sq_re_q;
  logic [TONES_PER_BEAT-1:0][SQ_W-1:0] power_sq_im_q;
  logic [TONES_PER_BEAT-1:0][  SQ_W:0] power_tone_q;
  logic [               1:0][SQ_W+1:0] power_pair_q;
  logic [          SQ_W+2:0]           power_beat_q;
  logic [   POWER_ACC_W-1:0]           power_acc_q;
  logic [               4:0]           power_valid_q;
  logic [               4:0]           power_first_q;
  logic [               4:0]           power_last_q;
  logic                                power_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid_q <= '0;
      power_first_q <= '0;
      power_last_q  <= '0;
      power_done_q  <= 1'b0;
      power_acc_q   <= '0;
    end else begin
      power_valid_q <= {power_valid_q[3:0], ce_valid};
      power_first_q <= {power_first_q[3:0], ce_valid && ce_first};
      power_last_q  <= {power_last_q[3:0], ce_valid && ce_last};
      power_done_q  <= power_valid_q[4] && power_last_q[4];
      if (power_valid_q[4]) begin
        power_acc_q <= (power_first_q[4] ? '0 : power_acc_q) + POWER_ACC_W'(power_beat_q);
      end
    end
  end

  // The tones and their mask are registered first, to keep the input
  // port off the multipliers.
  cplx_t [TONES_PER_BEAT-1:0] power_tone_in_q;
  logic  [TONES_PER_BEAT-1:0] power_used_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic signed [TONE_IDX_W-1:0] k;
      k = $signed(ce_beat.k[l]);
      power_tone_in_q[l] <= ce_beat.tone[l];
      power_used_q[l]    <= k >= TONE_IDX_W'(K_FIRST) && k <= TONE_IDX_W'(K_LAST);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      power_sq_re_q[l] <= power_used_q[l] ?
          SQ_W'(power_tone_in_q[l].re * power_tone_in_q[l].re) : '0;
      power_sq_im_q[l] <= power_used_q[l] ?
          SQ_W'(power_tone_in_q[l].im * power_tone_in_q[l].im) : '0;
      power_tone_q[l] <= (SQ_W + 1)'(power_sq_re_q[l]) + (SQ_W + 1)'(power_sq_im_q[l]);
    end
    power_pair_q[0] <= (SQ_W + 2)'(power_tone_q[0]) + (SQ_W + 2)'(power_tone_q[1]);
    power_pair_q[1] <= (SQ_W + 2)'(power_tone_q[2]) + (SQ_W + 2)'(power_tone_q[3]);
    power_beat_q    <= (SQ_W + 3)'(power_pair_q[0]) + (SQ_W + 3)'(power_pair_q[1]);
  end

  // ==========================================================================
  // Share of noise q / (1 + q) over 539 tones
  // ==========================================================================

  // With q = m 2^-(e + 10), 1 + q is formed with 30 fractional bits and
  // 1 / (1 + q) is found one bit a cycle by restoring division. It has the
  // whole CE symbol to finish, so a shared pipelined reciprocal is not
  // needed. The share times 2^25 / 539 is then gk 2^(-24 - e).
  localparam int unsigned DIV_STEPS = VAL_W + 1;
  localparam int unsigned REM_W = 34;

  logic        [NOISE_RATIO_MANT_W-1:0] ratio_mant_q;
  logic        [ NOISE_RATIO_EXP_W-1:0] ratio_exp_q;
  logic                                 ratio_go_q;
  logic        [                  31:0] ratio_plus;
  logic        [                  31:0] div_divisor_q;
  logic        [             REM_W-1:0] div_rem_q;
  logic        [             REM_W-1:0] div_diff;
  logic        [         DIV_STEPS-1:0] div_quot_q;
  logic        [                   4:0] div_count_q;
  logic                                 div_busy_q;
  logic                                 div_done_q;
  logic        [             VAL_W-1:0] inverse;
  logic                                 share_valid_q;
  logic        [           2*VAL_W-1:0] share_q;
  logic        [           2*VAL_W-1:0] scaled_share_q;
  logic signed [            EXP_W8-1:0] scaled_exp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_go_q    <= 1'b0;
      share_valid_q <= 1'b0;
    end else begin
      ratio_go_q    <= ce_valid && ce_first;
      share_valid_q <= div_done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_valid && ce_first) begin
      ratio_mant_q <= ce_ratio[NOISE_RATIO_MANT_W-1:0];
      ratio_exp_q  <= ce_ratio[NOISE_RATIO_W-1:NOISE_RATIO_MANT_W];
    end
  end

  always_comb begin
    if (ratio_exp_q <= NOISE_RATIO_EXP_W'(20)) begin
      ratio_plus = (32'd1 << 30) + (32'(ratio_mant_q) << (5'd20 - ratio_exp_q));
    end else begin
      ratio_plus = (32'd1 << 30) + (32'(ratio_mant_q) >> (ratio_exp_q - 5'd20));
    end
  end

  // Quotient bits of 1 / (1 + q) from 2^0 down to 2^-16
  assign div_diff = div_rem_q - REM_W'(div_divisor_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_busy_q  <= 1'b0;
      div_done_q  <= 1'b0;
      div_count_q <= '0;
    end else begin
      div_done_q <= div_busy_q && div_count_q == 5'(DIV_STEPS - 1);
      if (ratio_go_q) begin
        div_busy_q  <= 1'b1;
        div_count_q <= '0;
      end else if (div_busy_q) begin
        div_busy_q  <= div_count_q != 5'(DIV_STEPS - 1);
        div_count_q <= div_count_q + 5'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ratio_go_q) begin
      div_divisor_q <= ratio_plus;
      div_rem_q     <= REM_W'(1) << 30;
      div_quot_q    <= '0;
    end else if (div_busy_q) begin
      if (!div_diff[REM_W-1]) begin
        div_rem_q  <= div_diff << 1;
        div_quot_q <= {div_quot_q[DIV_STEPS-2:0], 1'b1};
      end else begin
        div_rem_q  <= div_rem_q << 1;
        div_quot_q <= {div_quot_q[DIV_STEPS-2:0], 1'b0};
      end
    end
  end

  // A ratio of 0 gives exactly one, held as the largest 16-bit value
  assign inverse = div_quot_q[DIV_STEPS-1] ? '1 : div_quot_q[VAL_W-1:0];

  always_ff @(posedge clk) begin
    if (div_done_q) begin
      share_q <= (2 * VAL_W)'(ratio_mant_q) * (2 * VAL_W)'(inverse);
    end
  end

  always_ff @(posedge clk) begin
    if (share_valid_q) begin
      scaled_share_q <= (2 * VAL_W)'(share_q[26:11]) * (2 * VAL_W)'(MEAN_SCALE);
      scaled_exp_q   <= -EXP_W8'(24) - EXP_W8'(ratio_exp_q);
    end
  end

  // ==========================================================================
  // sigma^2 = q M / (1 + q)
  // ==========================================================================

  logic        [     LEAD_W-1:0] power_lead;
  logic                          sigma_norm_q;
  logic        [      VAL_W-1:0] power_mant_q;
  logic signed [     EXP_W8-1:0] power_exp_q;
  logic                          sigma_prod_valid_q;
  logic        [    2*VAL_W-1:0] sigma_prod_q;
  logic signed [     EXP_W8-1:0] sigma_prod_exp_q;
  logic                          sigma_mant_valid_q;
  logic        [      VAL_W-1:0] sigma_mant_q;
  logic signed [     EXP_W8-1:0] sigma_exp_q;
  logic        [NOISE_VAR_W-1:0] sigma_float_q;
  logic                          sigma_const_valid_q;
  logic        [    2*VAL_W-1:0] choice_prod_q;
  logic        [    2*VAL_W-1:0] sigma_fig_prod_q;
  logic        [    2*VAL_W-1:0] edge_fig_prod_q;
  logic signed [     EXP_W8-1:0] const_exp_q;
  logic                          sigma_ready_q;
  logic        [    RES_ACC_W:0] choice_limit_q;
  fig_t                          sigma_fig_q;
  fig_t                          edge_fig_q;
  logic        [     LEAD_W-1:0] sigma_lead;

  assign power_lead = LEAD_W'(lead_one(64'(power_acc_q)));
  assign sigma_lead = LEAD_W'(lead_one(64'(sigma_prod_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sigma_norm_q        <= 1'b0;
      sigma_prod_valid_q  <= 1'b0;
      sigma_mant_valid_q  <= 1'b0;
      sigma_const_valid_q <= 1'b0;
      sigma_ready_q       <= 1'b0;
    end else begin
      sigma_norm_q        <= power_done_q;
      sigma_prod_valid_q  <= sigma_norm_q;
      sigma_mant_valid_q  <= sigma_prod_valid_q;
      sigma_const_valid_q <= sigma_mant_valid_q;
      if (ce_valid && ce_first) begin
        sigma_ready_q <= 1'b0;
      end else if (sigma_const_valid_q) begin
        sigma_ready_q <= 1'b1;
      end
    end
  end

  // Sum of |H|^2 as a 16-bit mantissa
  always_ff @(posedge clk) begin
    if (power_done_q) begin
      if (power_lead > LEAD_W'(VAL_W - 1)) begin
        power_mant_q <= VAL_W'(power_acc_q >> (power_lead - LEAD_W'(VAL_W - 1)));
        power_exp_q  <= EXP_W8'(power_lead) - EXP_W8'(VAL_W - 1);
      end else begin
        power_mant_q <= VAL_W'(power_acc_q);
        power_exp_q  <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sigma_norm_q) begin
      sigma_prod_q     <= (2 * VAL_W)'(scaled_share_q[31:16]) * (2 * VAL_W)'(power_mant_q);
      sigma_prod_exp_q <= scaled_exp_q + power_exp_q;
    end
  end

  // sigma^2 = sigma_prod 2^sigma_prod_exp, kept as a 16-bit mantissa and as
  // the variance's own float format
  always_ff @(posedge clk) begin
    if (sigma_prod_valid_q) begin
      logic signed [EXP_W8-1:0] exp_out;
      if (sigma_lead > LEAD_W'(VAL_W - 1)) begin
        sigma_mant_q <= VAL_W'(sigma_prod_q >> (sigma_lead - LEAD_W'(VAL_W - 1)));
        sigma_exp_q  <= sigma_prod_exp_q + EXP_W8'(sigma_lead) - EXP_W8'(VAL_W - 1);
      end else begin
        sigma_mant_q <= VAL_W'(sigma_prod_q);
        sigma_exp_q  <= sigma_prod_exp_q;
      end
      exp_out = sigma_prod_exp_q + EXP_W8'(sigma_lead) - EXP_W8'(NOISE_MANT_W - 1);
      if (sigma_prod_q == '0) begin
        sigma_float_q <= '0;
      end else if (exp_out > EXP_W8'((1 << NOISE_EXP_W) - 1)) begin
        sigma_float_q <= '1;
      end else if (exp_out >= 0 && sigma_lead >= LEAD_W'(NOISE_MANT_W - 1)) begin
        sigma_float_q <= {
          NOISE_EXP_W'(exp_out),
          NOISE_MANT_W'(sigma_prod_q >> (sigma_lead - LEAD_W'(NOISE_MANT_W - 1)))
        };
      end else if (exp_out >= 0) begin
        sigma_float_q <= {
          NOISE_EXP_W'(exp_out),
          NOISE_MANT_W'(sigma_prod_q << (LEAD_W'(NOISE_MANT_W - 1) - sigma_lead))
        };
      end else begin
        sigma_float_q <= {
          NOISE_EXP_W'(0), NOISE_MANT_W'(place(sigma_prod_q, int'(sigma_prod_exp_q), 32))
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sigma_mant_valid_q) begin
      choice_prod_q    <= ((2 * VAL_W)'(sigma_mant_q) * (2 * VAL_W)'(CHOICE_SCALE)) >> CHOICE_SHIFT;
      sigma_fig_prod_q <= (2 * VAL_W)'(sigma_mant_q) * (2 * VAL_W)'(SIGMA_SCALE);
      edge_fig_prod_q  <= (2 * VAL_W)'(sigma_mant_q) * (2 * VAL_W)'(EDGE_SCALE);
      const_exp_q      <= sigma_exp_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sigma_const_valid_q) begin
      choice_limit_q <= (RES_ACC_W + 1)'(place(choice_prod_q, int'(const_exp_q), RES_ACC_W + 1));
      sigma_fig_q <= FIG_W'(place(
          sigma_fig_prod_q, int'(EXP_W8'(const_exp_q - EXP_W8'(SIGMA_SHIFT))), FIG_W
      ));
      edge_fig_q <= FIG_W'(place(
          edge_fig_prod_q, int'(EXP_W8'(const_exp_q - EXP_W8'(EDGE_SHIFT))), FIG_W
      ));
    end
  end

  // ==========================================================================
  // Smoother residual
  // ==========================================================================

  logic [TONES_PER_BEAT-1:0][SQ_W-1:0] res_sq_re_q;
  logic [TONES_PER_BEAT-1:0][SQ_W-1:0] res_sq_im_q;
  logic [TONES_PER_BEAT-1:0][  SQ_W:0] res_tone_q;
  logic [               1:0][SQ_W+1:0] res_pair_q;
  logic [               2:0]           res_valid_q;
  logic [               3:0]           res_first_q;
  logic [               3:0]           res_last_q;
  logic [    TONE_IDX_W-1:0]           res_active_q[4];
  logic [     RES_ACC_W-1:0]           res_acc_q;
  logic                                res_done_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic signed [ERR_W-1:0] err_re;
      logic signed [ERR_W-1:0] err_im;
      err_re = $signed(smooth_err_re[l]);
      err_im = $signed(smooth_err_im[l]);
      res_sq_re_q[l] <= smooth_interior[l] ? SQ_W'(err_re * err_re) : '0;
      res_sq_im_q[l] <= smooth_interior[l] ? SQ_W'(err_im * err_im) : '0;
      res_tone_q[l]  <= (SQ_W + 1)'(res_sq_re_q[l]) + (SQ_W + 1)'(res_sq_im_q[l]);
    end
    res_pair_q[0] <= (SQ_W + 2)'(res_tone_q[0]) + (SQ_W + 2)'(res_tone_q[1]);
    res_pair_q[1] <= (SQ_W + 2)'(res_tone_q[2]) + (SQ_W + 2)'(res_tone_q[3]);
    residual_sum  <= RES_BEAT_W'(res_pair_q[0]) + RES_BEAT_W'(res_pair_q[1]);
    res_active_q  <= '{smooth_side.active, res_active_q[0], res_active_q[1], res_active_q[2]};
  end

  assign residual_active = res_active_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q    <= '0;
      res_first_q    <= '0;
      res_last_q     <= '0;
      residual_valid <= 1'b0;
      res_acc_q      <= '0;
      res_done_q     <= 1'b0;
    end else begin
      res_valid_q    <= {res_valid_q[1:0], smooth_valid && smooth_side.kind == PASS_CE};
      res_first_q    <= {res_first_q[2:0], smooth_side.first};
      res_last_q     <= {res_last_q[2:0], smooth_side.last};
      residual_valid <= res_valid_q[2];
      if (residual_valid) begin
        res_acc_q <= (res_first_q[3] ? '0 : res_acc_q) + RES_ACC_W'(residual_sum);
      end
      res_done_q <= residual_valid && res_last_q[3];
    end
  end

  // ==========================================================================
  // Published figures
  // ==========================================================================

  // The figures of a CE symbol replace the last ones together, after its
  // residual is complete and well before the header is looked up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_publish     <= 1'b0;
      noise_var         <= '0;
      noise_smoothed    <= 1'b0;
      noise_smooth_next <= 1'b0;
      noise_sigma       <= '0;
      noise_sigma_edge  <= '0;
    end else begin
      noise_publish <= res_done_q;
      if (res_done_q) begin
        noise_var         <= sigma_float_q;
        noise_smoothed    <= ce_smoothed;
        noise_smooth_next <= sigma_ready_q && (RES_ACC_W + 1)'(res_acc_q) <= choice_limit_q;
        noise_sigma       <= sigma_fig_q;
        noise_sigma_edge  <= edge_fig_q;
      end
    end
  end

  logic unused_signals;
  assign unused_signals = ^{
      smooth_side.k, smooth_side.pilot, ce_beat.pilot, ce_beat.first, ce_beat.last, ce_beat.info,
      share_q[31:27], share_q[10:0], scaled_share_q[15:0]
  };

endmodule
