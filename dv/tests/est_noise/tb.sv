// ============================================================================
// tb.sv : noise ratio from group sums against the exact formula
// ============================================================================

module tb;

  import amr_pkg::*;
  import amr_est_table_pkg::*;

  localparam int unsigned SUM_W = 44;
  localparam int unsigned GROUP_SUM_W = 40;
  localparam int FIRST_BIN = 12;
  localparam int LAST_BIN = 550;
  localparam int GROUP_BINS = 67;
  localparam real TONE_LEVEL = 3000.0;
  localparam real PI = 3.14159265358979323846;

  // Section 6.3 gives q at least 8 significant bits down to 2^-20.
  localparam real REL_TOL = 1.0 / 256.0;
  localparam real FLOOR_Q = 1.0 / 1048576.0;

  localparam int FRAC_X1000[8] = '{0, 250, 500, -250, -500, 750, 100, 371};
`ifdef EST_NOISE_FLOOR
  // q about 2^-20, the low end of the stated precision
  localparam int SNR_LIST[2] = '{58, 60};
  localparam int SNR_LOW = 56;
  localparam int SNR_HIGH = 60;
`else
  localparam int SNR_LIST[3] = '{40, 30, 45};
  localparam int SNR_LOW = 25;
  localparam int SNR_HIGH = 50;
