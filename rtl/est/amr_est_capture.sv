// ============================================================================
// amr_est_capture.sv : training capture, window and core feed
// ============================================================================

module amr_est_capture
  import amr_pkg::*;
  import amr_est_table_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        cfg_window_enable,
    input  logic                        cond_est_valid,
    input  sample_beat_t                cond_est_beat,
    input  logic                        ctrl_est_start,
    input  logic                        ctrl_est_lower_half,
    input  logic signed  [COARSE_W-1:0] ctrl_est_coarse,
    input  logic signed  [  RATE_W-1:0] eq_est_rate,
    output logic                        capture_restart,
    output logic                        capture_core_valid,
    output logic                        capture_core_first,
    output cplx_t        [   LANES-1:0] capture_core_sample,
    output logic         [         3:0] capture_bins_shift,
    output logic                        capture_post_flagged,
    output logic                        capture_lower_half,
    output logic signed  [COARSE_W-1:0] capture_coarse,
    output logic signed  [  RATE_W-1:0] capture_rate
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned BEAT_W = $clog2(2 * WIN_CYCLES);
  localparam int unsigned WIN_COEF_W = 16;
  localparam int unsigned WIN_FRAC = 15;

  // A T1 peak sample of 2^e puts the mean tone near 2^(e + 2) at the core
  // output, so a shift of e - 9 leaves about 24 dB of headroom in 16 bits.
  localparam int unsigned NORM_OFFSET = 9;

  // ==========================================================================
  // Capture control
  // ==========================================================================

  logic              start;
  logic              active_q;
  logic [BEAT_W-1:0] beat_q;
  logic [BEAT_W-1:0] beat;
  logic              take;
  logic              last_beat;

  assign start     = ctrl_est_start && cond_est_valid;
  assign beat      = start ? '0 : beat_q;
  assign take      = start || (active_q && cond_est_valid);
  assign last_beat = beat == BEAT_W'(2 * WIN_CYCLES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      beat_q   <= '0;
    end else if (take) begin
      active_q <= !last_beat;
      beat_q   <= beat + BEAT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_lower_half <= 1'b0;
      capture_coarse     <= '0;
      capture_rate       <= '0;
    end else if (start) begin
      capture_lower_half <= ctrl_est_lower_half;
      capture_coarse     <= ctrl_est_coarse;
      capture_rate       <= eq_est_rate;
    end
  end

  // ==========================================================================
  // Stage 1: input register
  // ==========================================================================

  logic               valid_s1;
  logic               restart_s1;
  logic  [BEAT_W-1:0] beat_s1;
  cplx_t [ LANES-1:0] sample_s1;
  logic               flag_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1   <= 1'b0;
      restart_s1 <= 1'b0;
    end else begin
      valid_s1   <= take;
      restart_s1 <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      beat_s1   <= beat;
      sample_s1 <= cond_est_beat.sample;
      flag_s1   <= |{cond_est_beat.sat, cond_est_beat.unc};
    end
  end

  assign capture_restart = restart_s1;

  // ==========================================================================
  // Stage 2: window coefficients
  // ==========================================================================

  logic                                 valid_s2;
  logic  [  BEAT_W-1:0]                 beat_s2;
  cplx_t [   LANES-1:0]                 sample_s2;
  logic  [   LANES-1:0][WIN_COEF_W-1:0] coef_s2;
  logic  [FFT_LOG2-1:0]                 coef_index[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      coef_index[lane] = {beat_s1[BEAT_W-2:0], LANE_W'(lane)};
    end
  end

  // A start drops the older beats still in stages 2 to 4, so that the
  // transform is offered none of them while its reset is held.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && !start;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      beat_s2   <= beat_s1;
      sample_s2 <= sample_s1;
      for (int lane = 0; lane < LANES; lane++) begin
        coef_s2[lane] <= cfg_window_enable ? HAMMING[coef_index[lane]*WIN_COEF_W+:WIN_COEF_W]
                                           : WIN_COEF_W'(1 << WIN_FRAC);
      end
    end
  end

  // ==========================================================================
  // Stage 3: window multiply
  // ==========================================================================

  localparam int unsigned PROD_W = SAMPLE_W + WIN_COEF_W + 1;

  logic                     valid_s3;
  logic        [BEAT_W-1:0] beat_s3;
  logic signed [PROD_W-1:0] prod_re_s3[LANES];
  logic signed [PROD_W-1:0] prod_im_s3[LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2 && !start;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      beat_s3 <= beat_s2;
      for (int lane = 0; lane < LANES; lane++) begin
        prod_re_s3[lane] <= sample_s2[lane].re * $signed({1'b0, coef_s2[lane]});
        prod_im_s3[lane] <= sample_s2[lane].im * $signed({1'b0, coef_s2[lane]});
      end
    end
  end

  // ==========================================================================
  // Stage 4: rounding and core input
  // ==========================================================================

  // The coefficient never exceeds one, so the rounded product fits 16 bits.
  function automatic logic signed [SAMPLE_W-1:0] window_round(input logic signed [PROD_W-1:0] prod);
    logic signed [PROD_W-WIN_FRAC:0] half_step;
    half_step = (PROD_W - WIN_FRAC + 1)'(prod >>> (WIN_FRAC - 1)) + (PROD_W - WIN_FRAC + 1)'(1);
    return SAMPLE_W'(half_step >>> 1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_core_valid <= 1'b0;
      capture_core_first <= 1'b0;
    end else begin
      capture_core_valid <= valid_s3 && !start;
      capture_core_first <= valid_s3 && !start && (beat_s3[BEAT_W-2:0] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      for (int lane = 0; lane < LANES; lane++) begin
        capture_core_sample[lane].re <= window_round(prod_re_s3[lane]);
        capture_core_sample[lane].im <= window_round(prod_im_s3[lane]);
      end
    end
  end

  // ==========================================================================
  // Level of T1 and sample flags
  // ==========================================================================

  logic                in_t1_s4;
  logic                t1_last_s4;
  logic [  BEAT_W-1:0] beat_s4;
  logic [SAMPLE_W-2:0] level_q;
  logic [SAMPLE_W-2:0] level_beat;
  logic [         3:0] level_msb;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      beat_s4 <= beat_s3;
    end
  end

  assign in_t1_s4   = capture_core_valid && !beat_s4[BEAT_W-1];
  assign t1_last_s4 = in_t1_s4 && (beat_s4[BEAT_W-2:0] == '1);

  // One's complement stands in for the magnitude, which is enough for the
  // position of the leading one.
  always_comb begin
    level_beat = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      level_beat |= capture_core_sample[lane].re[SAMPLE_W-1] ? ~capture_core_sample[lane].re[SAMPLE_W-2:0]
                                                             : capture_core_sample[lane].re[SAMPLE_W-2:0];
      level_beat |= capture_core_sample[lane].im[SAMPLE_W-1] ? ~capture_core_sample[lane].im[SAMPLE_W-2:0]
                                                             : capture_core_sample[lane].im[SAMPLE_W-2:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (capture_core_valid && capture_core_first && !beat_s4[BEAT_W-1]) begin
      level_q <= level_beat;
    end else if (in_t1_s4) begin
      level_q <= level_q | level_beat;
    end
  end

  always_comb begin
    level_msb = '0;
    for (int bit_index = 0; bit_index < SAMPLE_W - 1; bit_index++) begin
      if ((level_q | level_beat) >> bit_index != '0) begin
        level_msb = 4'(bit_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_bins_shift <= '0;
    end else if (t1_last_s4) begin
      capture_bins_shift <= level_msb > 4'(NORM_OFFSET) ? level_msb - 4'(NORM_OFFSET) : '0;
    end
  end

  // Sticky sample flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_post_flagged <= 1'b0;
    end else if (restart_s1) begin
      capture_post_flagged <= flag_s1;
    end else if (valid_s1) begin
      capture_post_flagged <= capture_post_flagged | flag_s1;
    end
  end

endmodule
