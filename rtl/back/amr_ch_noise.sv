// ============================================================================
// amr_ch_noise.sv : noise variance from the smoother residual
// ============================================================================

module amr_ch_noise
  import amr_pkg::*;
  import amr_ch_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        smooth_valid,
    input  est_side_t                                   smooth_side,
    input  logic signed [TONES_PER_BEAT-1:0][ERR_W-1:0] smooth_err_re,
    input  logic signed [TONES_PER_BEAT-1:0][ERR_W-1:0] smooth_err_im,
    input  logic        [TONES_PER_BEAT-1:0]            smooth_interior,
    output logic        [   NOISE_VAR_W-1:0]            noise_var
);

  // Noise from the 5-tap residual: 1112 interior tones, residual power
  // 46/64 of the noise, squares taken 2^-6. Scale in Q16.
  localparam int unsigned NOISE_DROP = 6;
  localparam int unsigned NOISE_SCALE = 5248;
  localparam int unsigned SCALE_W = 13;
  localparam int unsigned SCALE_FRAC = 16;
  localparam int unsigned NOISE_ACC_W = 40;
  localparam int unsigned NORM_W = 16;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned PROD_W = NORM_W + SCALE_W;

  logic [   NOISE_ACC_W-1:0]       noise_beat_q;
  logic                            noise_beat_valid_q;
  logic                            noise_beat_last_q;
  logic                            noise_beat_first_q;
  logic [   NOISE_ACC_W-1:0]       noise_acc_q;
  logic                            noise_done_q;
  logic [        NORM_W-1:0]       noise_mant_q;
  logic [       SHIFT_W-1:0]       noise_exp_q;
  logic                            noise_norm_q;
  logic [        PROD_W-1:0]       noise_prod_q;
  logic [       SHIFT_W-1:0]       noise_prod_exp_q;
  logic                            noise_prod_q_valid;
  logic [   NOISE_VAR_W-1:0]       noise_var_q;

  // Squares, lane sums, pair sums and the beat sum, one stage each
  logic [TONES_PER_BEAT-1:0][31:0] noise_re_sq_q;
  logic [TONES_PER_BEAT-1:0][31:0] noise_im_sq_q;
  logic [TONES_PER_BEAT-1:0][31:0] noise_lane_q;
  logic [               1:0][32:0] noise_pair_q;
  logic [               2:0]       noise_side_valid_q;
  logic [               2:0]       noise_side_first_q;
  logic [               2:0]       noise_side_last_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic signed [ERR_W-1:0] err_re;
      logic signed [ERR_W-1:0] err_im;
      err_re = $signed(smooth_err_re[l]);
      err_im = $signed(smooth_err_im[l]);
      noise_re_sq_q[l] <= smooth_interior[l] ? 32'(err_re * err_re) : '0;
      noise_im_sq_q[l] <= smooth_interior[l] ? 32'(err_im * err_im) : '0;
      noise_lane_q[l]  <= (noise_re_sq_q[l] + noise_im_sq_q[l]) >> NOISE_DROP;
    end
    noise_pair_q[0] <= 33'(noise_lane_q[0]) + 33'(noise_lane_q[1]);
    noise_pair_q[1] <= 33'(noise_lane_q[2]) + 33'(noise_lane_q[3]);
    noise_beat_q    <= NOISE_ACC_W'(noise_pair_q[0]) + NOISE_ACC_W'(noise_pair_q[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_side_valid_q <= '0;
      noise_side_first_q <= '0;
      noise_side_last_q  <= '0;
      noise_beat_valid_q <= 1'b0;
      noise_beat_last_q  <= 1'b0;
      noise_beat_first_q <= 1'b0;
      noise_acc_q        <= '0;
      noise_done_q       <= 1'b0;
      noise_norm_q       <= 1'b0;
      noise_mant_q       <= '0;
      noise_exp_q        <= '0;
      noise_prod_q       <= '0;
      noise_prod_exp_q   <= '0;
      noise_prod_q_valid <= 1'b0;
      noise_var_q        <= '0;
    end else begin
      noise_side_valid_q <= {noise_side_valid_q[1:0], smooth_valid && smooth_side.kind == PASS_CE};
      noise_side_first_q <= {noise_side_first_q[1:0], smooth_side.first};
      noise_side_last_q  <= {noise_side_last_q[1:0], smooth_side.last};
      noise_beat_valid_q <= noise_side_valid_q[2];
      noise_beat_last_q  <= noise_side_last_q[2];
      noise_beat_first_q <= noise_side_first_q[2];
      if (noise_beat_valid_q) begin
        noise_acc_q <= (noise_beat_first_q ? '0 : noise_acc_q) + noise_beat_q;
      end
      noise_done_q <= noise_beat_valid_q && noise_beat_last_q;

      // Mantissa of the sum, then the scale
      noise_norm_q <= noise_done_q;
      if (noise_done_q) begin
        logic [SHIFT_W-1:0] msb;
        msb = '0;
        for (int unsigned i = 0; i < NOISE_ACC_W; i++) begin
          if (noise_acc_q[i]) msb = SHIFT_W'(i);
        end
        noise_exp_q <= (msb > SHIFT_W'(NORM_W - 1)) ? msb - SHIFT_W'(NORM_W - 1) : '0;
        noise_mant_q <= NORM_W'(noise_acc_q >> ((msb > SHIFT_W'(NORM_W - 1)) ? msb - SHIFT_W'(NORM_W - 1) : SHIFT_W'(0)));
      end
      noise_prod_q_valid <= noise_norm_q;
      if (noise_norm_q) begin
        noise_prod_q     <= noise_mant_q * SCALE_W'(NOISE_SCALE);
        noise_prod_exp_q <= noise_exp_q;
      end
      if (noise_prod_q_valid) begin
        noise_var_q <= noise_float(noise_prod_q, noise_prod_exp_q);
      end
    end
  end

  // Variance as mant x 2^exp (11-bit mantissa, 5-bit exponent) in squared
  // mantissa units of the CE symbol. The scale already holds the 2^6 of the
  // dropped bits, so the product carries 2^(exp - 16).
  function automatic logic [NOISE_VAR_W-1:0] noise_float(input logic [PROD_W-1:0] product,
                                                         input logic [SHIFT_W-1:0] exp_in);
    int unsigned msb;
    int          exp_out;
    int unsigned shift;
    msb = 0;
    for (int unsigned i = 0; i < PROD_W; i++) begin
      if (product[i]) msb = i;
    end
    shift   = (msb > NOISE_MANT_W - 1) ? msb - (NOISE_MANT_W - 1) : 0;
    exp_out = int'(exp_in) - SCALE_FRAC + int'(shift);
    if (exp_out < 0) begin
      shift   = shift + unsigned'(-exp_out);
      exp_out = 0;
    end
    if (exp_out > (1 << NOISE_EXP_W) - 1) return '1;
    return {NOISE_EXP_W'(exp_out), NOISE_MANT_W'(product >> shift)};
  endfunction

  assign noise_var = noise_var_q;

  logic unused_side;
  assign unused_side = ^{smooth_side.active, smooth_side.k, smooth_side.pilot};

endmodule
