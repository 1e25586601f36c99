// ============================================================================
// amr_est_noise.sv : noise ratio of the training pair
// ============================================================================

module amr_est_noise
  import amr_pkg::*;
#(
    parameter int unsigned SUM_W   = 44,
    parameter int unsigned MAG_W   = 19,
    parameter int unsigned SHIFT_W = 6
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            flush,
    input  logic                            post_noise_start,
    input  logic        [        SUM_W-1:0] post_noise_power,
    input  logic signed [        SUM_W-1:0] post_noise_moose_re,
    input  logic signed [        SUM_W-1:0] post_noise_moose_im,
    input  logic                            post_noise_mag_valid,
    input  logic        [        MAG_W-1:0] post_noise_mag,
    input  logic        [      SHIFT_W-1:0] post_noise_mag_shift,
    output logic                            noise_post_ready,
    output logic        [NOISE_RATIO_W-1:0] noise_post_ratio
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // P and the Moose sum C are scaled together so that P has 30 bits. Their
  // 15-bit halves are squared, and N = P^2 - 4 |C|^2 keeps the squares from
  // bit 24 up, which leaves over 10 bits of N at a ratio of 2^-20.
  localparam int unsigned NORM_W = 30;
  localparam int unsigned HALF_W = NORM_W / 2;
  localparam int unsigned PART_W = 2 * HALF_W;
  localparam int unsigned SQUARE_DROP = 24;
  localparam int unsigned SQUARE_W = 2 * NORM_W - SQUARE_DROP;
  localparam int unsigned DIFF_W = SQUARE_W + 3;
  localparam int unsigned LEAD_W = 7;
  localparam int unsigned WIDTH_W = 32;
  localparam int unsigned VAL_W = 16;
  localparam int unsigned MANT_W = 18;
  localparam int unsigned EXP_SUM_W = 9;

  localparam logic [NOISE_RATIO_W-1:0] RATIO_MAX = {
    NOISE_RATIO_EXP_W'(0), {NOISE_RATIO_MANT_W{1'b1}}
  };
  localparam int EXP_MAX = (1 << NOISE_RATIO_EXP_W) - 1;

  function automatic logic [LEAD_W-1:0] lead_one(input logic [SUM_W-1:0] value);
    logic [LEAD_W-1:0] position;
    position = '0;
    for (int unsigned i = 0; i < SUM_W; i++) begin
      if (value[i]) begin
        position = LEAD_W'(i);
      end
    end
    return position;
  endfunction

  function automatic logic [NORM_W-1:0] scale(input logic [SUM_W-1:0] value,
                                              input logic signed [LEAD_W:0] shift);
    if (shift >= 0) begin
      return NORM_W'(value >> shift);
    end
    return NORM_W'(value << (-shift));
  endfunction

  // ==========================================================================
  // Stage 1 and 2: magnitudes and scaling
  // ==========================================================================

  logic                     abs_valid_q;
  logic        [ SUM_W-1:0] power_q;
  logic        [ SUM_W-1:0] re_abs_q;
  logic        [ SUM_W-1:0] im_abs_q;
  logic        [LEAD_W-1:0] power_lead_q;
  logic                     scale_valid_q;
  logic signed [  LEAD_W:0] norm_shift_q;
  logic        [NORM_W-1:0] power_norm_q;
  logic        [NORM_W-1:0] re_norm_q;
  logic        [NORM_W-1:0] im_norm_q;
  logic signed [  LEAD_W:0] norm_shift;

  assign norm_shift = $signed({1'b0, power_lead_q}) - (LEAD_W + 1)'(NORM_W - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abs_valid_q   <= 1'b0;
      scale_valid_q <= 1'b0;
    end else if (flush) begin
      abs_valid_q   <= 1'b0;
      scale_valid_q <= 1'b0;
    end else begin
      abs_valid_q   <= post_noise_start;
      scale_valid_q <= abs_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (post_noise_start) begin
      power_q <= post_noise_power;
      re_abs_q <= post_noise_moose_re[SUM_W-1] ? SUM_W'(-post_noise_moose_re) : post_noise_moose_re;
      im_abs_q <= post_noise_moose_im[SUM_W-1] ? SUM_W'(-post_noise_moose_im) : post_noise_moose_im;
      power_lead_q <= lead_one(post_noise_power);
    end
  end

  always_ff @(posedge clk) begin
    if (abs_valid_q) begin
      norm_shift_q <= norm_shift;
      power_norm_q <= scale(power_q, norm_shift);
      re_norm_q    <= scale(re_abs_q, norm_shift);
      im_norm_q    <= scale(im_abs_q, norm_shift);
    end
  end

  // ==========================================================================
  // Squares of P, Re C and Im C, one a cycle
  // ==========================================================================

  logic        [         2:0] square_issue_q;
  logic        [  NORM_W-1:0] operand;
  logic                       part_valid_q;
  logic                       part_first_q;
  logic                       part_last_q;
  logic        [  PART_W-1:0] part_high_q;
  logic        [  PART_W+0:0] part_cross_q;
  logic        [  PART_W-1:0] part_low_q;
  logic                       square_valid_q;
  logic                       square_first_q;
  logic                       square_last_q;
  logic        [SQUARE_W-1:0] square_q;
  logic signed [  DIFF_W-1:0] diff_q;
  logic                       diff_done_q;

  always_comb begin
    unique case (1'b1)
      square_issue_q[1]: operand = re_norm_q;
      square_issue_q[2]: operand = im_norm_q;
      default:           operand = power_norm_q;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_issue_q <= '0;
      part_valid_q   <= 1'b0;
      part_first_q   <= 1'b0;
      part_last_q    <= 1'b0;
      square_valid_q <= 1'b0;
      square_first_q <= 1'b0;
      square_last_q  <= 1'b0;
      diff_done_q    <= 1'b0;
    end else if (flush || post_noise_start) begin
      square_issue_q <= '0;
      part_valid_q   <= 1'b0;
      part_first_q   <= 1'b0;
      part_last_q    <= 1'b0;
      square_valid_q <= 1'b0;
      square_first_q <= 1'b0;
      square_last_q  <= 1'b0;
      diff_done_q    <= 1'b0;
    end else begin
      square_issue_q <= {square_issue_q[1:0], scale_valid_q};
      part_valid_q   <= |square_issue_q;
      part_first_q   <= square_issue_q[0];
      part_last_q    <= square_issue_q[2];
      square_valid_q <= part_valid_q;
      square_first_q <= part_first_q;
      square_last_q  <= part_last_q;
      if (square_valid_q && square_last_q) begin
        diff_done_q <= 1'b1;
      end
    end
  end

  // x^2 = h^2 2^30 + 2 h l 2^15 + l^2, taken from bit 24
  always_ff @(posedge clk) begin
    if (|square_issue_q) begin
      part_high_q <= PART_W'(operand[NORM_W-1:HALF_W]) * PART_W'(operand[NORM_W-1:HALF_W]);
      part_cross_q <= (PART_W + 1)'(operand[NORM_W-1:HALF_W]) * (PART_W + 1)'({operand[HALF_W-1:0], 1'b0});
      part_low_q <= PART_W'(operand[HALF_W-1:0]) * PART_W'(operand[HALF_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (part_valid_q) begin
      square_q <= (SQUARE_W'(part_high_q) << (2 * HALF_W - SQUARE_DROP))
                + SQUARE_W'(part_cross_q >> (SQUARE_DROP - HALF_W))
                + SQUARE_W'(part_low_q >> SQUARE_DROP);
    end
  end

  always_ff @(posedge clk) begin
    if (square_valid_q) begin
      if (square_first_q) begin
        diff_q <= DIFF_W'(square_q);
      end else begin
        diff_q <= diff_q - (DIFF_W'(square_q) <<< 2);
      end
    end
  end

  // ==========================================================================
  // Magnitude of C from the arctangent
  // ==========================================================================

  logic               mag_ready_q;
  logic [  MAG_W-1:0] mag_q;
  logic [SHIFT_W-1:0] mag_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_ready_q <= 1'b0;
    end else if (flush || post_noise_start) begin
      mag_ready_q <= 1'b0;
    end else if (post_noise_mag_valid) begin
      mag_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (post_noise_mag_valid) begin
      mag_q       <= post_noise_mag;
      mag_shift_q <= post_noise_mag_shift;
    end
  end

  // ==========================================================================
  // Denominator W (P + W) with W = 2 |C|, and the mantissa of N
  // ==========================================================================

  // The arctangent's magnitude holds 17 significant bits, which is ample
  // here because only N needs the exact squares.
  logic                      den_go;
  logic                      den_started_q;
  logic        [        2:0] den_valid_q;
  logic signed [ LEAD_W+1:0] width_shift;
  logic        [WIDTH_W-1:0] width_q;
  logic        [  VAL_W-1:0] diff_mant_q;
  logic signed [   LEAD_W:0] diff_shift_q;
  logic                      diff_zero_q;
  logic        [  VAL_W-1:0] width16_q;
  logic        [  VAL_W-1:0] total16_q;
  logic        [2*VAL_W-1:0] den_q;
  logic        [ LEAD_W-1:0] diff_lead;
  logic        [  WIDTH_W:0] total;

  assign den_go = diff_done_q && mag_ready_q && !den_started_q;
  assign width_shift = $signed(
      {2'b0, mag_shift_q}
  ) + (LEAD_W + 2)'(1) - (LEAD_W + 2)'(norm_shift_q);
  assign diff_lead = lead_one(SUM_W'(diff_q[DIFF_W-2:0]));
  assign total = (WIDTH_W + 1)'(power_norm_q) + (WIDTH_W + 1)'(width_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      den_started_q <= 1'b0;
      den_valid_q   <= '0;
    end else if (flush || post_noise_start) begin
      den_started_q <= 1'b0;
      den_valid_q   <= '0;
    end else begin
      den_started_q <= den_started_q || den_go;
      den_valid_q   <= {den_valid_q[1:0], den_go};
    end
  end

  always_ff @(posedge clk) begin
    if (den_go) begin
      if (width_shift >= (LEAD_W + 2)'(WIDTH_W - MAG_W + 1)) begin
        width_q <= '1;
      end else if (width_shift >= 0) begin
        width_q <= WIDTH_W'(mag_q) << width_shift;
      end else begin
        width_q <= WIDTH_W'(mag_q) >> (-width_shift);
      end
      diff_zero_q <= diff_q <= 0;
      if (diff_lead >= LEAD_W'(VAL_W - 1)) begin
        diff_shift_q <= $signed({1'b0, diff_lead}) - (LEAD_W + 1)'(VAL_W - 1);
        diff_mant_q  <= VAL_W'(diff_q >>> (diff_lead - LEAD_W'(VAL_W - 1)));
      end else begin
        diff_shift_q <= $signed({1'b0, diff_lead}) - (LEAD_W + 1)'(VAL_W - 1);
        diff_mant_q  <= VAL_W'(diff_q <<< (LEAD_W'(VAL_W - 1) - diff_lead));
      end
    end
  end

  // W and P + W keep 16 bits each, W from bit 14 and P + W from bit 15.
  always_ff @(posedge clk) begin
    if (den_valid_q[0]) begin
      width16_q <= (width_q >> (NORM_W - VAL_W)) > WIDTH_W'({VAL_W{1'b1}}) ? '1 :
          VAL_W'(width_q >> (NORM_W - VAL_W));
      total16_q <= (total >> (NORM_W - VAL_W + 1)) > (WIDTH_W + 1)'({VAL_W{1'b1}}) ? '1 :
          VAL_W'(total >> (NORM_W - VAL_W + 1));
    end
  end

  always_ff @(posedge clk) begin
    if (den_valid_q[1]) begin
      den_q <= (2 * VAL_W)'(width16_q) * (2 * VAL_W)'(total16_q);
    end
  end

  // ==========================================================================
  // Quotient
  // ==========================================================================

  logic                        recip_valid;
  logic        [   MANT_W-1:0] recip_mant;
  logic        [          5:0] recip_shift;
  logic                        recip_wait_q;
  logic                        quot_valid_q;
  logic        [  2*VAL_W-1:0] quot_q;
  logic signed [EXP_SUM_W-1:0] quot_exp_q;
  logic                        quot_zero_q;
  logic                        quot_max_q;
  logic        [    VAL_W-1:0] recip_mant16;

  amr_recip #(
      .IN_W (2 * VAL_W),
      .OUT_W(MANT_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (den_valid_q[2]),
      .in_x     (den_q),
      .out_valid(recip_valid),
      .out_mant (recip_mant),
      .out_shift(recip_shift)
  );

  // The mantissa lies in (2^16, 2^17], so two bits off leaves 16 bits.
  assign recip_mant16 = VAL_W'((recip_mant + MANT_W'(2)) >> 2);

  // The reciprocal is not flushed. A result of an abandoned pair leaves it
  // within its latency, long before the next pair can start one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_wait_q <= 1'b0;
      quot_valid_q <= 1'b0;
    end else if (flush || post_noise_start) begin
      recip_wait_q <= 1'b0;
      quot_valid_q <= 1'b0;
    end else begin
      if (den_valid_q[2]) begin
        recip_wait_q <= 1'b1;
      end else if (recip_valid) begin
        recip_wait_q <= 1'b0;
      end
      quot_valid_q <= recip_valid && recip_wait_q;
    end
  end

  // q = N / (W (P + W)) = N16 x mant16 x 2^(diff_shift - recip_shift - 20)
  always_ff @(posedge clk) begin
    if (recip_valid && recip_wait_q) begin
      quot_q      <= (2 * VAL_W)'(diff_mant_q) * (2 * VAL_W)'(recip_mant16);
      quot_exp_q  <= EXP_SUM_W'(recip_shift) + EXP_SUM_W'(20) - EXP_SUM_W'(diff_shift_q);
      quot_zero_q <= diff_zero_q;
      quot_max_q  <= den_q == '0;
    end
  end

  // ==========================================================================
  // Float and result
  // ==========================================================================

  function automatic logic [NOISE_RATIO_W-1:0] ratio_float(
      input logic [2*VAL_W-1:0] value, input logic signed [EXP_SUM_W-1:0] exp_in);
    int unsigned                        msb;
    int                                 exp_out;
    logic        [NOISE_RATIO_MANT_W:0] mant;
    msb = 0;
    for (int unsigned i = 0; i < 2 * VAL_W; i++) begin
      if (value[i]) msb = i;
    end
    if (msb < NOISE_RATIO_MANT_W) begin
      mant = (NOISE_RATIO_MANT_W + 1)'(value << (NOISE_RATIO_MANT_W - 1 - msb));
    end else begin
      mant = (NOISE_RATIO_MANT_W + 1)'(((2 * VAL_W + 1)'(value) +
          ((2 * VAL_W + 1)'(1) << (msb - NOISE_RATIO_MANT_W))) >> (msb - (NOISE_RATIO_MANT_W - 1)));
    end
    if (mant[NOISE_RATIO_MANT_W]) begin
      mant = mant >> 1;
      msb  = msb + 1;
    end
    exp_out = int'(exp_in) - int'(msb);
    if (exp_out < 0) return RATIO_MAX;
    if (exp_out > EXP_MAX) begin
      if (exp_out - EXP_MAX > NOISE_RATIO_MANT_W) return '0;
      return {NOISE_RATIO_EXP_W'(EXP_MAX), NOISE_RATIO_MANT_W'(mant >> (exp_out - EXP_MAX))};
    end
    return {NOISE_RATIO_EXP_W'(exp_out), NOISE_RATIO_MANT_W'(mant)};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_post_ready <= 1'b0;
      noise_post_ratio <= '0;
    end else if (flush || post_noise_start) begin
      noise_post_ready <= 1'b0;
    end else if (quot_valid_q) begin
      noise_post_ready <= 1'b1;
      if (quot_zero_q) begin
        noise_post_ratio <= '0;
      end else if (quot_max_q) begin
        noise_post_ratio <= RATIO_MAX;
      end else begin
        noise_post_ratio <= ratio_float(quot_q, quot_exp_q);
      end
    end
  end

endmodule
