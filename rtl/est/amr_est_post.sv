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
  logic                          eps_ready_q;
  logic signed [      ANG_W-1:0] eps_frac16_q;
  logic signed [   EPS16_W-17:0] eps_whole_q;
  logic signed [    EPS16_W-1:0] eps_hat16_q;
  logic signed [    EPS16_W-1:0] coarse16;
  logic        [    MOOSE_W-2:0] moose_level;
  logic        [            5:0] moose_msb;
  logic        [      COUNT_W:0] count_sum;

  assign coarse16  = EPS16_W'(capture_coarse) <<< (16 - COARSE_FRAC);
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
          if (eps_ready_q) begin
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
  // Offset
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eps_ready_q <= 1'b0;
    end else if (flush) begin
      eps_ready_q <= 1'b0;
    end else if (cordic_valid && state_q != S_IDLE) begin
      eps_ready_q <= 1'b1;
    end
  end

  // Sample-clock step between T1 and T2. b r / 2,304 is added to the angle
  // with b = +-280.5 + m_c. With b2 = 2b, the term in 2^-16 subcarrier is
  // b2 r22 / (9 2^15), formed as q r16 / 2^19 with q = b2 2^8 / 9 and
  // r16 = r22 / 16. The factor 7,282 / 2^16 stands in for 1/9.
  localparam int unsigned HALF_W = 12;
  localparam int unsigned Q_W = 16;
  localparam int unsigned RATE16_W = 16;
  localparam int unsigned CORR_W = 14;
  localparam int signed MEAN_BIN2 = 561;
  localparam int signed NINTH = 7282;

  logic signed [COARSE_W-COARSE_FRAC:0] coarse_whole;
  logic signed [            HALF_W-1:0] mean_bin2;
  logic signed [            HALF_W-1:0] mean_bin2_q;
  logic signed [           HALF_W+14:0] mean_scaled;
  logic signed [               Q_W-1:0] bias_factor_q;
  logic signed [            RATE_W-3:0] rate_rounded;
  logic signed [          RATE16_W-1:0] rate16_q;
  logic signed [             2*Q_W-1:0] rate_prod_q;
  logic signed [            CORR_W-1:0] rate_corr_q;

  assign coarse_whole = (COARSE_W - COARSE_FRAC + 1)'(((COARSE_W + 1)'(capture_coarse)
                        + (COARSE_W + 1)'(1 << (COARSE_FRAC - 1))) >>> COARSE_FRAC);
  assign mean_bin2 = (capture_lower_half ? -HALF_W'(MEAN_BIN2) : HALF_W'(MEAN_BIN2))
                   + (HALF_W'(coarse_whole) <<< 1);
  assign mean_scaled = (HALF_W + 15)'(mean_bin2_q) * (HALF_W + 15)'(NINTH);
  assign rate_rounded = (RATE_W - 2)'(((RATE_W + 1)'(capture_rate) + (RATE_W + 1)'(8)) >>> 4);

  always_ff @(posedge clk) begin
    mean_bin2_q   <= mean_bin2;
    bias_factor_q <= Q_W'((mean_scaled + (HALF_W + 15)'(128)) >>> 8);
    if (rate_rounded > (RATE_W - 2)'(16'sh7FFF)) begin
      rate16_q <= 16'sh7FFF;
    end else if (rate_rounded < -(RATE_W - 2)'(16'sh7FFF)) begin
      rate16_q <= -16'sh7FFF;
    end else begin
      rate16_q <= RATE16_W'(rate_rounded);
    end
    rate_prod_q <= bias_factor_q * rate16_q;
    rate_corr_q <= CORR_W'((rate_prod_q + (2 * Q_W)'(1 << 18)) >>> 19);
  end

  // The sum wraps modulo one subcarrier, which leaves eps_hat unchanged.
  always_ff @(posedge clk) begin
    if (cordic_valid) begin
      eps_frac16_q <= cordic_angle + ANG_W'(rate_corr_q);
    end
  end

  // m = round(eps_c - eps_f), eps_hat = m + eps_f, all with 16 fractional bits
  always_ff @(posedge clk) begin
    case (state_q)
      S_EPS_A: begin
        eps_whole_q <= (EPS16_W - 16)'((coarse16 - EPS16_W'(eps_frac16_q) + EPS16_W'(1 << 15)) >>> 16);
      end
      S_EPS_B: begin
        eps_hat16_q <= {eps_whole_q, 16'd0} + EPS16_W'(eps_frac16_q);
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Checks and result
  // ==========================================================================

  localparam int unsigned SPREAD_W = 24;
  localparam int unsigned LIMIT_W = SPREAD_W + COUNT_W + 1;

  logic        [SPREAD_W-1:0] spread_unit_q;
  logic        [ LIMIT_W-1:0] spread_limit_q;
  logic                       spread_fail_q;
  logic        [ EPS16_W-1:0] offset_abs_q;
  logic signed [ EPS16_W-1:0] offset_error;
  logic signed [ EPS16_W-1:0] offset_error_neg;
  logic        [   VAL_W+1:0] beta_im_abs;
  logic signed [   EPS_W-1:0] eps_hat_round;
  logic signed [   EPS_W-1:0] eps_frac_round;
  logic                       post_unused;
  est_reject_t                reject;

  assign offset_error     = coarse16 - eps_hat16_q;
  assign offset_error_neg = eps_hat16_q - coarse16;

  // Spread test: sum |rho|^2 against n (spread_max + |beta0|^2), in Q.18
  always_ff @(posedge clk) begin
    case (state_q)
      S_EPS_A: begin
        spread_unit_q <= (SPREAD_W'(cfg.spread_max) << 2) + SPREAD_W'(rho0_power_q >> 10);
      end
      S_EPS_B: begin
        spread_limit_q <= spread_unit_q * count_q;
      end
      S_EPS_C: begin
        spread_fail_q <= LIMIT_W'(sum_rho_power_q) > spread_limit_q;
        offset_abs_q  <= offset_error[EPS16_W-1] ? offset_error_neg : offset_error;
      end
      default: begin
      end
    endcase
  end

  assign beta_im_abs    = beta_im_q < 0 ? (VAL_W + 2)'(-beta_im_q) : (VAL_W + 2)'(beta_im_q);
  assign eps_hat_round  = EPS_W'((eps_hat16_q + EPS16_W'(8)) >>> 4);
  assign eps_frac_round = EPS_W'((EPS16_W'(eps_frac16_q) + EPS16_W'(8)) >>> 4);
  assign post_unused    = ^{cfg.window_enable, cfg.weak_shift, cordic_mag};

  always_comb begin
    reject.im_beta    = (beta_im_abs << 2) > (VAL_W + 2)'(cfg.im_beta_max);
    reject.image      = beta_power_q > ((PROD_W + 1)'(cfg.image_max) << 12);
    reject.spread     = spread_fail_q;
    reject.offset     = offset_abs_q > (EPS16_W'(cfg.offset_max) << 4);
    reject.flagged    = capture_post_flagged || bins_post_overflow;
    reject.weak_tones = count_q < (COUNT_W + 1)'(MIN_TONES);
  end

  always_ff @(posedge clk) begin
    if (state_q == S_CHECK) begin
      post_result.set.c11      <= coef_q[0];
      post_result.set.c12      <= coef_q[1];
      post_result.set.c21      <= coef_q[2];
      post_result.set.c22      <= coef_q[3];
      post_result.set.nco_step <= -(NCO_W'(eps_hat16_q) <<< 5);
      post_result.eps_hat      <= eps_hat_round;
      post_result.eps_frac     <= eps_frac_round;
      post_result.beta_re      <= BETA_W'(beta_re_q) <<< (BETA_FRAC - FRAC);
      post_result.beta_im      <= BETA_W'(beta_im_q) <<< (BETA_FRAC - FRAC);
      post_result.reject       <= reject;
    end
  end

endmodule
