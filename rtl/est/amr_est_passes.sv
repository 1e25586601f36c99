// ============================================================================
// amr_est_passes.sv : mean ratio and the alpha and beta passes
// ============================================================================

module amr_est_passes #(
    parameter int unsigned VAL_W = 16,
    parameter int unsigned FRAC = 14,
    parameter int unsigned PROD_W = 33,
    parameter int unsigned ROOT_IN_W = 32,
    parameter int unsigned SHIFT_W = 6
) (
    input  logic                        clk,
    input  logic                        post_passes_mean,
    input  logic                        post_passes_square,
    input  logic                        post_passes_first,
    input  logic                        post_passes_root_valid,
    input  logic        [    VAL_W-1:0] post_passes_root,
    input  logic                        post_passes_imag_shift,
    input  logic                        post_passes_imag,
    input  logic                        post_passes_beta_sum,
    input  logic                        post_passes_beta,
    input  logic signed [   PROD_W-1:0] post_passes_product   [4],
    input  logic        [  SHIFT_W-1:0] post_passes_shift,
    output logic signed [    VAL_W-1:0] passes_post_rho_re,
    output logic signed [    VAL_W-1:0] passes_post_rho_im,
    output logic signed [    VAL_W-1:0] passes_post_cross,
    output logic        [ROOT_IN_W-1:0] passes_post_root_x,
    output logic        [     PROD_W:0] passes_post_rho0_power,
    output logic signed [    VAL_W-1:0] passes_beta_re,
    output logic signed [    VAL_W-1:0] passes_beta_im,
    output logic signed [    VAL_W-1:0] passes_alpha_re,
    output logic signed [    VAL_W-1:0] passes_alpha_im
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  localparam logic signed [VAL_W-1:0] VAL_MAX = VAL_W'((1 << (VAL_W - 1)) - 1);

  // The mean product is the scaled sum times a 16-bit mantissa of 1/n.
  localparam logic [SHIFT_W-1:0] MEAN_SHIFT = SHIFT_W'(15);

  // Round a product right by the given amount and saturate to 16 bits
  function automatic logic signed [VAL_W-1:0] round_sat(input logic signed [PROD_W-1:0] value,
                                                        input logic [SHIFT_W-1:0] shift);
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

  // ==========================================================================
  // Mean ratio and square root operand
  // ==========================================================================

  localparam logic signed [PROD_W-1:0] ONE_SQUARED = PROD_W'(1) <<< (2 * FRAC);

  logic signed [ VAL_W-1:0] rho_re_q;
  logic signed [ VAL_W-1:0] rho_im_q;
  logic signed [ VAL_W-1:0] beta_re_q;
  logic signed [ VAL_W-1:0] beta_im_q;
  logic signed [ VAL_W-1:0] alpha_re_q;
  logic signed [ VAL_W-1:0] alpha_im_q;
  logic signed [ VAL_W-1:0] cross_q;
  logic signed [  PROD_W:0] acc_re_q;
  logic signed [  PROD_W:0] acc_im_q;
  logic signed [PROD_W-1:0] imag_scaled_q;

  always_ff @(posedge clk) begin
    if (post_passes_mean) begin
      rho_re_q <= round_sat(post_passes_product[0], MEAN_SHIFT);
      rho_im_q <= round_sat(post_passes_product[1], MEAN_SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    if (post_passes_square) begin
      passes_post_root_x <= post_passes_product[0] >= ONE_SQUARED ? ROOT_IN_W'(0)
                                                                   : ROOT_IN_W'(ONE_SQUARED - post_passes_product[0]);
      cross_q <= round_sat(post_passes_product[1], SHIFT_W'(FRAC));
    end
  end

  // |beta_0|^2 for the image check
  always_ff @(posedge clk) begin
    if (post_passes_square && post_passes_first) begin
      passes_post_rho0_power <= (PROD_W + 1)'(post_passes_product[2]) + (PROD_W + 1)'(post_passes_product[3]);
    end
  end

  // ==========================================================================
  // Alpha
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (post_passes_root_valid) begin
      alpha_re_q <= post_passes_root;
    end
  end

  // alpha_im = -Re beta Im beta / sqrt(1 - Im^2 beta); 1/root = mant 2^-(16 + shift) in Q.14
  always_ff @(posedge clk) begin
    if (post_passes_imag_shift) begin
      imag_scaled_q <= post_passes_product[0] >>> post_passes_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (post_passes_imag) begin
      alpha_im_q <= -round_sat(imag_scaled_q, SHIFT_W'(1));
    end
  end

  // ==========================================================================
  // Beta
  // ==========================================================================

  // rho alpha*
  always_ff @(posedge clk) begin
    if (post_passes_beta_sum) begin
      acc_re_q <= (PROD_W + 1)'(post_passes_product[0]) + (PROD_W + 1)'(post_passes_product[1]);
      acc_im_q <= (PROD_W + 1)'(post_passes_product[2]) - (PROD_W + 1)'(post_passes_product[3]);
    end
  end

  // beta_0 at the mean, then rho alpha* after each pass
  always_ff @(posedge clk) begin
    if (post_passes_mean) begin
      beta_re_q <= round_sat(post_passes_product[0], MEAN_SHIFT);
      beta_im_q <= round_sat(post_passes_product[1], MEAN_SHIFT);
    end else if (post_passes_beta) begin
      beta_re_q <= round_sat(PROD_W'(acc_re_q >>> 1), 6'(FRAC - 1));
      beta_im_q <= round_sat(PROD_W'(acc_im_q >>> 1), 6'(FRAC - 1));
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign passes_post_rho_re = rho_re_q;
  assign passes_post_rho_im = rho_im_q;
  assign passes_post_cross  = cross_q;
  assign passes_beta_re     = beta_re_q;
  assign passes_beta_im     = beta_im_q;
  assign passes_alpha_re    = alpha_re_q;
  assign passes_alpha_im    = alpha_im_q;

endmodule
