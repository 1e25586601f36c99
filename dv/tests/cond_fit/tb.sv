// ============================================================================
// tb.sv : sync-slot DC fit against the double-precision estimate
// ============================================================================

module tb;
  import amr_pkg::*;

  localparam int unsigned PERIOD_W = 20;
  localparam int unsigned DC_W = 32;
  localparam int unsigned FIT_DELAY = 16;
  localparam int unsigned TRIALS = 4000;
  localparam int FIT_LOW = 80;
  localparam int FIT_HIGH = 1968;
  localparam int PERIOD_MAX = 524287;
  localparam real PI = 3.14159265358979323846;
  localparam real DC_HIGH = 32752.0;
  localparam real DC_LOW = -32768.0;

  // ==========================================================================
  // Harness
  // ==========================================================================

  logic                       clk;
  logic                       rst_n;
  logic                       fit_start;
  logic signed [COARSE_W-1:0] det_coarse;
  logic signed [PERIOD_W-1:0] period_re  [7];
  logic signed [PERIOD_W-1:0] period_im  [7];
  logic                       fit_valid;
  logic signed [    DC_W-1:0] fit_dc_re;
  logic signed [    DC_W-1:0] fit_dc_im;

  amr_cond_dc_fit #(
      .PERIOD_W(PERIOD_W),
      .DC_W    (DC_W)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .fit_start (fit_start),
      .det_coarse(det_coarse),
      .period_re (period_re),
      .period_im (period_im),
      .fit_valid (fit_valid),
      .fit_dc_re (fit_dc_re),
      .fit_dc_im (fit_dc_im)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Model
  // ==========================================================================

  typedef struct {
    int  code;
    int  p_re[7];
    int  p_im[7];
    bit  use_fit;
    real want_re;
    real want_im;
    real tol;
  } trial_t;

  function automatic real limit(real value);
    return (value > DC_HIGH) ? DC_HIGH : (value < DC_LOW) ? DC_LOW : value;
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Section 5.1 of the specification, in output units
  function automatic void expect_dc(ref trial_t t);
    real s0_re = 0.0;
    real s0_im = 0.0;
    real sc_re;
    real sc_im;
    real c1 = 1.0;
    real c2 = 1.0;
    real c;
    real d;
    int  mag = (t.code < 0) ? -t.code : t.code;
    for (int p = 0; p < 7; p++) begin
      s0_re += t.p_re[p];
      s0_im += t.p_im[p];
    end
    t.use_fit = mag >= FIT_LOW && mag <= FIT_HIGH;
    if (!t.use_fit) begin
      t.want_re = 16.0 * s0_re / 1792.0;
      t.want_im = 16.0 * s0_im / 1792.0;
      t.tol     = 2.0 ** -13;
      return;
    end
    sc_re = t.p_re[3];
    sc_im = t.p_im[3];
    for (int q = 1; q <= 3; q++) begin
      c = $floor($cos(q * PI * t.code / 1024.0) * 32768.0 + 0.5) / 32768.0;
      c1 += 2.0 * c;
      c2 += 2.0 * c * c;
      sc_re += c * (t.p_re[3+q] + t.p_re[3-q]);
      sc_im += c * (t.p_im[3+q] + t.p_im[3-q]);
    end
    d         = 7.0 * c2 - c1 * c1;
    t.want_re = 16.0 * (c2 * s0_re - c1 * sc_re) / (256.0 * d);
    t.want_im = 16.0 * (c2 * s0_im - c1 * sc_im) / (256.0 * d);
    t.tol     = 2.0 ** -10 + $sqrt(t.want_re * t.want_re + t.want_im * t.want_im) * 2.0 ** -15;
    t.want_re = limit(t.want_re);
    t.want_im = limit(t.want_im);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic int clip(real value);
    if (value > PERIOD_MAX) return PERIOD_MAX;
    if (value < -PERIOD_MAX - 1) return -PERIOD_MAX - 1;
    return int'($floor(value + 0.5));
  endfunction

  function automatic real gauss();
    real u1 = ($urandom() + 0.5) / 4294967296.0;
    real u2 = ($urandom() + 0.5) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // Codes across the whole format, with weight at the two fit bounds
  function automatic int draw_code();
    int pick = $urandom_range(9);
    int code;
    if (pick < 4) code = $urandom_range(4095) - 2048;
    else if (pick < 6) code = $urandom_range(1152 * 2) - 1152;
    else if (pick < 8) code = FIT_LOW - 3 + $urandom_range(6);
    else code = FIT_HIGH - 3 + $urandom_range(6);
    if (pick >= 6 && $urandom_range(1)) code = -code;
    if (code > 2047) code = 2047;
    return code;
  endfunction

  // A window of offset, turning sync, its image and noise at the coarse
  // offset a few codes off, or period sums anywhere in their range
  function automatic void draw_window(ref trial_t t);
    real dc_re = (real'($urandom_range(
        4000
    )) - 2000.0) * 256.0 * ($urandom_range(
        3
    ) == 0 ? 1.0 : 0.02);
    real dc_im = (real'($urandom_range(
        4000
    )) - 2000.0) * 256.0 * ($urandom_range(
        3
    ) == 0 ? 1.0 : 0.02);
    real sync = real'($urandom_range(200000));
    real image = sync * real'($urandom_range(50)) / 100.0;
    real noise = real'($urandom_range(3000));
    real theta = PI * (t.code + real'($urandom_range(8)) - 4.0) / 1024.0;
    real a_phase = 2.0 * PI * real'($urandom) / 4294967296.0;
    real b_phase = 2.0 * PI * real'($urandom) / 4294967296.0;
    bit wild = $urandom_range(9) == 0;
    for (int p = 0; p < 7; p++) begin
      if (wild) begin
        t.p_re[p] = $urandom_range(2 * PERIOD_MAX + 1) - PERIOD_MAX - 1;
        t.p_im[p] = $urandom_range(2 * PERIOD_MAX + 1) - PERIOD_MAX - 1;
      end else begin
        t.p_re[p] = clip(
            dc_re + sync * $cos(
                p * theta + a_phase
            ) + image * $cos(
                -p * theta + b_phase) + noise * gauss()
        );
        t.p_im[p] = clip(
            dc_im + sync * $sin(
                p * theta + a_phase
            ) + image * $sin(
                -p * theta + b_phase) + noise * gauss()
        );
      end
    end
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================

  trial_t pending       [$];
  longint start_at      [$];
  longint cycle;
  int     errors;
  int     fits;
  int     means;
  int     limited;
  real    worst_fit;
  real    worst_fit_mag;
  real    worst_share;
  real    worst_mean;

  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
  end

  // Results are checked on the falling edge, where the outputs of the last
  // rising edge are stable
  always @(negedge clk) begin
    if (rst_n && fit_valid) begin
      trial_t t;
      real    got_re;
      real    got_im;
      real    err;
      if (pending.size() == 0) begin
        errors++;
        $error("result with no report behind it");
      end else begin
        t      = pending.pop_front();
        got_re = real'(fit_dc_re) / 65536.0;
        got_im = real'(fit_dc_im) / 65536.0;
        if (cycle - start_at.pop_front() != FIT_DELAY) begin
          errors++;
          $error("result not %0d cycles after its report", FIT_DELAY);
        end
        if (t.use_fit) begin
          err = abs_real(got_re - t.want_re) > abs_real(got_im - t.want_im) ?
              abs_real(got_re - t.want_re) : abs_real(got_im - t.want_im);
          fits++;
          if (t.want_re == DC_HIGH || t.want_re == DC_LOW) limited++;
          if (err > worst_fit) begin
            worst_fit     = err;
            worst_fit_mag = $sqrt(t.want_re * t.want_re + t.want_im * t.want_im);
          end
          if (err / t.tol > worst_share) worst_share = err / t.tol;
          if (err > t.tol) begin
            errors++;
            if (errors < 10)
              $error(
                  "code %0d: fit (%.5f, %.5f), expected (%.5f, %.5f)",
                  t.code,
                  got_re,
                  got_im,
                  t.want_re,
                  t.want_im
              );
          end
        end else begin
          // The mean is truncated, so it lies below the exact value
          means++;
          err = t.want_re - got_re;
          if (t.want_im - got_im > err) err = t.want_im - got_im;
          if (err > worst_mean) worst_mean = err;
          if (t.want_re - got_re < 0.0 || t.want_re - got_re >= t.tol
              || t.want_im - got_im < 0.0 || t.want_im - got_im >= t.tol) begin
            errors++;
            if (errors < 10)
              $error(
                  "code %0d: mean (%.6f, %.6f), expected (%.6f, %.6f)",
                  t.code,
                  got_re,
                  got_im,
                  t.want_re,
                  t.want_im
              );
          end
        end
      end
    end
  end

  initial begin
    trial_t t;
    errors        = 0;
    fits          = 0;
    means         = 0;
    limited       = 0;
    worst_fit     = 0.0;
    worst_fit_mag = 0.0;
    worst_share   = 0.0;
    worst_mean    = 0.0;
    cycle         = 0;
    rst_n         = 1'b0;
    fit_start     = 1'b0;
    det_coarse    = '0;
    for (int p = 0; p < 7; p++) begin
      period_re[p] = '0;
      period_im[p] = '0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);

    // Reports at least 17 cycles apart. The period sums and the code change
    // in the cycles between, as they do in the unit.
    for (int n = 0; n < TRIALS; n++) begin
      t.code = draw_code();
      draw_window(t);
      expect_dc(t);
      det_coarse = COARSE_W'(t.code);
      for (int p = 0; p < 7; p++) begin
        period_re[p] = PERIOD_W'(t.p_re[p]);
        period_im[p] = PERIOD_W'(t.p_im[p]);
      end
      fit_start = 1'b1;
      pending.push_back(t);
      start_at.push_back(cycle);
      @(negedge clk);
      fit_start = 1'b0;
      repeat ($urandom_range(
          FIT_DELAY, FIT_DELAY + 20
      )) begin
        det_coarse = COARSE_W'($urandom);
        for (int p = 0; p < 7; p++) begin
          period_re[p] = PERIOD_W'($urandom);
          period_im[p] = PERIOD_W'($urandom);
        end
        @(negedge clk);
      end
    end
    repeat (FIT_DELAY + 4) @(negedge clk);

    $display("%0d fits (%0d limited), worst difference %.6f output units at magnitude %.1f", fits,
             limited, worst_fit, worst_fit_mag);
    $display("largest difference %.3f of its tolerance", worst_share);
    $display("%0d means, worst truncation %.7f output units", means, worst_mean);
    if (pending.size() != 0) begin
      errors++;
      $error("%0d reports without a result", pending.size());
    end
    if (errors == 0 && fits > 1000 && means > 500) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
