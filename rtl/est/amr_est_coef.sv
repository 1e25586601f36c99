// ============================================================================
// amr_est_coef.sv : determinant and corrector coefficients
// ============================================================================

module amr_est_coef
  import amr_pkg::*;
#(
    parameter int unsigned VAL_W   = 16,
    parameter int unsigned PROD_W  = 33,
    parameter int unsigned SHIFT_W = 6
) (
    input  logic                      clk,
    input  logic                      post_coef_terms,
    input  logic                      post_coef_det,
    input  logic                      post_coef_scale,
    input  logic                      post_coef_round,
    input  logic signed [ PROD_W-1:0] post_coef_product   [4],
    input  logic        [SHIFT_W-1:0] post_coef_shift,
    input  logic signed [  VAL_W-1:0] passes_alpha_re,
    input  logic signed [  VAL_W-1:0] passes_alpha_im,
    input  logic signed [  VAL_W-1:0] passes_beta_re,
    input  logic signed [  VAL_W-1:0] passes_beta_im,
    output logic signed [  VAL_W-1:0] coef_post_num       [4],
    output logic signed [ PROD_W+1:0] coef_post_det,
    output logic        [   PROD_W:0] coef_post_beta_power,
    output logic signed [ COEF_W-1:0] coef_post_value     [4]
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  localparam logic signed [VAL_W-1:0] VAL_MAX = VAL_W'((1 << (VAL_W - 1)) - 1);
  localparam logic signed [COEF_W-1:0] COEF_MAX = COEF_W'((1 << (COEF_W - 1)) - 1);

  // 1/D = mant 2^(13 - shift), so a shift from 14 up needs a right shift
  // and a rounding step to bring the product to Q.14.
  localparam logic [SHIFT_W-1:0] ALIGN_SHIFT = SHIFT_W'(14);

  function automatic logic signed [VAL_W-1:0] sat_val(input logic signed [VAL_W+1:0] value);
    if (value > (VAL_W + 2)'(VAL_MAX)) begin
      return VAL_MAX;
    end else if (value < -(VAL_W + 2)'(VAL_MAX)) begin
      return -VAL_MAX;
    end
    return VAL_W'(value);
  endfunction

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

  // ==========================================================================
  // Determinant and numerators
  // ==========================================================================

  logic [PROD_W:0] alpha_power_q;

  always_ff @(posedge clk) begin
    if (post_coef_terms) begin
      alpha_power_q <= (PROD_W + 1)'($unsigned(
          post_coef_product[0]
      )) + (PROD_W + 1)'($unsigned(
          post_coef_product[1]
      ));
      coef_post_beta_power <= (PROD_W + 1)'($unsigned(
          post_coef_product[2]
      )) + (PROD_W + 1)'($unsigned(
          post_coef_product[3]
      ));
      coef_post_num[0] <= sat_val((VAL_W + 2)'(passes_alpha_re) - (VAL_W + 2)'(passes_beta_re));
      coef_post_num[1] <= sat_val((VAL_W + 2)'(passes_alpha_im) - (VAL_W + 2)'(passes_beta_im));
      coef_post_num[2] <= sat_val(-(VAL_W + 2)'(passes_alpha_im) - (VAL_W + 2)'(passes_beta_im));
      coef_post_num[3] <= sat_val((VAL_W + 2)'(passes_alpha_re) + (VAL_W + 2)'(passes_beta_re));
    end
  end

  always_ff @(posedge clk) begin
    if (post_coef_det) begin
      coef_post_det <= (PROD_W + 2)'(alpha_power_q) - (PROD_W + 2)'(coef_post_beta_power);
    end
  end

  // ==========================================================================
  // Coefficients
  // ==========================================================================

  // c = num / D, the shift and the rounding in a state each
  logic signed [PROD_W-1:0] scaled_q     [4];
  logic                     coef_round_q;

  always_ff @(posedge clk) begin
    if (post_coef_scale) begin
      for (int index = 0; index < 4; index++) begin
        scaled_q[index] <= post_coef_shift >= ALIGN_SHIFT ? post_coef_product[index] >>> (post_coef_shift - ALIGN_SHIFT)
                                                          : post_coef_product[index];
      end
      coef_round_q <= post_coef_shift >= ALIGN_SHIFT;
    end
  end

  always_ff @(posedge clk) begin
    if (post_coef_round) begin
      for (int index = 0; index < 4; index++) begin
        coef_post_value[index] <= coef_round(scaled_q[index], coef_round_q);
      end
    end
  end

endmodule
