// ============================================================================
// tb.sv : tone weight, share, gain and bias against exact arithmetic
// ============================================================================

`timescale 1ns / 1ps

module tb;
  import amr_pkg::*;
  import amr_ch_guard_pkg::*;

  localparam int unsigned POWER_W = 32;
  localparam int unsigned LATENCY = 17;
  localparam int unsigned TONES = 20000;
  localparam real WEIGHT_LOW = 0.985;
  localparam real GAIN_LOW = 1.0 - 2.0 ** -11;
  localparam real GAIN_HIGH = 1.0 + 2.0 ** -15;
  localparam real BIAS_LOW = 1.0 - 2.0 ** -12;
  localparam eq_weight_t WEIGHT_TOP = '{exponent: '1, mantissa: 8'd254};

  logic                            clk = 1'b0;
  logic                            rst_n;
  logic                            in_valid;
  cplx_t                           in_y;
  cplx_t                           in_h;
  logic        [      POWER_W-1:0] in_noise;
  logic        [      POWER_W-1:0] in_distortion;
  logic                            in_smoothed;
  filter_e                         in_filter;
  logic        [   TONE_IDX_W-1:0] in_k;
  logic signed [        EXP_W-1:0] in_exp_diff;
  logic                            in_pilot;
  cplx_t                           out_y;
  eq_weight_t                      out_weight;
  logic        [ERROR_SHARE_W-1:0] out_error_share;
  eq_gain_t                        out_gain;
  eq_bias_t                        out_bias;

  always #1.111ns clk = ~clk;

  amr_eq_tone dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in_valid),
      .in_y           (in_y),
      .in_h           (in_h),
      .in_noise       (in_noise),
      .in_distortion  (in_distortion),
      .in_smoothed    (in_smoothed),
      .in_filter      (in_filter),
      .in_k           (in_k),
      .in_exp_diff    (in_exp_diff),
      .in_pilot       (in_pilot),
      .out_y          (out_y),
      .out_weight     (out_weight),
      .out_error_share(out_error_share),
      .out_gain       (out_gain),
      .out_bias       (out_bias)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================

  typedef struct {
    real weight;
    real share;
    real gain;
    real bias;
  } expect_t;

  expect_t expected              [$];
  int      errors = 0;
  int      checked = 0;
  int      pilots = 0;
  int      capped = 0;
  real     worst_weight = 1.0;
  real     worst_gain_low = 1.0;
  real     worst_gain_high = 1.0;
  real     worst_bias = 1.0;
  int      gains_capped = 0;
  int      below = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("%s", msg);
  endfunction

  // Share of white noise that each filter keeps, in 2^-8, as in the unit
  function automatic longint filter_share(filter_e filter);
    case (filter)
      FILTER_UP, FILTER_DOWN: return 154;
      FILTER_NEAR:            return 96;
      default:                return 56;
    endcase
  endfunction

  // v = sigma^2 + e of the unit's own definition, a pilot's D limited to
  // sigma^2. A pilot's weight is the inverse of its MMSE output's error
  // variance, v |H|^2 / (|H|^2 + sigma^2)^2, and a data tone's weight is
  // g^2 / sigma^2 = |H|^2 / v. The inverse gain is (|H|^2 + sigma^2) / |H|^2
  // and the bias (sigma^2 / (|H|^2 + sigma^2))^2.
  function automatic void reference(logic [POWER_W-1:0] noise, logic [POWER_W-1:0] distortion,
                                    bit smoothed, filter_e filter, logic [TONE_IDX_W-1:0] k,
                                    bit pilot, cplx_t h, output expect_t e, output bit cap);
    longint n = noise;
    longint d = distortion;
    longint ak = k[TONE_IDX_W-1] ? (1 << TONE_IDX_W) - k : k;
    longint v;
    real    g = real'(h.re) * h.re + real'(h.im) * h.im;
    cap = 1'b0;
    if (smoothed && filter != FILTER_NONE) begin
      if ((filter == FILTER_UP || filter == FILTER_DOWN) && ak != 1 && ak != ACTIVE_TONES / 2)
        d = (d >= (64'd1 << 31)) ? 64'hFFFF_FFFF : 2 * d;
      if (pilot && d > n) begin
        d   = n;
        cap = 1'b1;
      end
      v = n + ((n * filter_share(filter)) >> 8) + d;
    end else begin
      v = 2 * n;
    end
    if (v > 64'hFFFF_FFFF) v = 64'hFFFF_FFFF;
    e.weight = pilot ? (g + n) * (g + n) / (real'(v) * g) : g / real'(v);
    e.share  = 1.0 - real'(n) / real'(v);
    e.gain   = (g + n) / g;
    e.bias   = (real'(n) / (g + n)) ** 2;
  endfunction

  // The share is rounded up after 1/64 of a step is taken off, so an exact
  // multiple of 1/64 keeps its value. The unit's sigma^2 / v lies up to
  // 2^-14 below the exact one, which may take a share within 1e-3 below a
  // step to the next.
  function automatic bit share_ok(int code, real share64);
    real x = share64 - 1.0 / 64.0;
    real fraction = x - $floor(x);
    int  target = int'($ceil(x));
    if (code == target) return 1'b1;
    if ((fraction > 1.0 - 1.0e-3 || fraction == 0.0) && code == target + 1) return 1'b1;
    return 1'b0;
  endfunction

  function automatic real weight_value(eq_weight_t w);
    return (1.0 + w.mantissa / 256.0) * 2.0 ** (real'(w.exponent) - 14.0);
  endfunction

  function automatic real gain_value(eq_gain_t w);
    return (1.0 + w.mantissa / 4096.0) * 2.0 ** real'(w.exponent);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // One tone in four has a faded channel, down to a few LSBs and zero
  function automatic logic signed [TONE_W-1:0] random_rail(bit faded);
    int limit = faded ? (1 << $urandom_range(10, 0)) : 4000;
    return TONE_W'($signed($urandom_range(2 * limit, 0)) - limit);
  endfunction

  function automatic logic [POWER_W-1:0] random_power(int low, int high);
    int bits = $urandom_range(high, low);
    logic [POWER_W-1:0] value = POWER_W'({$urandom, $urandom});
    return value >> (POWER_W - bits);
  endfunction

  initial begin : main
    expect_t e;
    bit cap;
    bit faded;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_exp_diff = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < TONES; n++) begin
      @(posedge clk);
      in_valid <= 1'b1;
      in_y.re  <= TONE_W'($urandom);
      in_y.im  <= TONE_W'($urandom);
      faded = $urandom_range(3, 0) == 0;
      in_h.re       <= random_rail(faded);
      in_h.im       <= random_rail(faded);
      in_noise      <= random_power(4, 22);
      in_distortion <= ($urandom_range(3, 0) == 0) ? '0 : random_power(1, 26);
      in_smoothed   <= $urandom_range(3, 0) != 0;
      in_filter     <= filter_e'($urandom_range(4, 0));
      in_k          <= TONE_IDX_W'($urandom_range(560, 1)) * (($urandom_range(1, 0) == 0) ? 1 : -1);
      in_pilot      <= $urandom_range(1, 0);
      #0;
    end
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    $display(
        "eq_tone_share: %0d tones checked, %0d pilots, %0d with D limited, lowest weight ratio %.4f",
        checked, pilots, capped, worst_weight);
    $display(
        "eq_tone_share: %0d weights below the least code, inverse gain %.7f to %.7f of exact, %0d at the top code, lowest bias ratio %.6f",
        below, worst_gain_low, worst_gain_high, gains_capped, worst_bias);
    if (checked != TONES) fail($sformatf("%0d of %0d tones checked", checked, TONES));
    if (errors == 0) $display("TEST PASSED");
    else $error("eq_tone_share: %0d errors", errors);
    $finish;
  end

  // Inputs as the flops take them
  always @(posedge clk) begin
    if (rst_n && in_valid) begin
      expect_t e;
      bit cap;
      if (in_h.re == 0 && in_h.im == 0) begin
        e.weight = -1.0;
        e.share  = -1.0;
        e.gain   = -1.0;
        e.bias   = (in_noise != 0) ? 1.0 : 0.0;
        cap      = 1'b0;
      end else begin
        reference(in_noise, in_distortion, in_smoothed, in_filter, in_k, in_pilot, in_h, e, cap);
      end
      pilots += in_pilot;
      capped += cap;
      expected.push_back(e);
    end
  end

  // Outputs LATENCY cycles after their inputs
  logic [LATENCY-1:0] valid_q;

  always @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], in_valid};
  end

  always @(posedge clk) begin
    if (rst_n && valid_q[LATENCY-1]) begin
      automatic expect_t e = expected.pop_front();
      checked++;
      // A weight below the code's range takes the least code
      if (e.weight > 0.0 && e.weight < weight_value('0)) begin
        below++;
        if (out_weight != '0)
          fail($sformatf(
               "tone %0d: weight %g, expected the least code", checked, weight_value(out_weight)));
      end else if (e.weight > 0.0 && out_weight != '1) begin
        automatic real seen = weight_value(out_weight);
        automatic real ratio = seen / e.weight;
        automatic real share64 = 64.0 * e.share;
        // The weight saturates one step below the all-ones code
        if (out_weight == WEIGHT_TOP && e.weight >= seen) ratio = 1.0;
        if (ratio < worst_weight) worst_weight = ratio;
        if (ratio > 1.0 + 1.0e-9 || ratio < WEIGHT_LOW)
          fail($sformatf("tone %0d: weight %g, expected %g", checked, seen, e.weight));
        if (!share_ok(out_error_share, share64))
          fail($sformatf(
               "tone %0d: share %0d / 64, expected %.4f / 64", checked, out_error_share, share64));
      end
      check_gain(e);
      check_bias(e);
    end
  end

  // Gains beyond the code's range take the all-ones code. A zero channel
  // takes it too.
  function automatic void check_gain(expect_t e);
    real seen = gain_value(out_gain);
    real ratio;
    if (e.gain < 0.0 || e.gain >= gain_value('1)) begin
      gains_capped++;
      if (out_gain != '1)
        fail($sformatf("tone %0d: gain %g, expected the top code", checked, seen));
      return;
    end
    ratio = seen / e.gain;
    if (e.gain < 1.0 + 2.0 ** -12 && out_gain == '0) ratio = 1.0;
    if (ratio < worst_gain_low) worst_gain_low = ratio;
    if (ratio > worst_gain_high) worst_gain_high = ratio;
    if (ratio < GAIN_LOW || ratio > GAIN_HIGH)
      fail($sformatf("tone %0d: inverse gain %.6f, expected %.6f", checked, seen, e.gain));
  endfunction

  // Never above the exact bias, at most 2^-12 of it and one LSB below
  function automatic void check_bias(expect_t e);
    real exact = e.bias * 2.0 ** BIAS_FRAC;
    real seen = real'(out_bias);
    if (exact >= 4096.0 && seen / exact < worst_bias) worst_bias = seen / exact;
    if (seen > exact || seen < exact * BIAS_LOW - 1.0)
      fail($sformatf("tone %0d: bias %0d, expected %.2f", checked, out_bias, exact));
  endfunction

endmodule
