// ============================================================================
// amr_est_post.sv : mean ratio, fixed-point passes, coefficients, checks
// ============================================================================

module amr_est_post
  import amr_pkg::*;
#(
    parameter int unsigned RHO_SUM_W = 26,
    parameter int unsigned ACC_W = 32,
    parameter int unsigned COUNT_W = 10
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      flush,
    input  cfg_est_t                                  cfg,
    input  logic signed [COARSE_W-1:0]                capture_coarse,
    input  logic                                      capture_lower_half,
    input  logic signed [  RATE_W-1:0]                capture_rate,
    input  logic                                      capture_post_flagged,
    input  logic                                      bins_post_overflow,
    input  logic        [         1:0]                lane_post_done,
    input  logic signed [         1:0][RHO_SUM_W-1:0] lane_post_rho_re,
    input  logic signed [         1:0][RHO_SUM_W-1:0] lane_post_rho_im,
    input  logic        [         1:0][    ACC_W-1:0] lane_post_rho_power,
    input  logic signed [         1:0][    ACC_W-1:0] lane_post_moose_re,
    input  logic signed [         1:0][    ACC_W-1:0] lane_post_moose_im,
    input  logic        [         1:0][  COUNT_W-1:0] lane_post_count,
    output logic                                      post_valid,
    output est_result_t                               post_result
);

  // ==========================================================================
  // Parameters and formats
  // ==========================================================================

  // Working values are Q2.14, products Q4.28.
  localparam int unsigned VAL_W = 16;
  localparam int unsigned FRAC = 14;
  localparam int unsigned PROD_W = 33;
  localparam int unsigned MANT_W = 18;
  localparam int unsigned ROOT_W = 16;
  localparam int unsigned CORDIC_W = 18;
  localparam int unsigned ANG_W = 16;
  localparam int unsigned MOOSE_W = ACC_W + 1;
  localparam int unsigned POWER_SUM_W = ACC_W + 1;
  localparam int unsigned EPS16_W = 24;
  localparam int unsigned PASSES = 4;
  localparam int unsigned MIN_TONES = 64;
  localparam logic signed [VAL_W-1:0] VAL_MAX = VAL_W'((1 << (VAL_W - 1)) - 1);
  localparam logic signed [COEF_W-1:0] COEF_MAX = COEF_W'((1 << (COEF_W - 1)) - 1);

  typedef enum logic [5:0] {
    S_IDLE,
    S_SUM,
    S_PREP,
    S_CORDIC,
    S_N_WAIT,
    S_MEAN_A,
    S_MEAN_B,
    S_MEAN_C,
    S_PASS_A,
    S_PASS_B,
    S_PASS_C,
    S_SQRT_WAIT,
    S_SRCP_WAIT,
    S_IMAG_A,
    S_IMAG_B,
    S_IMAG_C,
    S_IMAG_D,
    S_BETA_A,
    S_BETA_B,
    S_BETA_C,
    S_BETA_D,
    S_D_A,
    S_D_B,
    S_D_C,
    S_D_D,
    S_D_E,
    S_DRCP_WAIT,
    S_COEF_A,
    S_COEF_B,
    S_COEF_C,
    S_COEF_D,
    S_EPS_A,
    S_EPS_B,
    S_EPS_C,
    S_CHECK,
    S_DONE
  } state_e;

  // Round a product right by the given amount and saturate to 16 bits
  function automatic logic signed [VAL_W-1:0] round_sat(input logic signed [PROD_W-1:0] value,
                                                        input logic [5:0] shift);
    logic signed [PROD_W:0] scaled;
    if (shift == 0) begin
      scaled = (PROD_W + 1)'(value);
    end else begin
      scaled = ((PROD_W + 1)'(value >>> (shift - 1'b1)) + (PROD_W + 1)'(1)) >>> 1;
    end
    if (scaled > (PROD_W + 1)'(VAL_MAX)) begin
      return VAL_MAX;
    end else if (scaled < -(PROD_W + 1)'(VAL_MAX)) begin
      return -VAL_MAX;
    end
    return VAL_W'(scaled);
  endfunction

  function automatic logic signed [VAL_W-1:0] sat_val(input logic signed [VAL_W+1:0] value);
    if (value > (VAL_W + 2)'(VAL_MAX)) begin
      return VAL_MAX;
    end else if (value < -(VAL_W + 2)'(VAL_MAX)) begin
      return -VAL_MAX;
    end
    return VAL_W'(value);
  endfunction

  function automatic logic signed [VAL_W-1:0] sat_sum(input logic signed [RHO_SUM_W:0] value);
    if (value > (RHO_SUM_W + 1)'(VAL_MAX)) begin
      return VAL_MAX;
    end else if (value < -(RHO_SUM_W + 1)'(VAL_MAX)) begin
      return -VAL_MAX;
    end
    return VAL_W'(value);
  endfunction

  // ==========================================================================
  // Shared multipliers
  // ==========================================================================

  // Operands are loaded in one state and the products are read two states
  // later, so each multiply has a stage of its own.
  logic signed [VAL_W-1:0]  op_a_q [4];
  logic signed [VAL_W:0]    op_b_q [4];
  logic signed [PROD_W-1:0] prod_q [4];
  logic signed [PROD_W-1:0] scaled_q [4];
  logic signed [PROD_W-1:0] imag_scaled_q;

  always_ff @(posedge clk) begin
    for (int index = 0; index < 4; index++) begin
      prod_q[index] <= op_a_q[index] * op_b_q[index];
    end
  end

  // ==========================================================================
  // Square root, reciprocal and arctangent
  // ==========================================================================

  logic                       recip_go_q;
  logic        [        31:0] recip_x_q;
  logic                       recip_valid;
  logic        [  MANT_W-1:0] recip_mant;
  logic        [         5:0] recip_shift;
  logic        [   VAL_W-1:0] recip_mant16;
  logic                       sqrt_go_q;
  logic        [        31:0] sqrt_x_q;
  logic                       sqrt_valid;
  logic        [  ROOT_W-1:0] sqrt_root;
  logic                       cordic_go_q;
  logic signed [CORDIC_W-1:0] cordic_x_q;
  logic signed [CORDIC_W-1:0] cordic_y_q;
  logic                       cordic_valid;
  logic        [  CORDIC_W:0] cordic_mag;
  logic signed [   ANG_W-1:0] cordic_angle;

  amr_recip #(
      .IN_W (32),
      .OUT_W(MANT_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_go_q),
      .in_x     (recip_x_q),
      .out_valid(recip_valid),
      .out_mant (recip_mant),
      .out_shift(recip_shift)
  );

  amr_sqrt #(
      .IN_W(32)
  ) u_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sqrt_go_q),
      .in_x     (sqrt_x_q),
      .out_valid(sqrt_valid),
      .out_root (sqrt_root)
  );

  amr_cordic_vec #(
      .IN_W (CORDIC_W),
      .ANG_W(ANG_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cordic_go_q),
      .in_x     (cordic_x_q),
      .in_y     (cordic_y_q),
      .out_valid(cordic_valid),
      .out_mag  (cordic_mag),
      .out_angle(cordic_angle)
  );

  // The mantissa lies in (2^16, 2^17], so two bits off leaves 16 bits.
  assign recip_mant16 = VAL_W'((recip_mant + MANT_W'(2)) >> 2);

  // ==========================================================================
  // State
  // ==========================================================================

  state_e                        state_q;
  logic        [            1:0] pass_q;
  logic signed [    RHO_SUM_W:0] sum_rho_re_q;
  logic signed [    RHO_SUM_W:0] sum_rho_im_q;
  logic        [POWER_SUM_W-1:0] sum_rho_power_q;
  logic signed [    MOOSE_W-1:0] sum_moose_re_q;
  logic signed [    MOOSE_W-1:0] sum_moose_im_q;
  logic        [      COUNT_W:0] count_q;
  logic        [            5:0] moose_shift_q;
  logic        [      VAL_W-1:0] mant_q;
  logic        [            5:0] shift_q;
  logic signed [      VAL_W-1:0] rho_re_q;
  logic signed [      VAL_W-1:0] rho_im_q;
  logic signed [      VAL_W-1:0] beta_re_q;
  logic signed [      VAL_W-1:0] beta_im_q;
  logic signed [      VAL_W-1:0] alpha_re_q;
  logic signed [      VAL_W-1:0] alpha_im_q;
  logic signed [      VAL_W-1:0] cross_q;
  logic signed [       PROD_W:0] acc_re_q;
  logic signed [       PROD_W:0] acc_im_q;
  logic        [       PROD_W:0] rho0_power_q;
  logic        [       PROD_W:0] beta_power_q;
  logic signed [     PROD_W+1:0] det_q;
  logic signed [      VAL_W-1:0] coef_num_q      [4];
  logic signed [     COEF_W-1:0] coef_q          [4];
  logic                          offset_ready;
  logic signed [      ANG_W-1:0] offset_frac16;
  logic signed [    EPS16_W-1:0] offset_hat16;
  logic signed [    EPS16_W-1:0] coarse16;
  logic        [    MOOSE_W-2:0] moose_level;
  logic        [            5:0] moose_msb;
  logic        [      COUNT_W:0] count_sum;

  assign count_sum = (COUNT_W + 1)'(lane_post_count[0]) + (COUNT_W + 1)'(lane_post_count[1]);

  // One's complement stands in for the magnitude when finding the leading one.
  always_comb begin
    moose_level = (sum_moose_re_q[MOOSE_W-1] ? ~sum_moose_re_q[MOOSE_W-2:0] : sum_moose_re_q[MOOSE_W-2:0])
                | (sum_moose_im_q[MOOSE_W-1] ? ~sum_moose_im_q[MOOSE_W-2:0] : sum_moose_im_q[MOOSE_W-2:0]);
    moose_msb = '0;
    for (int bit_index = 0; bit_index < MOOSE_W - 1; bit_index++) begin
      if (moose_level[bit_index]) begin
        moose_msb = 6'(bit_index);
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // The square root, reciprocal and arctangent are not flushed. Results of
  // an abandoned pair leave them within 21 cycles of the flush, while the
  // sequence waits in S_IDLE for the lanes of the next pair.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= S_IDLE;
      pass_q      <= '0;
      recip_go_q  <= 1'b0;
      sqrt_go_q   <= 1'b0;
      cordic_go_q <= 1'b0;
      post_valid  <= 1'b0;
    end else if (flush) begin
      state_q     <= S_IDLE;
      pass_q      <= '0;
      recip_go_q  <= 1'b0;
      sqrt_go_q   <= 1'b0;
      cordic_go_q <= 1'b0;
      post_valid  <= 1'b0;
    end else begin
      recip_go_q  <= 1'b0;
      sqrt_go_q   <= 1'b0;
      cordic_go_q <= 1'b0;
      post_valid  <= 1'b0;
      case (state_q)
        S_IDLE: begin
          if (&lane_post_done) begin
            state_q <= S_SUM;
          end
        end
        S_SUM:    state_q <= S_PREP;
        S_PREP: begin
          recip_go_q <= 1'b1;
          state_q    <= S_CORDIC;
        end
        S_CORDIC: begin
          cordic_go_q <= 1'b1;
          state_q     <= S_N_WAIT;
        end
        S_N_WAIT: begin
          if (recip_valid) begin
            state_q <= S_MEAN_A;
          end
        end
        S_MEAN_A: state_q <= S_MEAN_B;
        S_MEAN_B: state_q <= S_MEAN_C;
        S_MEAN_C: state_q <= S_PASS_A;
        S_PASS_A: state_q <= S_PASS_B;
        S_PASS_B: state_q <= S_PASS_C;
        S_PASS_C: begin
          sqrt_go_q <= 1'b1;
          state_q   <= S_SQRT_WAIT;
        end
        S_SQRT_WAIT: begin
          if (sqrt_valid) begin
            recip_go_q <= 1'b1;
            state_q    <= S_SRCP_WAIT;
          end
        end
        S_SRCP_WAIT: begin
          if (recip_valid) begin
            state_q <= S_IMAG_A;
          end
        end
        S_IMAG_A: state_q <= S_IMAG_B;
        S_IMAG_B: state_q <= S_IMAG_C;
        S_IMAG_C: state_q <= S_IMAG_D;
        S_IMAG_D: state_q <= S_BETA_A;
        S_BETA_A: state_q <= S_BETA_B;
        S_BETA_B: state_q <= S_BETA_C;
        S_BETA_C: state_q <= S_BETA_D;
        S_BETA_D: begin
          pass_q  <= pass_q + 1'b1;
          state_q <= pass_q == 2'(PASSES - 1) ? S_D_A : S_PASS_A;
        end
        S_D_A:    state_q <= S_D_B;
        S_D_B:    state_q <= S_D_C;
        S_D_C:    state_q <= S_D_D;
        S_D_D:    state_q <= S_D_E;
        S_D_E: begin
          recip_go_q <= 1'b1;
          state_q    <= S_DRCP_WAIT;
        end
        S_DRCP_WAIT: begin
          if (recip_valid) begin
            state_q <= S_COEF_A;
          end
        end
        S_COEF_A: state_q <= S_COEF_B;
        S_COEF_B: state_q <= S_COEF_C;
        S_COEF_C: state_q <= S_COEF_D;
        S_COEF_D: begin
          if (offset_ready) begin
            state_q <= S_EPS_A;
          end
        end
        S_EPS_A:  state_q <= S_EPS_B;
        S_EPS_B:  state_q <= S_EPS_C;
        S_EPS_C:  state_q <= S_CHECK;
        S_CHECK: begin
          post_valid <= 1'b1;
          state_q    <= S_DONE;
        end
        default:  state_q <= S_DONE;
      endcase
    end
  end

  // ==========================================================================
  // Sums and launches
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (state_q == S_SUM) begin
      sum_rho_re_q <= (RHO_SUM_W + 1)'($signed(
          lane_post_rho_re[0]
      )) + (RHO_SUM_W + 1)'($signed(
          lane_post_rho_re[1]
      ));
      sum_rho_im_q <= (RHO_SUM_W + 1)'($signed(
          lane_post_rho_im[0]
      )) + (RHO_SUM_W + 1)'($signed(
          lane_post_rho_im[1]
      ));
      sum_rho_power_q <= POWER_SUM_W'(lane_post_rho_power[0]) + POWER_SUM_W'(lane_post_rho_power[1]);
      sum_moose_re_q <= MOOSE_W'($signed(
          lane_post_moose_re[0]
      )) + MOOSE_W'($signed(
          lane_post_moose_re[1]
      ));
      sum_moose_im_q <= MOOSE_W'($signed(
          lane_post_moose_im[0]
      )) + MOOSE_W'($signed(
          lane_post_moose_im[1]
      ));
      count_q <= count_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_PREP) begin
      moose_shift_q <= moose_msb > 6'(CORDIC_W - 2) ? moose_msb - 6'(CORDIC_W - 2) : '0;
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      S_PREP:      recip_x_q <= count_q == '0 ? 32'd1 : 32'(count_q);
      S_SQRT_WAIT: recip_x_q <= sqrt_root == '0 ? 32'd1 : 32'(sqrt_root);
      S_D_E:       recip_x_q <= det_q > 0 ? 32'(det_q) : 32'd1;
      default:     recip_x_q <= recip_x_q;
    endcase
  end

  always_ff @(posedge clk) begin
    if (state_q == S_CORDIC) begin
      cordic_x_q <= CORDIC_W'(sum_moose_re_q >>> moose_shift_q);
      cordic_y_q <= CORDIC_W'(sum_moose_im_q >>> moose_shift_q);
    end
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      mant_q  <= recip_mant16;
      shift_q <= recip_shift;
    end
  end

  // ==========================================================================
  // Operands
  // ==========================================================================

  always_ff @(posedge clk) begin
    case (state_q)
      // Sum over tones times 1/n, the sum first scaled by 2^-shift
      S_MEAN_A: begin
        op_a_q[0] <= sat_sum(sum_rho_re_q >>> shift_q);
        op_a_q[1] <= sat_sum(sum_rho_im_q >>> shift_q);
        op_a_q[2] <= '0;
        op_a_q[3] <= '0;
        for (int index = 0; index < 4; index++) begin
          op_b_q[index] <= $signed({1'b0, mant_q});
        end
      end
      // Im^2 beta and Re beta Im beta
      S_PASS_A: begin
        op_a_q[0] <= beta_im_q;
        op_b_q[0] <= (VAL_W + 1)'(beta_im_q);
        op_a_q[1] <= beta_re_q;
        op_b_q[1] <= (VAL_W + 1)'(beta_im_q);
        op_a_q[2] <= rho_re_q;
        op_b_q[2] <= (VAL_W + 1)'(rho_re_q);
        op_a_q[3] <= rho_im_q;
        op_b_q[3] <= (VAL_W + 1)'(rho_im_q);
      end
      S_IMAG_A: begin
        op_a_q[0] <= cross_q;
        op_b_q[0] <= $signed({1'b0, mant_q});
      end
      // rho alpha*
      S_BETA_A: begin
        op_a_q[0] <= rho_re_q;
        op_b_q[0] <= (VAL_W + 1)'(alpha_re_q);
        op_a_q[1] <= rho_im_q;
        op_b_q[1] <= (VAL_W + 1)'(alpha_im_q);
        op_a_q[2] <= rho_im_q;
        op_b_q[2] <= (VAL_W + 1)'(alpha_re_q);
        op_a_q[3] <= rho_re_q;
        op_b_q[3] <= (VAL_W + 1)'(alpha_im_q);
      end
      S_D_A: begin
        op_a_q[0] <= alpha_re_q;
        op_b_q[0] <= (VAL_W + 1)'(alpha_re_q);
        op_a_q[1] <= alpha_im_q;
        op_b_q[1] <= (VAL_W + 1)'(alpha_im_q);
        op_a_q[2] <= beta_re_q;
        op_b_q[2] <= (VAL_W + 1)'(beta_re_q);
        op_a_q[3] <= beta_im_q;
        op_b_q[3] <= (VAL_W + 1)'(beta_im_q);
      end
      S_COEF_A: begin
        for (int index = 0; index < 4; index++) begin
          op_a_q[index] <= coef_num_q[index];
          op_b_q[index] <= $signed({1'b0, mant_q});
        end
      end
      default: begin
        for (int index = 0; index < 4; index++) begin
          op_a_q[index] <= op_a_q[index];
          op_b_q[index] <= op_b_q[index];
        end
      end
    endcase
  end

  // ==========================================================================
  // Mean ratio and passes
  // ==========================================================================

  always_ff @(posedge clk) begin
    case (state_q)
      S_MEAN_C: begin
        rho_re_q  <= round_sat(prod_q[0], 6'(15));
        rho_im_q  <= round_sat(prod_q[1], 6'(15));
        beta_re_q <= round_sat(prod_q[0], 6'(15));
        beta_im_q <= round_sat(prod_q[1], 6'(15));
      end
      S_PASS_C: begin
        sqrt_x_q <= prod_q[0] >= (PROD_W'(1) <<< (2 * FRAC)) ? 32'd0
                                                              : 32'((PROD_W'(1) <<< (2 * FRAC)) - prod_q[0]);
        cross_q <= round_sat(prod_q[1], 6'(FRAC));
        if (pass_q == '0) begin
          rho0_power_q <= (PROD_W + 1)'(prod_q[2]) + (PROD_W + 1)'(prod_q[3]);
        end
      end
      S_SQRT_WAIT: begin
        if (sqrt_valid) begin
          alpha_re_q <= sqrt_root;
        end
      end
      // alpha_im = -Re beta Im beta / sqrt(1 - Im^2 beta); 1/root = mant 2^-(16 + shift) in Q.14
      S_IMAG_C: begin
        imag_scaled_q <= prod_q[0] >>> shift_q;
      end
      S_IMAG_D: begin
        alpha_im_q <= -round_sat(imag_scaled_q, 6'd1);
      end
      S_BETA_C: begin
        acc_re_q <= (PROD_W + 1)'(prod_q[0]) + (PROD_W + 1)'(prod_q[1]);
        acc_im_q <= (PROD_W + 1)'(prod_q[2]) - (PROD_W + 1)'(prod_q[3]);
      end
      S_BETA_D: begin
        beta_re_q <= round_sat(PROD_W'(acc_re_q >>> 1), 6'(FRAC - 1));
        beta_im_q <= round_sat(PROD_W'(acc_im_q >>> 1), 6'(FRAC - 1));
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Determinant and coefficients
  // ==========================================================================

  logic [PROD_W:0] alpha_power_q;

  always_ff @(posedge clk) begin
    case (state_q)
      S_D_C: begin
        alpha_power_q <= (PROD_W + 1)'($unsigned(prod_q[0])) + (PROD_W + 1)'($unsigned(prod_q[1]));
        beta_power_q  <= (PROD_W + 1)'($unsigned(prod_q[2])) + (PROD_W + 1)'($unsigned(prod_q[3]));
        coef_num_q[0] <= sat_val((VAL_W + 2)'(alpha_re_q) - (VAL_W + 2)'(beta_re_q));
        coef_num_q[1] <= sat_val((VAL_W + 2)'(alpha_im_q) - (VAL_W + 2)'(beta_im_q));
        coef_num_q[2] <= sat_val(-(VAL_W + 2)'(alpha_im_q) - (VAL_W + 2)'(beta_im_q));
        coef_num_q[3] <= sat_val((VAL_W + 2)'(alpha_re_q) + (VAL_W + 2)'(beta_re_q));
      end
      S_D_D: begin
        det_q <= (PROD_W + 2)'(alpha_power_q) - (PROD_W + 2)'(beta_power_q);
      end
      default: begin
      end
    endcase
  end

  // c = num / D with 1/D = mant 2^(13 - shift), result in Q.14. The shift
  // and the rounding take a state each.
  function automatic logic signed [COEF_W-1:0] coef_round(input logic signed [PROD_W-1:0] value,
                                                          input logic round);
    logic signed [PROD_W:0] scaled;
    scaled = round ? ((PROD_W + 1)'(value) + (PROD_W + 1)'(1)) >>> 1 : (PROD_W + 1)'(value);
    if (scaled > (PROD_W + 1)'(COEF_MAX)) begin
      return COEF_MAX;
    end else if (scaled < -(PROD_W + 1)'(COEF_MAX)) begin
      return -COEF_MAX;
    end
    return COEF_W'(scaled);
  endfunction

  logic coef_round_q;

  always_ff @(posedge clk) begin
    case (state_q)
      S_COEF_C: begin
        for (int index = 0; index < 4; index++) begin
          scaled_q[index] <= shift_q > 6'd13 ? prod_q[index] >>> (shift_q - 6'd14) : prod_q[index];
        end
        coef_round_q <= shift_q > 6'd13;
      end
      S_COEF_D: begin
        for (int index = 0; index < 4; index++) begin
          coef_q[index] <= coef_round(scaled_q[index], coef_round_q);
        end
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Offset and checks
  // ==========================================================================

  logic signed [EPS_W-1:0] eps_hat_round;
  logic signed [EPS_W-1:0] eps_frac_round;
  logic                    post_unused;
  est_reject_t             reject;

  amr_est_offset #(
      .ANG_W  (ANG_W),
      .EPS16_W(EPS16_W)
  ) u_offset (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (flush),
      .post_offset_idle    (state_q == S_IDLE),
      .post_offset_whole   (state_q == S_EPS_A),
      .post_offset_sum     (state_q == S_EPS_B),
      .cordic_valid        (cordic_valid),
      .cordic_angle        (cordic_angle),
      .capture_coarse      (capture_coarse),
      .capture_lower_half  (capture_lower_half),
      .capture_rate        (capture_rate),
      .offset_post_ready   (offset_ready),
      .offset_post_frac16  (offset_frac16),
      .offset_post_hat16   (offset_hat16),
      .offset_post_coarse16(coarse16)
  );

  amr_est_checks #(
      .COUNT_W    (COUNT_W),
      .VAL_W      (VAL_W),
      .PROD_W     (PROD_W),
      .POWER_SUM_W(POWER_SUM_W),
      .EPS16_W    (EPS16_W),
      .MIN_TONES  (MIN_TONES)
  ) u_checks (
      .clk                    (clk),
      .cfg                    (cfg),
      .post_check_spread_unit (state_q == S_EPS_A),
      .post_check_spread_limit(state_q == S_EPS_B),
      .post_check_compare     (state_q == S_EPS_C),
      .capture_post_flagged   (capture_post_flagged),
      .bins_post_overflow     (bins_post_overflow),
      .post_check_rho0_power  (rho0_power_q),
      .post_check_count       (count_q),
      .post_check_rho_power   (sum_rho_power_q),
      .post_check_beta_im     (beta_im_q),
      .post_check_beta_power  (beta_power_q),
      .offset_check_coarse16  (coarse16),
      .offset_check_hat16     (offset_hat16),
      .check_post_reject      (reject)
  );

  // ==========================================================================
  // Result
  // ==========================================================================

  assign eps_hat_round  = EPS_W'((offset_hat16 + EPS16_W'(8)) >>> 4);
  assign eps_frac_round = EPS_W'((EPS16_W'(offset_frac16) + EPS16_W'(8)) >>> 4);
  assign post_unused    = ^{cordic_mag};

  always_ff @(posedge clk) begin
    if (state_q == S_CHECK) begin
      post_result.set.c11      <= coef_q[0];
      post_result.set.c12      <= coef_q[1];
      post_result.set.c21      <= coef_q[2];
      post_result.set.c22      <= coef_q[3];
      post_result.set.nco_step <= -(NCO_W'(offset_hat16) <<< 5);
      post_result.eps_hat      <= eps_hat_round;
      post_result.eps_frac     <= eps_frac_round;
      post_result.beta_re      <= BETA_W'(beta_re_q) <<< (BETA_FRAC - FRAC);
      post_result.beta_im      <= BETA_W'(beta_im_q) <<< (BETA_FRAC - FRAC);
      post_result.reject       <= reject;
    end
  end

endmodule
