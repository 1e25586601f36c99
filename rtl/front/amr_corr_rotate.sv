// ============================================================================
// amr_corr_rotate.sv : per-lane complex rotation by the NCO
// ============================================================================

module amr_corr_rotate
  import amr_pkg::*;
#(
    parameter int unsigned TRIG_W = 17
) (
    input  logic                     clk,
    input  cplx_t       [ LANES-1:0] in_sample,
    input  logic signed [TRIG_W-1:0] in_cos    [LANES],
    input  logic signed [TRIG_W-1:0] in_sin    [LANES],
    output cplx_t       [ LANES-1:0] out_sample,
    output logic        [ LANES-1:0] out_sat
);

  localparam int unsigned TRIG_FRAC = 15;
  localparam int unsigned PROD_W = SAMPLE_W + TRIG_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned SHIFTED_W = SUM_W - TRIG_FRAC;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) <<< (TRIG_FRAC - 1);
  localparam logic signed [SHIFTED_W-1:0] MAX_OUT = SHIFTED_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] MIN_OUT = -SHIFTED_W'(1 << (SAMPLE_W - 1));

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic signed [   PROD_W-1:0] re_cos_q;
    logic signed [   PROD_W-1:0] im_sin_q;
    logic signed [   PROD_W-1:0] re_sin_q;
    logic signed [   PROD_W-1:0] im_cos_q;
    logic signed [SHIFTED_W-1:0] re_shifted_q;
    logic signed [SHIFTED_W-1:0] im_shifted_q;

    // Products
    always_ff @(posedge clk) begin
      re_cos_q <= in_sample[l].re * in_cos[l];
      im_sin_q <= in_sample[l].im * in_sin[l];
      re_sin_q <= in_sample[l].re * in_sin[l];
      im_cos_q <= in_sample[l].im * in_cos[l];
    end

    // (re + j im)(cos + j sin) rounded and scaled
    always_ff @(posedge clk) begin
      re_shifted_q <= SHIFTED_W'((SUM_W'(re_cos_q) - SUM_W'(im_sin_q) + ROUND) >>> TRIG_FRAC);
      im_shifted_q <= SHIFTED_W'((SUM_W'(re_sin_q) + SUM_W'(im_cos_q) + ROUND) >>> TRIG_FRAC);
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
