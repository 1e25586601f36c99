// ============================================================================
// amr_est_offset.sv : fractional offset, rate term and total offset
// ============================================================================

module amr_est_offset
  import amr_pkg::*;
#(
    parameter int unsigned ANG_W   = 16,
    parameter int unsigned EPS16_W = 24
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       post_offset_idle,
    input  logic                       post_offset_whole,
    input  logic                       post_offset_sum,
    input  logic                       cordic_valid,
    input  logic signed [   ANG_W-1:0] cordic_angle,
    input  logic signed [COARSE_W-1:0] capture_coarse,
    input  logic                       capture_lower_half,
    input  logic signed [  RATE_W-1:0] capture_rate,
    output logic                       offset_post_ready,
    output logic signed [   ANG_W-1:0] offset_post_frac16,
    output logic signed [ EPS16_W-1:0] offset_post_hat16,
    output logic signed [ EPS16_W-1:0] offset_post_coarse16
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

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

  // ==========================================================================
  // Angle ready
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_post_ready <= 1'b0;
    end else if (flush) begin
      offset_post_ready <= 1'b0;
    end else if (cordic_valid && !post_offset_idle) begin
      offset_post_ready <= 1'b1;
    end
  end

  // ==========================================================================
  // Rate term
  // ==========================================================================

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

  // ==========================================================================
  // Fractional and total offset
  // ==========================================================================

  logic signed [EPS16_W-17:0] eps_whole_q;

  assign offset_post_coarse16 = EPS16_W'(capture_coarse) <<< (16 - COARSE_FRAC);

  // The sum wraps modulo one subcarrier, which leaves eps_hat unchanged.
  always_ff @(posedge clk) begin
    if (cordic_valid) begin
      offset_post_frac16 <= cordic_angle + ANG_W'(rate_corr_q);
    end
  end

  // m = round(eps_c - eps_f), eps_hat = m + eps_f, all with 16 fractional bits
  always_ff @(posedge clk) begin
    if (post_offset_whole) begin
      eps_whole_q <= (EPS16_W - 16)'((offset_post_coarse16 - EPS16_W'(offset_post_frac16)
                                      + EPS16_W'(1 << 15)) >>> 16);
    end
    if (post_offset_sum) begin
      offset_post_hat16 <= {eps_whole_q, 16'd0} + EPS16_W'(offset_post_frac16);
    end
  end

endmodule
