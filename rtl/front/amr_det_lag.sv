// ============================================================================
// amr_det_lag.sv : lag-256 delay-and-correlate and plateau
// ============================================================================

module amr_det_lag
  import amr_pkg::*;
  import amr_det_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 advance,
    input  cplx_t    [LANES-1:0] in_sample,
    input  cfg_det_t             cfg,
    output logic                 lag_armed,
    output logic                 lag_ended
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned S8_W = 8;
  localparam int unsigned PROD_W = 2 * S8_W + 1;
  localparam int unsigned BEAT_W = PROD_W + 3;
  localparam int unsigned CORR_W = BEAT_W + 5;
  localparam int unsigned POW_W = BEAT_W + 6;
  localparam int unsigned POW_SPLIT = 12;
  localparam int unsigned THR_PROD_W = POW_W + 16;
  localparam int unsigned MAG_W = CORR_W;
  localparam int unsigned FILL_W = 7;
  localparam int unsigned HOLD_BEATS = 48;
  localparam int unsigned HOLD_W = 6;
  localparam int unsigned RUN_W = 8;
  localparam int unsigned LAG_W = 2 * S8_W * LANES;
  localparam int unsigned SUM_DELAY = 3;

  // 2 |P| against a 16-bit threshold fraction
  localparam int unsigned THR_SHIFT = 17;

  // A sync has ended when 2 |P| < 3/16 R, or 32 |P| < 3 R.
  localparam int unsigned ENDED_SHIFT = 5;
  localparam int unsigned ENDED_NUM = 3;
  localparam int unsigned ENDED_W = MAG_W + ENDED_SHIFT;

  typedef struct packed {
    logic signed [S8_W-1:0] re;
    logic signed [S8_W-1:0] im;
  } s8_t;

  typedef s8_t [LANES-1:0] s8_lanes_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] re;
    logic signed [PROD_W-1:0] im;
  } prod_t;

  typedef struct packed {
    logic signed [BEAT_W-1:0] re;
    logic signed [BEAT_W-1:0] im;
  } beat_corr_t;

  // Round to the top eight bits, saturating the one code that overflows
  function automatic logic signed [S8_W-1:0] to_s8(input logic signed [SAMPLE_W-1:0] value);
    logic signed [SAMPLE_W:0] rounded;
    rounded = ((SAMPLE_W + 1)'(value) + (SAMPLE_W + 1)'(128)) >>> 8;
    if (rounded > (SAMPLE_W + 1)'(127)) return S8_W'(127);
    return signed'(rounded[S8_W-1:0]);
  endfunction

  // ==========================================================================
  // Fill count
  // ==========================================================================

  // Delayed values are taken as zero until their delay line has been
  // written once, so the running sums start clean after reset.
  logic [FILL_W-1:0] fill_q;
  logic              fill_sum;
  logic              fill_lag;
  logic              fill_corr;
  logic              fill_pow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (advance && fill_q != '1) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign fill_sum  = fill_q >= FILL_W'(SUM_DELAY);
  assign fill_lag  = fill_q > FILL_W'(PERIOD_BEATS);
  assign fill_corr = fill_q >= FILL_W'(SUM_DELAY + PERIOD_BEATS);
  assign fill_pow  = fill_q >= FILL_W'(SUM_DELAY + 2 * PERIOD_BEATS);

  // ==========================================================================
  // Lag-256 sample delay
  // ==========================================================================

  s8_t [LANES-1:0] s8_q;
  logic [LAG_W-1:0] lag_rdata;
  s8_lanes_t lag_s8;
  logic [$clog2(PERIOD_BEATS)-1:0] lag_ptr_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        s8_q[l].re <= to_s8(in_sample[l].re);
        s8_q[l].im <= to_s8(in_sample[l].im);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_ptr_q <= '0;
    end else if (advance) begin
      lag_ptr_q <= lag_ptr_q + 1'b1;
    end
  end

  amr_ram_1r1w #(
      .DEPTH(PERIOD_BEATS),
      .WIDTH(LAG_W)
  ) u_lag_ram (
      .clk  (clk),
      .we   (advance),
      .waddr(lag_ptr_q),
      .wdata(LAG_W'(s8_q)),
      .re   (advance),
      .raddr(lag_ptr_q + 1'b1),
      .rdata(lag_rdata)
  );

  assign lag_s8 = fill_lag ? s8_lanes_t'(lag_rdata) : s8_lanes_t'(0);

  // ==========================================================================
  // Products
  // ==========================================================================

  prod_t [LANES-1:0] prod_q;
  logic [LANES-1:0][PROD_W-1:0] pow_q;

  // The read issued one beat ago returns the sample 32 beats older than s8_q.
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        prod_q[l].re <= PROD_W'(s8_q[l].re * lag_s8[l].re) + PROD_W'(s8_q[l].im * lag_s8[l].im);
        prod_q[l].im <= PROD_W'(s8_q[l].im * lag_s8[l].re) - PROD_W'(s8_q[l].re * lag_s8[l].im);
        pow_q[l] <= unsigned'(PROD_W'(s8_q[l].re * s8_q[l].re) + PROD_W'(s8_q[l].im * s8_q[l].im));
      end
    end
  end

  // ==========================================================================
  // Beat sums
  // ==========================================================================

  beat_corr_t beat_corr_q;
  logic [BEAT_W-1:0] beat_pow_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      beat_corr_q.re <= BEAT_W'(prod_q[0].re) + BEAT_W'(prod_q[1].re) + BEAT_W'(prod_q[2].re)
                      + BEAT_W'(prod_q[3].re) + BEAT_W'(prod_q[4].re) + BEAT_W'(prod_q[5].re)
                      + BEAT_W'(prod_q[6].re) + BEAT_W'(prod_q[7].re);
      beat_corr_q.im <= BEAT_W'(prod_q[0].im) + BEAT_W'(prod_q[1].im) + BEAT_W'(prod_q[2].im)
                      + BEAT_W'(prod_q[3].im) + BEAT_W'(prod_q[4].im) + BEAT_W'(prod_q[5].im)
                      + BEAT_W'(prod_q[6].im) + BEAT_W'(prod_q[7].im);
      beat_pow_q <= BEAT_W'(pow_q[0]) + BEAT_W'(pow_q[1]) + BEAT_W'(pow_q[2]) + BEAT_W'(pow_q[3])
                  + BEAT_W'(pow_q[4]) + BEAT_W'(pow_q[5]) + BEAT_W'(pow_q[6]) + BEAT_W'(pow_q[7]);
    end
  end

  // ==========================================================================
  // Running sums
  // ==========================================================================

  // The correlation runs over 32 beats and the power over 64, so the power
  // covers both windows of the lag product.
  beat_corr_t [PERIOD_BEATS-1:0] corr_hist_q;
  logic [2*PERIOD_BEATS-1:0][BEAT_W-1:0] pow_hist_q;
  beat_corr_t corr_new;
  beat_corr_t corr_old;
  logic [BEAT_W-1:0] pow_new;
  logic [BEAT_W-1:0] pow_old;
  logic signed [CORR_W-1:0] corr_re_q;
  logic signed [CORR_W-1:0] corr_im_q;
  logic [POW_W-1:0] pow_sum_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int unsigned k = 0; k < PERIOD_BEATS - 1; k++) corr_hist_q[k] <= corr_hist_q[k+1];
      for (int unsigned k = 0; k < 2 * PERIOD_BEATS - 1; k++) pow_hist_q[k] <= pow_hist_q[k+1];
      corr_hist_q[PERIOD_BEATS-1]  <= beat_corr_q;
      pow_hist_q[2*PERIOD_BEATS-1] <= beat_pow_q;
    end
  end

  assign corr_new = fill_sum ? beat_corr_q : '0;
  assign pow_new  = fill_sum ? beat_pow_q : '0;
  assign corr_old = fill_corr ? corr_hist_q[0] : '0;
  assign pow_old  = fill_pow ? pow_hist_q[0] : '0;

  // The change of each sum is formed one beat ahead, so the loop holds a
  // single add.
  logic signed [CORR_W-1:0] delta_re_q;
  logic signed [CORR_W-1:0] delta_im_q;
  logic signed [POW_W:0]    delta_pow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_re_q  <= '0;
      delta_im_q  <= '0;
      delta_pow_q <= '0;
      corr_re_q   <= '0;
      corr_im_q   <= '0;
      pow_sum_q   <= '0;
    end else if (advance) begin
      delta_re_q  <= CORR_W'(corr_new.re) - CORR_W'(corr_old.re);
      delta_im_q  <= CORR_W'(corr_new.im) - CORR_W'(corr_old.im);
      delta_pow_q <= signed'((POW_W + 1)'(pow_new)) - signed'((POW_W + 1)'(pow_old));
      corr_re_q   <= corr_re_q + delta_re_q;
      corr_im_q   <= corr_im_q + delta_im_q;
      pow_sum_q   <= unsigned'(POW_W'(signed'((POW_W + 1)'(pow_sum_q)) + delta_pow_q));
    end
  end

  // ==========================================================================
  // Plateau test
  // ==========================================================================

  // |P| is taken as max + 3/8 min, within 7 % of the true magnitude. The
  // test is 2 |P| >= threshold / 2^16 x (power over both windows), with the
  // threshold product split in two to keep each multiply near 16 x 16.
  logic [CORR_W-1:0] abs_re;
  logic [CORR_W-1:0] abs_im;
  logic [CORR_W-1:0] mag_max;
  logic [CORR_W-1:0] mag_min;
  logic [MAG_W-1:0] mag_q;
  logic [THR_PROD_W-1:0] thr_high_q;
  logic [THR_PROD_W-1:0] thr_low_q;
  logic above_q;

  assign abs_re  = unsigned'(corr_re_q[CORR_W-1] ? -corr_re_q : corr_re_q);
  assign abs_im  = unsigned'(corr_im_q[CORR_W-1] ? -corr_im_q : corr_im_q);
  assign mag_max = abs_re > abs_im ? abs_re : abs_im;
  assign mag_min = abs_re > abs_im ? abs_im : abs_re;

  always_ff @(posedge clk) begin
    if (advance) begin
      mag_q <= mag_max + (mag_min >> 2) + (mag_min >> 3);
      thr_high_q <= (THR_PROD_W'(pow_sum_q[POW_W-1:POW_SPLIT]) * THR_PROD_W'(cfg.threshold))
                  << POW_SPLIT;
      thr_low_q <= THR_PROD_W'(pow_sum_q[POW_SPLIT-1:0]) * THR_PROD_W'(cfg.threshold);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= 1'b0;
    end else if (advance) begin
      above_q <= (THR_PROD_W + 1)'({mag_q, THR_SHIFT'(0)})
               >= (THR_PROD_W + 1)'(thr_high_q + thr_low_q);
    end
  end

  // ==========================================================================
  // Plateau run and hold
  // ==========================================================================

  // Once armed, any beat above the threshold renews the hold, so short dips
  // inside the plateau at low SNR do not disarm the detector.
  logic [ RUN_W-1:0] run_q;
  logic [HOLD_W-1:0] hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= '0;
      hold_q <= '0;
    end else if (advance) begin
      if (!above_q) run_q <= '0;
      else if (run_q != '1) run_q <= run_q + 1'b1;

      if (run_q >= cfg.plateau_min && above_q) hold_q <= HOLD_W'(HOLD_BEATS);
      else if (hold_q != '0 && above_q) hold_q <= HOLD_W'(HOLD_BEATS);
      else if (hold_q != '0) hold_q <= hold_q - 1'b1;
    end
  end

  assign lag_armed = hold_q != '0;

  // ==========================================================================
  // Sync end
  // ==========================================================================

  // Once every path's sync has ended, the period in the correlation window
  // has no periodic part, while a sync that runs on under the pair of an
  // earlier path keeps 2 |P| near the plateau. The flag is fixed at 3/16 of
  // the power, apart from the plateau threshold. It is registered after
  // mag_q, so it belongs to the window that ends two beats before the one at
  // the metric stage of amr_det_peak.
  logic [POW_W-1:0] pow_hold_q;
  logic             ended_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      pow_hold_q <= pow_sum_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q <= 1'b0;
    end else if (advance) begin
      ended_q <= {mag_q, ENDED_SHIFT'(0)} < ENDED_W'(pow_hold_q * ENDED_NUM);
    end
  end

  assign lag_ended = ended_q;

endmodule
