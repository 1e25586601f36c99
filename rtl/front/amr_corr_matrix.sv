// ============================================================================
// amr_corr_matrix.sv : per-lane 2x2 real IQ correction
// ============================================================================

module amr_corr_matrix
  import amr_pkg::*;
(
    input  logic                     clk,
    input  cplx_t       [ LANES-1:0] in_sample,
    input  logic signed [COEF_W-1:0] c11,
    input  logic signed [COEF_W-1:0] c12,
    input  logic signed [COEF_W-1:0] c21,
    input  logic signed [COEF_W-1:0] c22,
    output cplx_t       [ LANES-1:0] out_sample,
    output logic        [ LANES-1:0] out_sat
);

  localparam int unsigned PROD_W = SAMPLE_W + COEF_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned SHIFTED_W = SUM_W - COEF_FRAC;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [SHIFTED_W-1:0] MAX_OUT = SHIFTED_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] MIN_OUT = -SHIFTED_W'(1 << (SAMPLE_W - 1));

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic signed [   PROD_W-1:0] p11_q;
    logic signed [   PROD_W-1:0] p12_q;
    logic signed [   PROD_W-1:0] p21_q;
    logic signed [   PROD_W-1:0] p22_q;
    logic signed [SHIFTED_W-1:0] re_shifted_q;
    logic signed [SHIFTED_W-1:0] im_shifted_q;

    // Products
    always_ff @(posedge clk) begin
      p11_q <= c11 * in_sample[l].re;
      p12_q <= c12 * in_sample[l].im;
      p21_q <= c21 * in_sample[l].re;
      p22_q <= c22 * in_sample[l].im;
    end

    // Rounded and scaled sums
    always_ff @(posedge clk) begin
      re_shifted_q <= SHIFTED_W'((SUM_W'(p11_q) + SUM_W'(p12_q) + ROUND) >>> COEF_FRAC);
      im_shifted_q <= SHIFTED_W'((SUM_W'(p21_q) + SUM_W'(p22_q) + ROUND) >>> COEF_FRAC);
    end

    // Saturate
    always_ff @(posedge clk) begin
      out_sample[l].re <= re_shifted_q > MAX_OUT ? SAMPLE_W'(MAX_OUT) :
                          re_shifted_q < MIN_OUT ? SAMPLE_W'(MIN_OUT) :
                          SAMPLE_W'(re_shifted_q);
      out_sample[l].im <= im_shifted_q > MAX_OUT ? SAMPLE_W'(MAX_OUT) :
                          im_shifted_q < MIN_OUT ? SAMPLE_W'(MIN_OUT) :
                          SAMPLE_W'(im_shifted_q);
      out_sat[l] <= re_shifted_q > MAX_OUT || re_shifted_q < MIN_OUT ||
                    im_shifted_q > MAX_OUT || im_shifted_q < MIN_OUT;
    end
  end

endmodule
