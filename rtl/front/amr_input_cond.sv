// ============================================================================
// amr_input_cond.sv : converter lanes, DC removal, gain and saturation
// ============================================================================

module amr_input_cond
  import amr_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  cfg_cond_t                              cfg,
    input  logic         [   LANES-1:0][ADC_W-1:0] adc_cond_i,
    input  logic         [   LANES-1:0][ADC_W-1:0] adc_cond_q,
    input  logic         [   LANES-1:0]            adc_cond_ovr,
    input  logic                                   ctrl_cond_dc_freeze,
    input  logic                                   ctrl_cond_sync_start,
    input  logic                                   det_cond_sync_valid,
    input  logic signed  [COARSE_W-1:0]            det_cond_sync_coarse,
    input  logic                                   ctrl_cond_gain_allow,
    input  logic                                   det_cond_armed,
    output logic                                   cond_radio_gain_req,
    output logic                                   cond_radio_gain_down,
    input  logic                                   radio_cond_gain_ack,
    output logic                                   cond_dp_valid,
    output sample_beat_t                           cond_dp_beat,
    output logic         [   LANES-1:0]            cond_regs_sat,
    output logic                                   cond_regs_gain_step
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================

  localparam int unsigned LATENCY = 5;
  localparam int unsigned CODE_SHIFT = SAMPLE_W - ADC_W;
  localparam int unsigned LANE_SUM_W = ADC_W + LANE_W;
  localparam int unsigned DC_FRAC = 16;
  localparam int unsigned DC_W = SAMPLE_W + DC_FRAC;
  localparam int unsigned DIFF_W = SAMPLE_W + 1;
  localparam int unsigned GAIN_FRAC = 8;
  localparam int unsigned GAIN_W = 12;
  localparam int unsigned COMP_W = 3;
  localparam int unsigned COMP_MAX = 2;
  localparam int unsigned MUL_W = DIFF_W + GAIN_W;
  localparam int unsigned PROD_W = MUL_W + COMP_MAX;
  localparam int unsigned SQ_W = 2 * ADC_W - 1;
  localparam int unsigned BEAT_POW_W = SQ_W + 1 + LANE_W;
  localparam int unsigned POW_DROP = 8;
  localparam int unsigned BLOCK_BEATS = 256;
  localparam int unsigned BLOCK_W = $clog2(BLOCK_BEATS);
  localparam int unsigned POW_ACC_W = BEAT_POW_W - POW_DROP + BLOCK_W;
  localparam int unsigned POW_SHIFT = 14;
  localparam int unsigned LEVEL_W = 12;
  localparam int unsigned SETTLE_W = 16;
  localparam int unsigned PERIODS = 7;
  localparam int unsigned PERIOD_BEATS = 32;
  localparam int unsigned SYNC_BEATS = PERIODS * PERIOD_BEATS;
  localparam int unsigned LEAD_RAM = 64;
  localparam int unsigned LEAD_PIPE = 5;
  localparam int unsigned SYNC_LEAD = LEAD_RAM + LEAD_PIPE;
  localparam int unsigned FILL_FULL = SYNC_LEAD + SYNC_BEATS;
  localparam int unsigned FILL_W = $clog2(FILL_FULL + 1);
  localparam int unsigned LEAD_AW = $clog2(LEAD_RAM);
  localparam int unsigned TAP_AW = $clog2(PERIOD_BEATS);
  localparam int unsigned PAIR_W = 2 * LANE_SUM_W;
  localparam int unsigned TAP_ROW_W = PERIODS * PAIR_W;
  localparam int unsigned PERIOD_W = LANE_SUM_W + $clog2(PERIOD_BEATS);
  localparam int unsigned KEEP_CYCLES = 293;
  localparam int unsigned KEEP_W = $clog2(KEEP_CYCLES + 1);

  localparam logic signed [ADC_W-1:0] ADC_MAX = {1'b0, {(ADC_W - 1) {1'b1}}};
  localparam logic signed [ADC_W-1:0] ADC_MIN = signed'({1'b1, {(ADC_W - 1) {1'b0}}});
  localparam logic signed [SAMPLE_W-1:0] OUT_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] OUT_MIN = signed'({1'b1, {(SAMPLE_W - 1) {1'b0}}});
  localparam logic signed [PROD_W-1:0] ROUND_HALF = PROD_W'(1 << (GAIN_FRAC - 1));
  localparam logic signed [COMP_W-1:0] COMP_HIGH = COMP_W'(COMP_MAX);
  localparam logic signed [COMP_W-1:0] COMP_LOW = -COMP_W'(COMP_MAX);
  localparam logic signed [DC_W:0] DC_HIGH = (DC_W + 1)'(ADC_MAX) <<< (CODE_SHIFT + DC_FRAC);
  localparam logic signed [DC_W:0] DC_LOW = (DC_W + 1)'(ADC_MIN) <<< (CODE_SHIFT + DC_FRAC);

  typedef struct packed {
    logic signed [ADC_W-1:0] re;
    logic signed [ADC_W-1:0] im;
  } adc_t;

  typedef struct packed {
    logic signed [DIFF_W-1:0] re;
    logic signed [DIFF_W-1:0] im;
  } diff_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] re;
    logic signed [PROD_W-1:0] im;
  } prod_t;

  // Gain rounding and saturation
  function automatic logic [SAMPLE_W:0] round_sat(input logic signed [PROD_W-1:0] value);
    logic signed [PROD_W-GAIN_FRAC:0] rounded;
    rounded = (PROD_W - GAIN_FRAC + 1)'((value + ROUND_HALF) >>> GAIN_FRAC);
    if (rounded > (PROD_W - GAIN_FRAC + 1)'(OUT_MAX)) return {1'b1, OUT_MAX};
    if (rounded < (PROD_W - GAIN_FRAC + 1)'(OUT_MIN)) return {1'b1, OUT_MIN};
    return {1'b0, rounded[SAMPLE_W-1:0]};
  endfunction

  // ==========================================================================
  // Valid
  // ==========================================================================

  // Pipeline fill after reset
  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], 1'b1};
    end
  end

  assign cond_dp_valid = valid_q[LATENCY-1];

  // ==========================================================================
  // Input register
  // ==========================================================================

  adc_t [LANES-1:0] adc_s1_q;
  logic [LANES-1:0] ovr_s1_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      adc_s1_q[l].re <= signed'(adc_cond_i[l]);
      adc_s1_q[l].im <= signed'(adc_cond_q[l]);
    end
    ovr_s1_q <= adc_cond_ovr;
  end

  // ==========================================================================
  // Gain-step compensation
  // ==========================================================================

  // The exponent is kept beside the converter beat, so a step that lands
  // with the beat sampled at its acknowledge is undone on that beat.
  logic                     step_acked;
  logic                     request_down;
  logic                     request_up;
  logic signed [COMP_W-1:0] comp_base;
  logic signed [COMP_W-1:0] comp_s1_q;
  logic signed [COMP_W-1:0] comp_s2_q;
  logic signed [COMP_W-1:0] comp_s3_q;
  logic                     step_land_q;
  logic                     step_land_down_q;

  // A raise in search takes the level change the step would have made
  assign comp_base = ctrl_cond_sync_start || ((request_down || request_up) && !ctrl_cond_dc_freeze)
                   ? '0 : comp_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_s1_q        <= '0;
      comp_s2_q        <= '0;
      comp_s3_q        <= '0;
      step_land_q      <= 1'b0;
      step_land_down_q <= 1'b0;
    end else begin
      if (step_acked) begin
        comp_s1_q <= cond_radio_gain_down ? comp_base + COMP_W'(1) : comp_base - COMP_W'(1);
      end else begin
        comp_s1_q <= comp_base;
      end
      comp_s2_q   <= comp_s1_q;
      comp_s3_q   <= comp_s2_q;
      step_land_q <= step_acked;
      if (step_acked) begin
        step_land_down_q <= cond_radio_gain_down;
      end
    end
  end

  // ==========================================================================
  // Converter flags, lane sums and power
  // ==========================================================================

  adc_t [LANES-1:0] adc_s2_q;
  logic [LANES-1:0] sat_s2_q;
  logic signed [LANE_SUM_W-1:0] lane_sum_re_q;
  logic signed [LANE_SUM_W-1:0] lane_sum_im_q;
  logic [LANES-1:0][SQ_W:0] square_q;

  always_ff @(posedge clk) begin
    adc_s2_q <= adc_s1_q;
    for (int unsigned l = 0; l < LANES; l++) begin
      sat_s2_q[l] <= ovr_s1_q[l] || adc_s1_q[l].re == ADC_MAX || adc_s1_q[l].re == ADC_MIN
                   || adc_s1_q[l].im == ADC_MAX || adc_s1_q[l].im == ADC_MIN;
      square_q[l] <= unsigned'((SQ_W + 1)'(adc_s1_q[l].re * adc_s1_q[l].re)
                   + (SQ_W + 1)'(adc_s1_q[l].im * adc_s1_q[l].im));
    end
    lane_sum_re_q <= LANE_SUM_W'(adc_s1_q[0].re) + LANE_SUM_W'(adc_s1_q[1].re)
                   + LANE_SUM_W'(adc_s1_q[2].re) + LANE_SUM_W'(adc_s1_q[3].re)
                   + LANE_SUM_W'(adc_s1_q[4].re) + LANE_SUM_W'(adc_s1_q[5].re)
                   + LANE_SUM_W'(adc_s1_q[6].re) + LANE_SUM_W'(adc_s1_q[7].re);
    lane_sum_im_q <= LANE_SUM_W'(adc_s1_q[0].im) + LANE_SUM_W'(adc_s1_q[1].im)
                   + LANE_SUM_W'(adc_s1_q[2].im) + LANE_SUM_W'(adc_s1_q[3].im)
                   + LANE_SUM_W'(adc_s1_q[4].im) + LANE_SUM_W'(adc_s1_q[5].im)
                   + LANE_SUM_W'(adc_s1_q[6].im) + LANE_SUM_W'(adc_s1_q[7].im);
  end

  // ==========================================================================
  // Sync-slot DC window
  // ==========================================================================

  // The window is seven sync periods long. At a report its period sums hold
  // the output beats from 290 to 67 cycles back, which leaves 36 beats of the
  // sync slot before it for echoes and 27 after it for late timing.
  logic [ FILL_W-1:0] fill_q;
  logic               lead_full;
  logic               sync_ready;
  logic [LEAD_AW-1:0] lead_ptr_q;
  logic [LEAD_AW-1:0] lead_raddr;
  logic [ TAP_AW-1:0] tap_ptr_q;
  logic [ TAP_AW-1:0] tap_raddr;
  logic [ PAIR_W-1:0] lead_wdata;
  logic [ PAIR_W-1:0] lead_rdata;

  assign lead_full  = fill_q >= FILL_W'(SYNC_LEAD);
  assign sync_ready = fill_q == FILL_W'(FILL_FULL);
  assign lead_raddr = lead_ptr_q + 1'b1;
  assign tap_raddr  = tap_ptr_q + 1'b1;
  assign lead_wdata = {lane_sum_re_q, lane_sum_im_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q     <= '0;
      lead_ptr_q <= '0;
      tap_ptr_q  <= '0;
    end else begin
      if (valid_q[1] && !sync_ready) begin
        fill_q <= fill_q + 1'b1;
      end
      lead_ptr_q <= lead_raddr;
      tap_ptr_q  <= tap_raddr;
    end
  end

  // Each memory reads the word after the one being written, so the read
  // data lags its input by exactly the memory depth.
  amr_ram_1r1w #(
      .DEPTH(LEAD_RAM),
      .WIDTH(PAIR_W)
  ) u_lead_ram (
      .clk  (clk),
      .we   (1'b1),
      .waddr(lead_ptr_q),
      .wdata(lead_wdata),
      .re   (1'b1),
      .raddr(lead_raddr),
      .rdata(lead_rdata)
  );

  // The last five beats of the lead delay are registers, so the memory
  // keeps a depth of a power of two.
  logic [LEAD_PIPE-1:0][PAIR_W-1:0] lead_pipe_q;

  always_ff @(posedge clk) begin
    lead_pipe_q <= {lead_pipe_q[LEAD_PIPE-2:0], lead_rdata};
  end

  // A row holds the beats 0, 32, ... 192 beats before its write. It is read
  // back 32 cycles later and written again one period further on, so the
  // eight period edges of the window come out of one memory.
  logic [  PERIODS:0][PAIR_W-1:0] tap;
  logic [PERIODS-1:0][PAIR_W-1:0] tap_rdata;
  logic [PERIODS-1:0][PAIR_W-1:0] tap_wdata;

  amr_ram_1r1w #(
      .DEPTH(PERIOD_BEATS),
      .WIDTH(TAP_ROW_W)
  ) u_window_ram (
      .clk  (clk),
      .we   (1'b1),
      .waddr(tap_ptr_q),
      .wdata(tap_wdata),
      .re   (1'b1),
      .raddr(tap_raddr),
      .rdata(tap_rdata)
  );

  // Entries not yet written after reset are replaced by zero.
  always_comb begin
    tap[0] = lead_full ? lead_pipe_q[LEAD_PIPE-1] : '0;
    for (int unsigned k = 1; k <= PERIODS; k++) begin
      tap[k] = fill_q >= FILL_W'(SYNC_LEAD + k * PERIOD_BEATS) ? tap_rdata[k-1] : '0;
    end
    for (int unsigned k = 0; k < PERIODS; k++) begin
      tap_wdata[k] = tap[k];
    end
  end

  // Period p = 0 is the earliest
  logic signed [PERIOD_W-1:0] period_re_q[PERIODS];
  logic signed [PERIOD_W-1:0] period_im_q[PERIODS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < PERIODS; p++) begin
        period_re_q[p] <= '0;
        period_im_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < PERIODS; p++) begin
        period_re_q[p] <= period_re_q[p]
                        + PERIOD_W'(signed'(tap[PERIODS-1-p][PAIR_W-1:LANE_SUM_W]))
                        - PERIOD_W'(signed'(tap[PERIODS-p][PAIR_W-1:LANE_SUM_W]));
        period_im_q[p] <= period_im_q[p]
                        + PERIOD_W'(signed'(tap[PERIODS-1-p][LANE_SUM_W-1:0]))
                        - PERIOD_W'(signed'(tap[PERIODS-p][LANE_SUM_W-1:0]));
      end
    end
  end

  // ==========================================================================
  // Fit
  // ==========================================================================

  logic                   fit_start;
  logic                   fit_valid;
  logic signed [DC_W-1:0] fit_dc_re;
  logic signed [DC_W-1:0] fit_dc_im;

  amr_cond_dc_fit #(
      .PERIOD_W(PERIOD_W),
      .DC_W    (DC_W)
  ) u_fit (
      .clk       (clk),
      .rst_n     (rst_n),
      .fit_start (fit_start),
      .det_coarse(det_cond_sync_coarse),
      .period_re (period_re_q),
      .period_im (period_im_q),
      .fit_valid (fit_valid),
      .fit_dc_re (fit_dc_re),
      .fit_dc_im (fit_dc_im)
  );

  // ==========================================================================
  // DC estimate
  // ==========================================================================

  // In search the IIR tracks the lane mean m (twice the lane sum in output
  // units) as dc += (m - dc) / 2^dc_shift, written as dc - dc / 2^k + m / 2^k
  // so that the loop holds one three-input add. A detector report loads the
  // fit 16 cycles later, even while the IIR is frozen. A step that lands
  // while the fit runs drops its load, because the fit's window was measured
  // at the old gain.
  logic signed [  DC_W-1:0] dc_re_q;
  logic signed [  DC_W-1:0] dc_im_q;
  logic signed [  DC_W-1:0] mean_re;
  logic signed [  DC_W-1:0] mean_im;
  logic                     dc_report;
  logic                     dc_keep;
  logic                     dc_load;
  logic                     dc_pending_q;
  logic                     dc_update;
  logic        [KEEP_W-1:0] keep_q;

  // Step scaling
  function automatic logic signed [DC_W-1:0] dc_scale(input logic signed [DC_W-1:0] value,
                                                      input logic down);
    logic signed [DC_W:0] doubled;
    doubled = (DC_W + 1)'(value) <<< 1;
    if (down) return value >>> 1;
    if (doubled > DC_HIGH) return DC_W'(DC_HIGH);
    if (doubled < DC_LOW) return DC_W'(DC_LOW);
    return DC_W'(doubled);
  endfunction

  // A report up to 293 cycles after a landing has a window that mixes two
  // offsets or ends before the step, and keeps the scaled estimate instead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q <= '0;
    end else if (step_land_q) begin
      keep_q <= KEEP_W'(KEEP_CYCLES);
    end else if (keep_q != '0) begin
      keep_q <= keep_q - 1'b1;
    end
  end

  assign mean_re   = signed'({lane_sum_re_q, 1'b0, DC_FRAC'(0)});
  assign mean_im   = signed'({lane_sum_im_q, 1'b0, DC_FRAC'(0)});
  assign dc_report = det_cond_sync_valid && sync_ready;
  assign dc_keep   = step_land_q || keep_q != '0;
  assign fit_start = dc_report;
  assign dc_load   = fit_valid && dc_pending_q;
  assign dc_update = valid_q[1] && !ctrl_cond_dc_freeze && !dc_report && !dc_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_pending_q <= 1'b0;
    end else if (dc_report) begin
      dc_pending_q <= !dc_keep;
    end else if (step_land_q || fit_valid) begin
      dc_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_re_q <= '0;
      dc_im_q <= '0;
    end else if (!cfg.dc_enable) begin
      dc_re_q <= '0;
      dc_im_q <= '0;
    end else if (step_land_q) begin
      dc_re_q <= dc_scale(dc_re_q, step_land_down_q);
      dc_im_q <= dc_scale(dc_im_q, step_land_down_q);
    end else if (dc_load) begin
      dc_re_q <= fit_dc_re;
      dc_im_q <= fit_dc_im;
    end else if (dc_update) begin
      dc_re_q <= dc_re_q - (dc_re_q >>> cfg.dc_shift) + (mean_re >>> cfg.dc_shift);
      dc_im_q <= dc_im_q - (dc_im_q >>> cfg.dc_shift) + (mean_im >>> cfg.dc_shift);
    end
  end

  // ==========================================================================
  // DC removal
  // ==========================================================================

  // The estimate stays inside the range of the lane means, so rounding it to
  // whole output units cannot overflow.
  diff_t [LANES-1:0] diff_s3_q;
  logic [LANES-1:0] sat_s3_q;
  logic signed [SAMPLE_W-1:0] dc_re_round;
  logic signed [SAMPLE_W-1:0] dc_im_round;

  assign dc_re_round = signed'(dc_re_q[DC_W-1:DC_FRAC] + SAMPLE_W'(dc_re_q[DC_FRAC-1]));
  assign dc_im_round = signed'(dc_im_q[DC_W-1:DC_FRAC] + SAMPLE_W'(dc_im_q[DC_FRAC-1]));

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      diff_s3_q[l].re <= DIFF_W'(signed'({adc_s2_q[l].re, CODE_SHIFT'(0)})) - DIFF_W'(dc_re_round);
      diff_s3_q[l].im <= DIFF_W'(signed'({adc_s2_q[l].im, CODE_SHIFT'(0)})) - DIFF_W'(dc_im_round);
    end
    sat_s3_q <= sat_s2_q;
  end

  // ==========================================================================
  // Gain
  // ==========================================================================

  // The compensation scales the product before the single rounding of
  // stage 5. A right shift here gives the same result as rounding at a
  // lower bit, because the dropped bits lie below the rounding point.
  function automatic logic signed [PROD_W-1:0] comp_shift(input logic signed [MUL_W-1:0] value,
                                                          input logic signed [COMP_W-1:0] comp);
    case (comp)
      3'sd2:   return PROD_W'(value) <<< 2;
      3'sd1:   return PROD_W'(value) <<< 1;
      -3'sd1:  return PROD_W'(value) >>> 1;
      -3'sd2:  return PROD_W'(value) >>> 2;
      default: return PROD_W'(value);
    endcase
  endfunction

  prod_t [LANES-1:0] prod_s4_q;
  logic [LANES-1:0] sat_s4_q;
  logic signed [GAIN_W:0] gain_signed;
  logic signed [MUL_W-1:0] mul_re[LANES];
  logic signed [MUL_W-1:0] mul_im[LANES];

  assign gain_signed = signed'({1'b0, cfg.gain});

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      mul_re[l] = MUL_W'(diff_s3_q[l].re) * MUL_W'(gain_signed);
      mul_im[l] = MUL_W'(diff_s3_q[l].im) * MUL_W'(gain_signed);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      prod_s4_q[l].re <= comp_shift(mul_re[l], comp_s3_q);
      prod_s4_q[l].im <= comp_shift(mul_im[l], comp_s3_q);
    end
    sat_s4_q <= sat_s3_q;
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  logic [LANES-1:0][SAMPLE_W:0] out_re;
  logic [LANES-1:0][SAMPLE_W:0] out_im;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      out_re[l] = round_sat(prod_s4_q[l].re);
      out_im[l] = round_sat(prod_s4_q[l].im);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      cond_dp_beat.sample[l].re <= signed'(out_re[l][SAMPLE_W-1:0]);
      cond_dp_beat.sample[l].im <= signed'(out_im[l][SAMPLE_W-1:0]);
      cond_dp_beat.sat[l]       <= sat_s4_q[l] || out_re[l][SAMPLE_W] || out_im[l][SAMPLE_W];
    end
    cond_dp_beat.unc <= '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_regs_sat <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        cond_regs_sat[l] <= valid_q[LATENCY-2]
                          && (sat_s4_q[l] || out_re[l][SAMPLE_W] || out_im[l][SAMPLE_W]);
      end
    end
  end

  // ==========================================================================
  // Power over a block
  // ==========================================================================

  // The power figure is the mean of I^2 + Q^2 over 2,048 samples in units of
  // 2,048 code^2, taken from the converter codes before any correction.
  logic [         BEAT_POW_W-1:0] beat_pow_sum;
  logic [BEAT_POW_W-POW_DROP-1:0] beat_pow_q;
  logic [           POW_DROP-1:0] pow_fraction_unused;
  logic [          POW_ACC_W-1:0] pow_acc_q;
  logic [            BLOCK_W-1:0] block_q;
  logic                           block_end;
  logic [            LEVEL_W-1:0] pow_level_q;
  logic                           pow_ready_q;
  logic                           measuring;
  logic [           SETTLE_W-1:0] settle_q;
  logic [          POW_ACC_W-1:0] pow_next;
  logic [POW_ACC_W-POW_SHIFT-1:0] pow_scaled;

  assign beat_pow_sum = BEAT_POW_W'(square_q[0]) + BEAT_POW_W'(square_q[1])
                      + BEAT_POW_W'(square_q[2]) + BEAT_POW_W'(square_q[3])
                      + BEAT_POW_W'(square_q[4]) + BEAT_POW_W'(square_q[5])
                      + BEAT_POW_W'(square_q[6]) + BEAT_POW_W'(square_q[7]);

  assign pow_fraction_unused = beat_pow_sum[POW_DROP-1:0];

  always_ff @(posedge clk) begin
    beat_pow_q <= beat_pow_sum[BEAT_POW_W-1:POW_DROP];
  end

  // A block starts after the settle time and runs while no request is open.
  assign measuring  = valid_q[2] && settle_q == '0 && !cond_radio_gain_req;
  assign block_end  = measuring && block_q == '1;
  assign pow_next   = pow_acc_q + POW_ACC_W'(beat_pow_q);
  assign pow_scaled = pow_next[POW_ACC_W-1:POW_SHIFT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q     <= '0;
      pow_acc_q   <= '0;
      pow_level_q <= '0;
      pow_ready_q <= 1'b0;
    end else begin
      pow_ready_q <= 1'b0;
      if (!measuring) begin
        block_q   <= '0;
        pow_acc_q <= '0;
      end else if (block_end) begin
        block_q     <= '0;
        pow_acc_q   <= '0;
        pow_ready_q <= 1'b1;
        pow_level_q <= pow_scaled[LEVEL_W] ? '1 : pow_scaled[LEVEL_W-1:0];
      end else begin
        block_q   <= block_q + 1'b1;
        pow_acc_q <= pow_next;
      end
    end
  end

  // ==========================================================================
  // Gain-step handshake
  // ==========================================================================

  logic request_ready;
  logic down_limited;
  logic up_limited;

  // Outside search a direction whose step would take the exponent past its
  // bound waits for the next sync slot.
  assign step_acked = cond_radio_gain_req && radio_cond_gain_ack;
  assign request_ready = !cond_radio_gain_req && pow_ready_q && cfg.gain_step_enable
                       && ctrl_cond_gain_allow && !det_cond_armed && settle_q == '0;
  assign down_limited = ctrl_cond_dc_freeze && comp_s1_q == COMP_HIGH;
  assign up_limited = ctrl_cond_dc_freeze && comp_s1_q == COMP_LOW;
  assign request_down = request_ready && pow_level_q > cfg.gain_high && !down_limited;
  assign request_up = request_ready && pow_level_q <= cfg.gain_high && pow_level_q < cfg.gain_low
                    && !up_limited;
  assign cond_regs_gain_step = step_land_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_radio_gain_req  <= 1'b0;
      cond_radio_gain_down <= 1'b0;
      settle_q             <= '0;
    end else begin
      if (step_acked) begin
        cond_radio_gain_req <= 1'b0;
      end else if (request_down) begin
        cond_radio_gain_req  <= 1'b1;
        cond_radio_gain_down <= 1'b1;
      end else if (request_up) begin
        cond_radio_gain_req  <= 1'b1;
        cond_radio_gain_down <= 1'b0;
      end

      if (step_acked) settle_q <= cfg.gain_settle;
      else if (settle_q != '0) settle_q <= settle_q - 1'b1;
    end
  end

endmodule