`endif
  localparam int TIMEOUT = 400;
  localparam int WATCHDOG = 200_000;

  // ==========================================================================
  // Harness
  // ==========================================================================

  logic                                                   clk = 1'b0;
  logic                                                   rst_n;
  logic                                                   flush;
  logic                                                   start;
  logic        [     SUM_W-1:0]                           power;
  logic        [           1:0][EST_GROUPS-1:0][GROUP_SUM_W-1:0] group_power;
  logic signed [           1:0][EST_GROUPS-1:0][GROUP_SUM_W-1:0] group_moose_re;
  logic signed [           1:0][EST_GROUPS-1:0][GROUP_SUM_W-1:0] group_moose_im;
  logic                                                   ready;
  logic        [NOISE_RATIO_W-1:0]                        ratio;

  always #1 clk = ~clk;

  amr_est_noise #(
      .SUM_W      (SUM_W),
      .GROUP_SUM_W(GROUP_SUM_W)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .flush                   (flush),
      .post_noise_start        (start),
      .post_noise_power        (power),
      .lane_post_group_power   (group_power),
      .lane_post_group_moose_re(group_moose_re),
      .lane_post_group_moose_im(group_moose_im),
      .noise_post_ready        (ready),
      .noise_post_ratio        (ratio)
  );

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

  // ==========================================================================
  // Bins of one pair and the expected q
  // ==========================================================================

  int errors;
  int pairs;
  real worst_rel;

  function automatic real uniform();
    return (real'($urandom()) + 0.5) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  function automatic int to_bin(real x);
    int value = $rtoi(x + (x >= 0.0 ? 0.5 : -0.5));
    return (value > 32767) ? 32767 : (value < -32767) ? -32767 : value;
  endfunction

  // T1 and T2 bins of every candidate tone, with T2 turned by the offset,
  // noise of the given SNR on both, split between the lanes in turn. The
  // lane sums are formed in 64-bit integers and q in double precision.
  function automatic real make_pair(real eps, int snr_db);
    longint lane_power[2][EST_GROUPS];
    longint lane_re[2][EST_GROUPS];
    longint lane_im[2][EST_GROUPS];
    real    moose_re[EST_GROUPS];
    real    moose_im[EST_GROUPS];
    real    total = 0.0;
    real    magnitude_sum = 0.0;
    real    sigma = TONE_LEVEL * $sqrt(0.5 / $pow(10.0, real'(snr_db) / 10.0));
    longint power_sum = 0;
    int     lane = $urandom_range(0, 1);

    foreach (lane_power[l, j]) begin
      lane_power[l][j] = 0;
      lane_re[l][j] = 0;
      lane_im[l][j] = 0;
    end
    foreach (moose_re[j]) begin
      moose_re[j] = 0.0;
      moose_im[j] = 0.0;
    end

    for (int b = FIRST_BIN; b <= LAST_BIN; b++) begin
      real    gain = TONE_LEVEL * (0.4 + 1.2 * uniform());
      real    phase = 2.0 * PI * uniform();
      real    turn = phase + 2.0 * PI * eps;
      int     r1_re = to_bin(gain * $cos(phase) + sigma * gauss());
      int     r1_im = to_bin(gain * $sin(phase) + sigma * gauss());
      int     r2_re = to_bin(gain * $cos(turn) + sigma * gauss());
      int     r2_im = to_bin(gain * $sin(turn) + sigma * gauss());
      longint den = longint'(r1_re) * r1_re + longint'(r1_im) * r1_im +
          longint'(r2_re) * r2_re + longint'(r2_im) * r2_im;
      longint c_re = longint'(r1_re) * r2_re + longint'(r1_im) * r2_im;
      longint c_im = longint'(r1_re) * r2_im - longint'(r1_im) * r2_re;
      int     j = (b - FIRST_BIN) / GROUP_BINS;
      if (j > EST_GROUPS - 1) j = EST_GROUPS - 1;

      lane_power[lane][j] += den;
      lane_re[lane][j] += c_re;
      lane_im[lane][j] += c_im;
      power_sum += den;
      total += real'(den);
      moose_re[j] += real'(c_re);
      moose_im[j] += real'(c_im);
      lane = 1 - lane;
    end

    foreach (moose_re[j]) magnitude_sum += $sqrt(moose_re[j] * moose_re[j] + moose_im[j] * moose_im[j]);

    power = SUM_W'(power_sum);
    foreach (lane_power[l, j]) begin
      group_power[l][j] = GROUP_SUM_W'(lane_power[l][j]);
      group_moose_re[l][j] = GROUP_SUM_W'(lane_re[l][j]);
      group_moose_im[l][j] = GROUP_SUM_W'(lane_im[l][j]);
    end

    if (magnitude_sum <= 0.0 || total <= 2.0 * magnitude_sum) return 0.0;
    return (total - 2.0 * magnitude_sum) / (2.0 * magnitude_sum);
  endfunction

  function automatic real ratio_value(logic [NOISE_RATIO_W-1:0] value);
    int exponent = int'(value[NOISE_RATIO_W-1-:NOISE_RATIO_EXP_W]);
    int mantissa = int'(value[NOISE_RATIO_MANT_W-1:0]);
    return real'(mantissa) / $pow(2.0, real'(exponent + NOISE_RATIO_BIAS));
  endfunction

  function automatic real db10(real x);
    return (x > 0.0) ? 10.0 * $log10(x) : -999.0;
  endfunction

  // ==========================================================================
  // Run and check
  // ==========================================================================

  task automatic run_pair(real eps, int snr_db);
    real expected;
    real seen;
    real rel;
    int  waited = 0;

    @(negedge clk);
    expected = make_pair(eps, snr_db);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!ready && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    pairs++;
    if (!ready) begin
      errors++;
      $error("eps %.3f snr %0d dB: no result in %0d cycles", eps, snr_db, TIMEOUT);
      return;
    end

    seen = ratio_value(ratio);
    rel = (expected > 0.0) ? (seen - expected) / expected : seen;
    if (rel < 0.0) rel = -rel;
    $display("est_noise: eps %.3f snr %0d dB: q %.4e (%.2f dB, 0x%04h), exact %.4e (%.2f dB)",
             eps, snr_db, seen, db10(seen), ratio, expected, db10(expected));
    if (expected >= FLOOR_Q) begin
      if (rel > worst_rel) worst_rel = rel;
      if (rel > REL_TOL) begin
        errors++;
        $error("eps %.3f snr %0d dB: q %.4e, exact %.4e, relative error %.2e", eps, snr_db, seen,
               expected, rel);
      end
    end else if (seen > 2.0 * FLOOR_Q) begin
      errors++;
      $error("eps %.3f snr %0d dB: q %.4e above %.1e for an exact %.4e", eps, snr_db, seen,
             2.0 * FLOOR_Q, expected);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    flush = 1'b0;
    start = 1'b0;
    power = '0;
    group_power = '0;
    group_moose_re = '0;
    group_moose_im = '0;
    errors = 0;
    pairs = 0;
    worst_rel = 0.0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Offsets that put every group's Moose term on an axis, and two that do not
    foreach (SNR_LIST[s]) begin
      foreach (FRAC_X1000[f]) begin
        run_pair(real'(FRAC_X1000[f]) / 1000.0, SNR_LIST[s]);
      end
    end

    // Random offsets, a quarter of them on an axis
    repeat (16) begin
      int  frac = ($urandom_range(0, 3) == 0) ? 250 * $urandom_range(0, 3) : $urandom_range(0, 999);
      int  snr = $urandom_range(SNR_LOW, SNR_HIGH);
      run_pair(real'(frac) / 1000.0 - 0.5, snr);
    end

    $display("est_noise: %0d pairs, largest relative error of q %.2e (limit %.2e)", pairs,
             worst_rel, REL_TOL);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
