// ============================================================================
// amr_est_post.sv : estimate sequence and shared arithmetic
// ============================================================================

module amr_est_post
  import amr_pkg::*;
  import amr_est_table_pkg::*;
#(
    parameter int unsigned RHO_SUM_W = 26,
    parameter int unsigned ACC_W = 32,
    parameter int unsigned WIDE_W = 43,
    parameter int unsigned GROUP_SUM_W = 40,
    parameter int unsigned COUNT_W = 10
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        flush,
    input  cfg_est_t                                                    cfg,
    input  logic signed [COARSE_W-1:0]                                  capture_coarse,
    input  logic                                                        capture_lower_half,
    input  logic signed [  RATE_W-1:0]                                  capture_rate,
    input  logic                                                        capture_post_flagged,
    input  logic                                                        bins_post_overflow,
    input  logic                                                        edge_check_branch,
    input  logic        [         1:0]                                  lane_post_done,
    input  logic signed [         1:0][ RHO_SUM_W-1:0]                  lane_post_rho_re,
    input  logic signed [         1:0][ RHO_SUM_W-1:0]                  lane_post_rho_im,
    input  logic        [         1:0][     ACC_W-1:0]                  lane_post_rho_power,
    input  logic signed [         1:0][    WIDE_W-1:0]                  lane_post_moose_re,
    input  logic signed [         1:0][    WIDE_W-1:0]                  lane_post_moose_im,
    input  logic        [         1:0][    WIDE_W-1:0]                  lane_post_power,
    input  logic        [         1:0][EST_GROUPS-1:0][GROUP_SUM_W-1:0] lane_post_group_power,
    input  logic signed [         1:0][EST_GROUPS-1:0][GROUP_SUM_W-1:0] lane_post_group_moose_re,
    input  logic signed [         1:0][EST_GROUPS-1:0][GROUP_SUM_W-1:0] lane_post_group_moose_im,
    input  logic        [         1:0][   COUNT_W-1:0]                  lane_post_count,
    output logic                                                        post_valid,
    output est_result_t                                                 post_result
);

  // ==========================================================================
  // Parameters and formats
  // ==========================================================================

  // Working values are Q2.14, products Q4.28.
  localparam int unsigned VAL_W = 16;
  localparam int unsigned UNIT_IN_W = 32;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned FRAC = 14;
  localparam int unsigned PROD_W = 33;
  localparam int unsigned MANT_W = 18;
  localparam int unsigned ROOT_W = 16;
  localparam int unsigned CORDIC_W = 18;
  localparam int unsigned ANG_W = 16;
  localparam int unsigned MOOSE_W = WIDE_W + 1;
  localparam int unsigned POWER_SUM_W = ACC_W + 1;
  localparam int unsigned EPS16_W = 24;
  localparam int unsigned PASSES = 4;
  localparam int unsigned MIN_TONES = 64;
  localparam logic signed [VAL_W-1:0] VAL_MAX = VAL_W'((1 << (VAL_W - 1)) - 1);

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

  always_ff @(posedge clk) begin
    for (int index = 0; index < 4; index++) begin
      prod_q[index] <= op_a_q[index] * op_b_q[index];
    end
  end

  // ==========================================================================
  // Square root, reciprocal and arctangent
  // ==========================================================================

  logic                        recip_go_q;
  logic        [UNIT_IN_W-1:0] recip_x_q;
  logic                        recip_valid;
  logic        [   MANT_W-1:0] recip_mant;
  logic        [  SHIFT_W-1:0] recip_shift;
  logic        [    VAL_W-1:0] recip_mant16;
  logic                        sqrt_go_q;
  logic        [UNIT_IN_W-1:0] sqrt_x_q;
  logic                        sqrt_valid;
  logic        [   ROOT_W-1:0] sqrt_root;
  logic                        cordic_go_q;
  logic signed [ CORDIC_W-1:0] cordic_x_q;
  logic signed [ CORDIC_W-1:0] cordic_y_q;
  logic                        cordic_valid;
  logic        [   CORDIC_W:0] cordic_mag;
  logic signed [    ANG_W-1:0] cordic_angle;

  amr_recip #(
      .IN_W (UNIT_IN_W),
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
      .IN_W(UNIT_IN_W)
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

  state_e                          state_q;
  logic        [              1:0] pass_q;
  logic signed [      RHO_SUM_W:0] sum_rho_re_q;
  logic signed [      RHO_SUM_W:0] sum_rho_im_q;
  logic        [  POWER_SUM_W-1:0] sum_rho_power_q;
  logic signed [      MOOSE_W-1:0] sum_moose_re_q;
  logic signed [      MOOSE_W-1:0] sum_moose_im_q;
  logic        [      MOOSE_W-1:0] sum_power_q;
  logic        [        COUNT_W:0] count_q;
  logic        [      SHIFT_W-1:0] moose_shift_q;
  logic        [        VAL_W-1:0] mant_q;
  logic        [      SHIFT_W-1:0] shift_q;
  logic signed [        VAL_W-1:0] rho_re_q;
  logic signed [        VAL_W-1:0] rho_im_q;
  logic signed [        VAL_W-1:0] cross_q;
  logic        [         PROD_W:0] rho0_power_q;
  logic signed [        VAL_W-1:0] beta_re_q;
  logic signed [        VAL_W-1:0] beta_im_q;
  logic signed [        VAL_W-1:0] alpha_re_q;
  logic signed [        VAL_W-1:0] alpha_im_q;
  logic signed [        VAL_W-1:0] coef_num_q      [4];
  logic signed [       PROD_W+1:0] det_q;
  logic        [         PROD_W:0] beta_power_q;
  logic signed [       COEF_W-1:0] coef_q          [4];
  logic                            offset_ready;
  logic signed [        ANG_W-1:0] offset_frac16;
  logic signed [      EPS16_W-1:0] offset_hat16;
  logic signed [      EPS16_W-1:0] coarse16;
  logic        [      MOOSE_W-2:0] moose_level;
  logic        [      SHIFT_W-1:0] moose_msb;
  logic        [        COUNT_W:0] count_sum;
  logic                            noise_ready;
  logic        [NOISE_RATIO_W-1:0] noise_ratio;

  assign count_sum = (COUNT_W + 1)'(lane_post_count[0]) + (COUNT_W + 1)'(lane_post_count[1]);

  // One's complement stands in for the magnitude when finding the leading one.
  always_comb begin
    moose_level = (sum_moose_re_q[MOOSE_W-1] ? ~sum_moose_re_q[MOOSE_W-2:0] : sum_moose_re_q[MOOSE_W-2:0])
                | (sum_moose_im_q[MOOSE_W-1] ? ~sum_moose_im_q[MOOSE_W-2:0] : sum_moose_im_q[MOOSE_W-2:0]);
    moose_msb = '0;
    for (int bit_index = 0; bit_index < MOOSE_W - 1; bit_index++) begin
      if (moose_level[bit_index]) begin
        moose_msb = SHIFT_W'(bit_index);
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
          if (offset_ready && noise_ready) begin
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
      sum_power_q <= MOOSE_W'(lane_post_power[0]) + MOOSE_W'(lane_post_power[1]);
      count_q <= count_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_PREP) begin
      moose_shift_q <= moose_msb > SHIFT_W'(CORDIC_W - 2) ? moose_msb - SHIFT_W'(CORDIC_W - 2) : '0;
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      S_PREP:      recip_x_q <= count_q == '0 ? UNIT_IN_W'(1) : UNIT_IN_W'(count_q);
      S_SQRT_WAIT: recip_x_q <= sqrt_root == '0 ? UNIT_IN_W'(1) : UNIT_IN_W'(sqrt_root);
      S_D_E:       recip_x_q <= det_q > 0 ? UNIT_IN_W'(det_q) : UNIT_IN_W'(1);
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

  amr_est_passes #(
      .VAL_W    (VAL_W),
      .FRAC     (FRAC),
      .PROD_W   (PROD_W),
      .ROOT_IN_W(UNIT_IN_W),
      .SHIFT_W  (SHIFT_W)
  ) u_passes (
      .clk                   (clk),
      .post_passes_mean      (state_q == S_MEAN_C),
      .post_passes_square    (state_q == S_PASS_C),
      .post_passes_first     (pass_q == '0),
      .post_passes_root_valid(state_q == S_SQRT_WAIT && sqrt_valid),
      .post_passes_root      (sqrt_root),
      .post_passes_imag_shift(state_q == S_IMAG_C),
      .post_passes_imag      (state_q == S_IMAG_D),
      .post_passes_beta_sum  (state_q == S_BETA_C),
      .post_passes_beta      (state_q == S_BETA_D),
      .post_passes_product   (prod_q),
      .post_passes_shift     (shift_q),
      .passes_post_rho_re    (rho_re_q),
      .passes_post_rho_im    (rho_im_q),
      .passes_post_cross     (cross_q),
      .passes_post_root_x    (sqrt_x_q),
      .passes_post_rho0_power(rho0_power_q),
      .passes_beta_re        (beta_re_q),
      .passes_beta_im        (beta_im_q),
      .passes_alpha_re       (alpha_re_q),
      .passes_alpha_im       (alpha_im_q)
  );

  // ==========================================================================
  // Determinant and coefficients
  // ==========================================================================

  amr_est_coef #(
      .VAL_W  (VAL_W),
      .PROD_W (PROD_W),
      .SHIFT_W(SHIFT_W)
  ) u_coef (
      .clk                 (clk),
      .post_coef_terms     (state_q == S_D_C),
      .post_coef_det       (state_q == S_D_D),
      .post_coef_scale     (state_q == S_COEF_C),
      .post_coef_round     (state_q == S_COEF_D),
      .post_coef_product   (prod_q),
      .post_coef_shift     (shift_q),
      .passes_alpha_re     (alpha_re_q),
      .passes_alpha_im     (alpha_im_q),
      .passes_beta_re      (beta_re_q),
      .passes_beta_im      (beta_im_q),
      .coef_post_num       (coef_num_q),
      .coef_post_det       (det_q),
      .coef_post_beta_power(beta_power_q),
      .coef_post_value     (coef_q)
  );

  // ==========================================================================
  // Noise ratio
  // ==========================================================================

  amr_est_noise #(
      .SUM_W      (MOOSE_W),
      .GROUP_SUM_W(GROUP_SUM_W)
  ) u_noise (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .flush                   (flush),
      .post_noise_start        (state_q == S_PREP),
      .post_noise_power        (sum_power_q),
      .lane_post_group_power   (lane_post_group_power),
      .lane_post_group_moose_re(lane_post_group_moose_re),
      .lane_post_group_moose_im(lane_post_group_moose_im),
      .noise_post_ready        (noise_ready),
      .noise_post_ratio        (noise_ratio)
  );

  // ==========================================================================
  // Offset and checks
  // ==========================================================================

  logic signed [EPS_W-1:0] eps_hat_round;
  logic signed [EPS_W-1:0] eps_frac_round;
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
      .edge_check_branch      (edge_check_branch),
      .check_post_reject      (reject)
  );

  // ==========================================================================
  // Result
  // ==========================================================================

  logic post_unused;

  assign post_unused    = ^cordic_mag;
  assign eps_hat_round  = EPS_W'((offset_hat16 + EPS16_W'(8)) >>> 4);
  assign eps_frac_round = EPS_W'((EPS16_W'(offset_frac16) + EPS16_W'(8)) >>> 4);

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
      post_result.noise_ratio  <= noise_ratio;
      post_result.reject       <= reject;
    end
  end

endmodule
