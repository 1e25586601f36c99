// ============================================================================
// amr_channel_est.sv : least-squares channel estimate and store
// ============================================================================

module amr_channel_est
  import amr_pkg::*;
  import amr_seq_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  cfg_eq_t    cfg,
    input  logic       fft_ch_valid,
    input  tone_beat_t fft_ch_beat,
    output logic       ch_eq_valid,
    output ch_beat_t   ch_eq_beat,
    output logic       ch_regs_corrected,
    output logic       ch_regs_uncorrectable,
    output logic       ch_regs_refresh_skipped
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned EST_W = 18;
  localparam int unsigned ROT_W = EST_W + 1;
  localparam int unsigned ANG_W = 16;
  localparam int unsigned ROT_LATENCY = EST_W + 5;
  localparam int unsigned ERR_W = 16;
  localparam int unsigned HALF_BEATS = TONE_BEATS / 2;
  localparam int unsigned TEMP_AW = $clog2(HALF_BEATS);
  localparam int unsigned TEMP_W = TONES_PER_BEAT * (2 * EST_W + 1);
  localparam int unsigned BEAT_W = $clog2(TONE_BEATS);
  localparam int unsigned PILOT_IDX_W = 6;

  // Lookups wait this many cycles, so that the header pilots read after the
  // last CE tone is stored and the data of the symbol before a midamble has
  // been read before the pair reads the store.
  localparam int unsigned LOOKUP_DELAY = 44;

  // Noise from the 5-tap residual: 1112 interior tones, residual power
  // 46/64 of the noise, squares taken 2^-6. Scale in Q16.
  localparam int unsigned NOISE_DROP = 6;
  localparam int unsigned NOISE_SCALE = 5248;
  localparam int unsigned NOISE_ACC_W = 40;

  // Pass kinds on the estimation path
  typedef enum logic [1:0] {
    PASS_CE    = 2'd0,
    PASS_PAIR  = 2'd1,
    PASS_WRITE = 2'd2
  } pass_e;

  typedef struct packed {
    pass_e                                     kind;
    logic                                      first;
    logic                                      last;
    logic [TONE_IDX_W-1:0]                     active;
    logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] k;
    logic [TONES_PER_BEAT-1:0]                 pilot;
  } est_side_t;

  localparam int unsigned SIDE_W = $bits(est_side_t);

  typedef logic signed [EST_W-1:0] est_t;
  typedef logic signed [ROT_W-1:0] rot_t;

  localparam logic signed [ROT_W+1:0] EST_MAX = (ROT_W + 2)'((1 << (EST_W - 1)) - 1);
  localparam logic signed [ROT_W-1:0] TONE_MAX = ROT_W'((1 << (TONE_W - 1)) - 1);

  function automatic est_t saturate_est(input logic signed [ROT_W+1:0] value);
    if (value > EST_MAX) return est_t'(EST_MAX);
    if (value < -EST_MAX) return est_t'(-EST_MAX);
    return est_t'(value);
  endfunction

  function automatic logic signed [TONE_W-1:0] saturate_tone(input rot_t value);
    if (value > TONE_MAX) return TONE_W'(TONE_MAX);
    if (value < -TONE_MAX) return TONE_W'(-TONE_MAX);
    return TONE_W'(value);
  endfunction

  // Pilot tones by |k|, a constant table built at elaboration
  function automatic logic [1023:0] pilot_map();
    logic [1023:0] map;
    for (int m = 0; m < 1024; m++) begin
      map[m] = (m >= 10) && (m <= 550) && ((m - 10) % 20 == 0);
    end
    return map;
  endfunction

  localparam logic [1023:0] PILOT_MAP = pilot_map();

  // Sequences padded to the reach of their indices
  localparam logic [2047:0] CE_SIGN_PAD = 2048'(CE_SIGN);
  localparam logic [1023:0] TRAIN_SIGN_PAD = 1024'(TRAIN_SIGN);

  function automatic logic is_pilot(input logic [TONE_IDX_W-1:0] k);
    logic [9:0] magnitude;
    magnitude = k[TONE_IDX_W-1] ? (~k[9:0] + 10'd1) : k[9:0];
    return PILOT_MAP[magnitude];
  endfunction

  // Back-off ramp, k times the back-off over N turns
  function automatic logic [ANG_W-1:0] ramp_angle(input logic [TONE_IDX_W-1:0] k,
                                                  input logic [7:0] backoff);
    logic signed [TONE_IDX_W+8:0] product;
    product = $signed(k) * $signed({1'b0, backoff});
    return ANG_W'(product <<< (ANG_W - FFT_LOG2));
  endfunction

  // ==========================================================================
  // Input and symbol information
  // ==========================================================================

  sym_info_t               info_q;
  sym_info_t               info;
  logic       [BEAT_W-1:0] beat_q;
  logic       [BEAT_W-1:0] beat;
  slot_type_e              slot;
  logic                    sym_bad;
  logic                    ce_valid_q;
  logic                    ce_stored_q;
  logic       [ EXP_W-1:0] ce_exp_q;
  logic       [       7:0] backoff_q;

  always_comb begin
    info    = fft_ch_beat.first ? fft_ch_beat.info : info_q;
    beat    = fft_ch_beat.first ? '0 : beat_q + BEAT_W'(1);
    slot    = info.desc.slot_type;
    sym_bad = info.flagged || info.overflow || info.desc.erase;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q      <= '0;
      beat_q      <= '0;
      ce_valid_q  <= 1'b0;
      ce_stored_q <= 1'b0;
      ce_exp_q    <= '0;
      backoff_q   <= '0;
    end else if (fft_ch_valid) begin
      info_q <= info;
      beat_q <= beat;
      if (fft_ch_beat.first && (slot == SLOT_CE || slot == SLOT_PAIR)) begin
        backoff_q <= info.desc.backoff;
      end
      if (fft_ch_beat.first && slot == SLOT_CE) begin
        ce_valid_q <= !sym_bad;
        if (!sym_bad) begin
          ce_stored_q <= 1'b1;
          ce_exp_q    <= info.exponent;
        end
      end
    end
  end

  // ==========================================================================
  // Least squares
  // ==========================================================================

  logic                             pair_half;
  logic                             est_in;
  logic signed [               5:0] exp_diff;
  est_t        [TONES_PER_BEAT-1:0] ls_re;
  est_t        [TONES_PER_BEAT-1:0] ls_im;
  est_side_t                        ls_side;

  // Only the populated half of a midamble T1 window is estimated.
  assign pair_half = info.desc.lower_half ? (beat < BEAT_W'(HALF_BEATS)) : (beat >= BEAT_W'(HALF_BEATS));
  assign est_in = fft_ch_valid && ((slot == SLOT_CE && !sym_bad) ||
                                   (slot == SLOT_PAIR && info.desc.midamble && pair_half));
  assign exp_diff = $signed({2'b0, info.exponent}) - $signed({2'b0, ce_exp_q});

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic        [TONE_IDX_W-1:0] active;
      logic signed [TONE_IDX_W-1:0] k;
      logic        [TONE_IDX_W-1:0] magnitude;
      logic                         negate;
      logic signed [     EST_W+8:0] re;
      logic signed [     EST_W+8:0] im;
      active    = TONE_IDX_W'(beat) * TONE_IDX_W'(TONES_PER_BEAT) + TONE_IDX_W'(l);
      k         = $signed(fft_ch_beat.k[l]);
      magnitude = k[TONE_IDX_W-1] ? TONE_IDX_W'(-k) : TONE_IDX_W'(k);
      if (slot == SLOT_CE) begin
        negate = CE_SIGN_PAD[active];
        re     = (EST_W + 9)'(fft_ch_beat.tone[l].re);
        im     = (EST_W + 9)'(fft_ch_beat.tone[l].im);
      end else begin
        // Training tones are brought to the CE symbol's exponent
        negate = TRAIN_SIGN_PAD[10'(magnitude-TONE_IDX_W'(1))];
        if (exp_diff >= 0) begin
          re = (EST_W + 9)'(fft_ch_beat.tone[l].re) <<< exp_diff[2:0];
          im = (EST_W + 9)'(fft_ch_beat.tone[l].im) <<< exp_diff[2:0];
        end else begin
          re = (EST_W + 9)'(fft_ch_beat.tone[l].re) >>> 3'(-exp_diff);
          im = (EST_W + 9)'(fft_ch_beat.tone[l].im) >>> 3'(-exp_diff);
        end
      end
      ls_re[l] <= saturate_est((ROT_W + 2)'(negate ? -re : re));
      ls_im[l] <= saturate_est((ROT_W + 2)'(negate ? -im : im));
    end
    ls_side.kind <= (slot == SLOT_CE) ? PASS_CE : PASS_PAIR;
    ls_side.first <= (beat == '0) || (slot != SLOT_CE && beat == BEAT_W'(HALF_BEATS));
    ls_side.last   <= (beat == BEAT_W'(TONE_BEATS - 1)) || (slot != SLOT_CE && beat == BEAT_W'(HALF_BEATS - 1));
    ls_side.active <= TONE_IDX_W'(beat) * TONE_IDX_W'(TONES_PER_BEAT);
    ls_side.k <= fft_ch_beat.k;
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      ls_side.pilot[l] <= is_pilot(fft_ch_beat.k[l]);
    end
  end

  logic ls_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_valid_q <= 1'b0;
    end else begin
      ls_valid_q <= est_in;
    end
  end

  // ==========================================================================
  // Back-off ramp removal
  // ==========================================================================

  rot_t [TONES_PER_BEAT-1:0] derot_re;
  rot_t [TONES_PER_BEAT-1:0] derot_im;
  logic [TONES_PER_BEAT-1:0] derot_valid;
  est_side_t [ROT_LATENCY-1:0] derot_side_q;

  for (genvar l = 0; l < TONES_PER_BEAT; l++) begin : g_derot
    amr_cordic_rot #(
        .IN_W (EST_W),
        .ANG_W(ANG_W)
    ) u_rot (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ls_valid_q),
        .in_x     (ls_re[l]),
        .in_y     (ls_im[l]),
        .in_angle (ramp_angle(ls_side.k[l], backoff_q)),
        .out_valid(derot_valid[l]),
        .out_x    (derot_re[l]),
        .out_y    (derot_im[l])
    );
  end

  always_ff @(posedge clk) begin
    derot_side_q <= {derot_side_q[ROT_LATENCY-2:0], ls_side};
  end

  // Valid beside the side information, to check the rotator latency
  logic [ROT_LATENCY-1:0] derot_valid_q;
  logic                   derot_side_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derot_valid_q <= '0;
    end else begin
      derot_valid_q <= {derot_valid_q[ROT_LATENCY-2:0], ls_valid_q};
    end
  end

  assign derot_side_valid_q = derot_valid_q[ROT_LATENCY-1];

  // ==========================================================================
  // Smoothing
  // ==========================================================================

  logic                                        smooth_valid;
  logic        [    TONE_IDX_W-1:0]            smooth_active;
  rot_t        [TONES_PER_BEAT-1:0]            smooth_re;
  rot_t        [TONES_PER_BEAT-1:0]            smooth_im;
  logic signed [TONES_PER_BEAT-1:0][ERR_W-1:0] smooth_err_re;
  logic signed [TONES_PER_BEAT-1:0][ERR_W-1:0] smooth_err_im;
  logic        [TONES_PER_BEAT-1:0]            smooth_interior;
  logic        [        SIDE_W-1:0]            smooth_side_bits;
  est_side_t                                   smooth_side;
  logic        [    TONE_IDX_W-1:0]            smooth_unused_active;

  amr_ch_smooth #(
      .IN_W  (ROT_W),
      .SIDE_W(SIDE_W)
  ) u_smooth (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (cfg.smooth_enable),
      .in_valid    (derot_valid[0]),
      .in_active   (derot_side_q[ROT_LATENCY-1].active),
      .in_re       (derot_re),
      .in_im       (derot_im),
      .in_side     (derot_side_q[ROT_LATENCY-1]),
      .out_valid   (smooth_valid),
      .out_active  (smooth_unused_active),
      .out_re      (smooth_re),
      .out_im      (smooth_im),
      .out_err_re  (smooth_err_re),
      .out_err_im  (smooth_err_im),
      .out_interior(smooth_interior),
      .out_side    (smooth_side_bits)
  );

  assign smooth_side   = est_side_t'(smooth_side_bits);
  assign smooth_active = smooth_side.active;

  // ==========================================================================
  // Noise variance
  // ==========================================================================

  logic [   NOISE_ACC_W-1:0]       noise_beat_q;
  logic                            noise_beat_valid_q;
  logic                            noise_beat_last_q;
  logic                            noise_beat_first_q;
  logic [   NOISE_ACC_W-1:0]       noise_acc_q;
  logic                            noise_done_q;
  logic [              15:0]       noise_mant_q;
  logic [               5:0]       noise_exp_q;
  logic                            noise_norm_q;
  logic [              28:0]       noise_prod_q;
  logic [               5:0]       noise_prod_exp_q;
  logic                            noise_prod_q_valid;
  logic [              15:0]       noise_var_q;

  // Squares, lane sums, pair sums and the beat sum, one stage each
  logic [TONES_PER_BEAT-1:0][31:0] noise_re_sq_q;
  logic [TONES_PER_BEAT-1:0][31:0] noise_im_sq_q;
  logic [TONES_PER_BEAT-1:0][31:0] noise_lane_q;
  logic [               1:0][32:0] noise_pair_q;
  logic [               2:0]       noise_side_valid_q;
  logic [               2:0]       noise_side_first_q;
  logic [               2:0]       noise_side_last_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic signed [ERR_W-1:0] err_re;
      logic signed [ERR_W-1:0] err_im;
      err_re = $signed(smooth_err_re[l]);
      err_im = $signed(smooth_err_im[l]);
      noise_re_sq_q[l] <= smooth_interior[l] ? 32'(err_re * err_re) : '0;
      noise_im_sq_q[l] <= smooth_interior[l] ? 32'(err_im * err_im) : '0;
      noise_lane_q[l]  <= (noise_re_sq_q[l] + noise_im_sq_q[l]) >> NOISE_DROP;
    end
    noise_pair_q[0] <= 33'(noise_lane_q[0]) + 33'(noise_lane_q[1]);
    noise_pair_q[1] <= 33'(noise_lane_q[2]) + 33'(noise_lane_q[3]);
    noise_beat_q    <= NOISE_ACC_W'(noise_pair_q[0]) + NOISE_ACC_W'(noise_pair_q[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_side_valid_q <= '0;
      noise_side_first_q <= '0;
      noise_side_last_q  <= '0;
      noise_beat_valid_q <= 1'b0;
      noise_beat_last_q  <= 1'b0;
      noise_beat_first_q <= 1'b0;
      noise_acc_q        <= '0;
      noise_done_q       <= 1'b0;
      noise_norm_q       <= 1'b0;
      noise_mant_q       <= '0;
      noise_exp_q        <= '0;
      noise_prod_q       <= '0;
      noise_prod_exp_q   <= '0;
      noise_prod_q_valid <= 1'b0;
      noise_var_q        <= '0;
    end else begin
      noise_side_valid_q <= {noise_side_valid_q[1:0], smooth_valid && smooth_side.kind == PASS_CE};
      noise_side_first_q <= {noise_side_first_q[1:0], smooth_side.first};
      noise_side_last_q  <= {noise_side_last_q[1:0], smooth_side.last};
      noise_beat_valid_q <= noise_side_valid_q[2];
      noise_beat_last_q  <= noise_side_last_q[2];
      noise_beat_first_q <= noise_side_first_q[2];
      if (noise_beat_valid_q) begin
        noise_acc_q <= (noise_beat_first_q ? '0 : noise_acc_q) + noise_beat_q;
      end
      noise_done_q <= noise_beat_valid_q && noise_beat_last_q;

      // Mantissa of the sum, then the scale
      noise_norm_q <= noise_done_q;
      if (noise_done_q) begin
        logic [5:0] msb;
        msb = '0;
        for (int unsigned i = 0; i < NOISE_ACC_W; i++) begin
          if (noise_acc_q[i]) msb = 6'(i);
        end
        noise_exp_q  <= (msb > 6'd15) ? msb - 6'd15 : '0;
        noise_mant_q <= 16'(noise_acc_q >> ((msb > 6'd15) ? msb - 6'd15 : 6'd0));
      end
      noise_prod_q_valid <= noise_norm_q;
      if (noise_norm_q) begin
        noise_prod_q     <= noise_mant_q * 13'(NOISE_SCALE);
        noise_prod_exp_q <= noise_exp_q;
      end
      if (noise_prod_q_valid) begin
        noise_var_q <= noise_float(noise_prod_q, noise_prod_exp_q);
      end
    end
  end

  // Variance as mant x 2^exp (11-bit mantissa, 5-bit exponent) in squared
  // mantissa units of the CE symbol. The scale already holds the 2^6 of the
  // dropped bits, so the product carries 2^(exp - 16).
  function automatic logic [15:0] noise_float(input logic [28:0] product, input logic [5:0] exp_in);
    int unsigned msb;
    int          exp_out;
    int unsigned shift;
    msb = 0;
    for (int unsigned i = 0; i < 29; i++) begin
      if (product[i]) msb = i;
    end
    shift   = (msb > 10) ? msb - 10 : 0;
    exp_out = int'(exp_in) - 16 + int'(shift);
    if (exp_out < 0) begin
      shift   = shift + unsigned'(-exp_out);
      exp_out = 0;
    end
    if (exp_out > 31) return 16'hFFFF;
    return {5'(exp_out), 11'(product >> shift)};
  endfunction

  // ==========================================================================
  // Temporary half store for a midamble
  // ==========================================================================

  logic                      temp_we;
  logic                      temp_re;
  logic [       TEMP_AW-1:0] temp_wr_addr;
  logic [       TEMP_AW-1:0] temp_rd_addr;
  logic [        TEMP_W-1:0] temp_wdata;
  logic [        TEMP_W-1:0] temp_rdata;
  est_t [TONES_PER_BEAT-1:0] smooth_sat_re;
  est_t [TONES_PER_BEAT-1:0] smooth_sat_im;

  always_comb begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      smooth_sat_re[l] = saturate_est((ROT_W + 2)'(smooth_re[l]));
      smooth_sat_im[l] = saturate_est((ROT_W + 2)'(smooth_im[l]));
      temp_wdata[l*(2*EST_W+1)+:(2*EST_W+1)] = {
        smooth_side.pilot[l], smooth_sat_re[l], smooth_sat_im[l]
      };
    end
  end

  assign temp_we = smooth_valid && smooth_side.kind == PASS_PAIR;
  assign temp_wr_addr = TEMP_AW'((smooth_active >> 2) >= TONE_IDX_W'(HALF_BEATS) ?
                                 (smooth_active >> 2) - TONE_IDX_W'(HALF_BEATS) : (smooth_active >> 2));

  amr_ram_sp #(
      .DEPTH(HALF_BEATS),
      .WIDTH(TEMP_W)
  ) u_temp (
      .clk  (clk),
      .en   (temp_we || temp_re),
      .we   (temp_we),
      .addr (temp_we ? temp_wr_addr : temp_rd_addr),
      .wdata(temp_wdata),
      .rdata(temp_rdata)
  );

  // ==========================================================================
  // Refresh control
  // ==========================================================================

  logic                      t1_bad_q;
  logic                      lower_q;
  logic                      pair_seen_q;
  logic                      theta_ready_q;
  logic signed [  ANG_W-1:0] theta_q;
  logic                      refresh_armed_q;
  logic                      refresh_run_q;
  logic        [TEMP_AW-1:0] refresh_addr_q;
  logic                      refresh_rd_q;
  logic        [TEMP_AW-1:0] refresh_rd_addr_q;
  logic                      refresh_last_q;
  logic                      skip_pulse_q;
  logic                      t2_first;
  logic                      refresh_ok;
  logic                      theta_valid;
  logic signed [  ANG_W-1:0] theta;

  assign t2_first   = fft_ch_valid && fft_ch_beat.first && slot == SLOT_PAIR2 && info.desc.midamble;
  assign refresh_ok = pair_seen_q && !t1_bad_q && !sym_bad && ce_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_bad_q        <= 1'b0;
      lower_q         <= 1'b0;
      pair_seen_q     <= 1'b0;
      theta_ready_q   <= 1'b0;
      theta_q         <= '0;
      refresh_armed_q <= 1'b0;
      refresh_run_q   <= 1'b0;
      refresh_addr_q  <= '0;
      skip_pulse_q    <= 1'b0;
    end else begin
      skip_pulse_q <= 1'b0;

      // T1 of a midamble
      if (fft_ch_valid && fft_ch_beat.first && slot == SLOT_PAIR && info.desc.midamble) begin
        t1_bad_q        <= sym_bad;
        lower_q         <= info.desc.lower_half;
        pair_seen_q     <= 1'b1;
        theta_ready_q   <= 1'b0;
        refresh_armed_q <= 1'b0;
      end

      // T2 decides
      if (t2_first) begin
        pair_seen_q     <= 1'b0;
        refresh_armed_q <= refresh_ok;
        skip_pulse_q    <= pair_seen_q && ce_valid_q && !refresh_ok;
      end

      if (theta_valid) begin
        theta_ready_q <= 1'b1;
        theta_q       <= theta;
      end

      // Second pass, one temporary word a cycle
      if (refresh_armed_q && theta_ready_q && !refresh_run_q) begin
        refresh_run_q   <= 1'b1;
        refresh_addr_q  <= '0;
        refresh_armed_q <= 1'b0;
      end else if (refresh_run_q) begin
        refresh_addr_q <= refresh_addr_q + TEMP_AW'(1);
        if (refresh_addr_q == TEMP_AW'(HALF_BEATS - 1)) begin
          refresh_run_q <= 1'b0;
        end
      end
    end
  end

  assign temp_re      = refresh_run_q;
  assign temp_rd_addr = refresh_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_rd_q <= 1'b0;
    end else begin
      refresh_rd_q <= refresh_run_q;
    end
  end

  always_ff @(posedge clk) begin
    refresh_rd_addr_q <= refresh_addr_q;
    refresh_last_q    <= refresh_addr_q == TEMP_AW'(HALF_BEATS - 1);
  end

  assign ch_regs_refresh_skipped = skip_pulse_q;

  // ==========================================================================
  // Ramp return and phase alignment
  // ==========================================================================

  logic                                      back_in_valid;
  est_t      [TONES_PER_BEAT-1:0]            back_in_re;
  est_t      [TONES_PER_BEAT-1:0]            back_in_im;
  logic      [TONES_PER_BEAT-1:0][ANG_W-1:0] back_angle;
  est_side_t                                 back_in_side;
  rot_t      [TONES_PER_BEAT-1:0]            back_re;
  rot_t      [TONES_PER_BEAT-1:0]            back_im;
  logic      [TONES_PER_BEAT-1:0]            back_valid;
  est_side_t [   ROT_LATENCY-1:0]            back_side_q;

  always_comb begin
    logic [TONE_IDX_W-1:0] base;
    logic [TONE_IDX_W-1:0] active;
    back_in_side  = smooth_side;
    back_in_valid = 1'b0;
    back_in_re    = '0;
    back_in_im    = '0;
    back_angle    = '0;
    base          = '0;
    active        = '0;
    if (refresh_rd_q) begin
      base                = TONE_IDX_W'(refresh_rd_addr_q) * TONE_IDX_W'(TONES_PER_BEAT) +
          (lower_q ? '0 : TONE_IDX_W'(ACTIVE_MAX));
      back_in_valid = 1'b1;
      back_in_side.kind = PASS_WRITE;
      back_in_side.first = refresh_rd_addr_q == '0;
      back_in_side.last = refresh_last_q;
      back_in_side.active = base;
      for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
        active = base + TONE_IDX_W'(l);
        back_in_side.k[l]     = (active < TONE_IDX_W'(ACTIVE_MAX)) ? active - TONE_IDX_W'(ACTIVE_MAX) :
            active - TONE_IDX_W'(ACTIVE_MAX - 1);
        back_in_side.pilot[l] = temp_rdata[l*(2*EST_W+1)+2*EST_W];
        back_in_re[l] = temp_rdata[l*(2*EST_W+1)+EST_W+:EST_W];
        back_in_im[l] = temp_rdata[l*(2*EST_W+1)+:EST_W];
        back_angle[l] = -ramp_angle(back_in_side.k[l], backoff_q) - ANG_W'(theta_q);
      end
    end else begin
      back_in_valid = smooth_valid;
      for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
        back_in_re[l] = smooth_sat_re[l];
        back_in_im[l] = smooth_sat_im[l];
        back_angle[l] = -ramp_angle(smooth_side.k[l], backoff_q);
      end
    end
  end

  for (genvar l = 0; l < TONES_PER_BEAT; l++) begin : g_back
    amr_cordic_rot #(
        .IN_W (EST_W),
        .ANG_W(ANG_W)
    ) u_rot (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (back_in_valid),
        .in_x     (back_in_re[l]),
        .in_y     (back_in_im[l]),
        .in_angle (back_angle[l]),
        .out_valid(back_valid[l]),
        .out_x    (back_re[l]),
        .out_y    (back_im[l])
    );
  end

  always_ff @(posedge clk) begin
    back_side_q <= {back_side_q[ROT_LATENCY-2:0], back_in_side};
  end

  // ==========================================================================
  // Store writes and pair reads
  // ==========================================================================

  est_side_t                                      back_side;
  cplx_t     [TONES_PER_BEAT-1:0]                 back_h;
  logic      [   PILOT_IDX_W-1:0]                 pilot_count_q;
  logic      [   PILOT_IDX_W-1:0]                 pilot_base;
  logic      [TONES_PER_BEAT-1:0]                 st_wr_valid;
  logic      [TONES_PER_BEAT-1:0]                 st_rd_valid;
  logic      [TONES_PER_BEAT-1:0]                 st_pilot;
  logic      [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] st_wr_index;
  logic      [TONES_PER_BEAT-1:0]                 lk_rd_valid;
  logic      [TONES_PER_BEAT-1:0]                 lk_pilot;
  logic      [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] lk_index;
  logic      [TONES_PER_BEAT-1:0]                 rd_valid;
  logic      [TONES_PER_BEAT-1:0]                 rd_pilot;
  logic      [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] rd_index;
  cplx_t     [TONES_PER_BEAT-1:0]                 rd_h;
  logic      [TONES_PER_BEAT-1:0]                 rd_bad;

  assign back_side = back_side_q[ROT_LATENCY-1];

  // Pilot numbers run in stream order from the first beat of each pass.
  always_comb begin
    pilot_base = back_side.first ? ((back_side.kind != PASS_CE && !lower_q) ?
                                    PILOT_IDX_W'(PILOT_TONES / 2) : '0) : pilot_count_q;
    // Pilots are 20 tones apart, so a beat holds at most one of them.
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      back_h[l].re = saturate_tone(back_re[l]);
      back_h[l].im = saturate_tone(back_im[l]);
      st_pilot[l] = back_side.pilot[l];
      st_wr_index[l] = back_side.pilot[l] ? TONE_IDX_W'(pilot_base) :
          back_side.active + TONE_IDX_W'(l);
      st_wr_valid[l] = back_valid[0] && (back_side.kind != PASS_PAIR);
      st_rd_valid[l] = back_valid[0] && (back_side.kind == PASS_PAIR);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_count_q <= '0;
    end else if (back_valid[0]) begin
      pilot_count_q <= pilot_base + PILOT_IDX_W'($countones(back_side.pilot));
    end
  end

  // Pair reads share the read port with lookups, which the delay keeps
  // apart in time.
  always_comb begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      rd_valid[l] = st_rd_valid[l] || lk_rd_valid[l];
      rd_pilot[l] = st_rd_valid[l] ? st_pilot[l] : lk_pilot[l];
      rd_index[l] = st_rd_valid[l] ? st_wr_index[l] : lk_index[l];
    end
  end

  amr_ch_store u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_valid        (st_wr_valid),
      .wr_pilot        (st_pilot),
      .wr_index        (st_wr_index),
      .wr_h            (back_h),
      .rd_valid        (rd_valid),
      .rd_pilot        (rd_pilot),
      .rd_index        (rd_index),
      .rd_h            (rd_h),
      .rd_bad          (rd_bad),
      .rd_corrected    (ch_regs_corrected),
      .rd_uncorrectable(ch_regs_uncorrectable)
  );

  // ==========================================================================
  // Pair phase against the stored half
  // ==========================================================================

  localparam int unsigned PROD_DROP = 10;
  localparam int unsigned PHASE_W = 34;

  cplx_t       [        1:0][TONES_PER_BEAT-1:0] pair_h_q;
  logic        [        1:0]                     pair_valid_q;
  logic        [        1:0]                     pair_first_q;
  logic        [        1:0]                     pair_last_q;
  logic signed [PHASE_W-1:0]                     beat_re_q;
  logic signed [PHASE_W-1:0]                     beat_im_q;
  logic                                          beat_valid_q;
  logic                                          beat_first_q;
  logic                                          beat_last_q;
  logic signed [PHASE_W-1:0]                     phase_re_q;
  logic signed [PHASE_W-1:0]                     phase_im_q;
  logic                                          phase_done_q;
  logic                                          norm_valid_q;
  logic signed [  EST_W-1:0]                     norm_re_q;
  logic signed [  EST_W-1:0]                     norm_im_q;
  logic        [    EST_W:0]                     theta_unused_mag;

  always_ff @(posedge clk) begin
    pair_h_q     <= {pair_h_q[0], back_h};
    pair_first_q <= {pair_first_q[0], back_side.first};
    pair_last_q  <= {pair_last_q[0], back_side.last};
  end

  // Products, lane terms, pair sums and the beat sum, one stage each
  logic signed [TONES_PER_BEAT-1:0][       31:0] prod_rr_q;
  logic signed [TONES_PER_BEAT-1:0][       31:0] prod_ii_q;
  logic signed [TONES_PER_BEAT-1:0][       31:0] prod_ir_q;
  logic signed [TONES_PER_BEAT-1:0][       31:0] prod_ri_q;
  logic signed [TONES_PER_BEAT-1:0][PHASE_W-1:0] lane_re_q;
  logic signed [TONES_PER_BEAT-1:0][PHASE_W-1:0] lane_im_q;
  logic signed [               1:0][PHASE_W-1:0] half_re_q;
  logic signed [               1:0][PHASE_W-1:0] half_im_q;
  logic        [               2:0]              sum_valid_q;
  logic        [               2:0]              sum_first_q;
  logic        [               2:0]              sum_last_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      prod_rr_q[l] <= rd_bad[l] ? '0 : 32'($signed(pair_h_q[1][l].re) * $signed(rd_h[l].re));
      prod_ii_q[l] <= rd_bad[l] ? '0 : 32'($signed(pair_h_q[1][l].im) * $signed(rd_h[l].im));
      prod_ir_q[l] <= rd_bad[l] ? '0 : 32'($signed(pair_h_q[1][l].im) * $signed(rd_h[l].re));
      prod_ri_q[l] <= rd_bad[l] ? '0 : 32'($signed(pair_h_q[1][l].re) * $signed(rd_h[l].im));
      lane_re_q[l] <= (PHASE_W'($signed(
          prod_rr_q[l]
      )) + PHASE_W'($signed(
          prod_ii_q[l]
      ))) >>> PROD_DROP;
      lane_im_q[l] <= (PHASE_W'($signed(
          prod_ir_q[l]
      )) - PHASE_W'($signed(
          prod_ri_q[l]
      ))) >>> PROD_DROP;
    end
    half_re_q[0] <= $signed(lane_re_q[0]) + $signed(lane_re_q[1]);
    half_re_q[1] <= $signed(lane_re_q[2]) + $signed(lane_re_q[3]);
    half_im_q[0] <= $signed(lane_im_q[0]) + $signed(lane_im_q[1]);
    half_im_q[1] <= $signed(lane_im_q[2]) + $signed(lane_im_q[3]);
    beat_re_q    <= $signed(half_re_q[0]) + $signed(half_re_q[1]);
    beat_im_q    <= $signed(half_im_q[0]) + $signed(half_im_q[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= '0;
      sum_valid_q  <= '0;
      sum_first_q  <= '0;
      sum_last_q   <= '0;
      beat_valid_q <= 1'b0;
      beat_first_q <= 1'b0;
      beat_last_q  <= 1'b0;
      phase_re_q   <= '0;
      phase_im_q   <= '0;
      phase_done_q <= 1'b0;
      norm_valid_q <= 1'b0;
      norm_re_q    <= '0;
      norm_im_q    <= '0;
    end else begin
      pair_valid_q <= {pair_valid_q[0], back_valid[0] && back_side.kind == PASS_PAIR};
      sum_valid_q  <= {sum_valid_q[1:0], pair_valid_q[1]};
      sum_first_q  <= {sum_first_q[1:0], pair_first_q[1]};
      sum_last_q   <= {sum_last_q[1:0], pair_last_q[1]};
      beat_valid_q <= sum_valid_q[2];
      beat_first_q <= sum_first_q[2];
      beat_last_q  <= sum_last_q[2];
      if (beat_valid_q) begin
        phase_re_q <= (beat_first_q ? '0 : phase_re_q) + beat_re_q;
        phase_im_q <= (beat_first_q ? '0 : phase_im_q) + beat_im_q;
      end
      phase_done_q <= beat_valid_q && beat_last_q;

      // Scale into the vectoring input, the angle does not depend on it
      norm_valid_q <= phase_done_q;
      if (phase_done_q) begin
        logic [PHASE_W-1:0] magnitude;
        int                 msb;
        magnitude = (phase_re_q[PHASE_W-1] ? -phase_re_q : phase_re_q) |
            (phase_im_q[PHASE_W-1] ? -phase_im_q : phase_im_q);
        msb = 0;
        for (int i = 0; i < PHASE_W; i++) begin
          if (magnitude[i]) msb = i;
        end
        if (msb > EST_W - 3) begin
          norm_re_q <= EST_W'(phase_re_q >>> (msb - (EST_W - 3)));
          norm_im_q <= EST_W'(phase_im_q >>> (msb - (EST_W - 3)));
        end else begin
          norm_re_q <= EST_W'(phase_re_q);
          norm_im_q <= EST_W'(phase_im_q);
        end
      end
    end
  end

  amr_cordic_vec #(
      .IN_W (EST_W),
      .ANG_W(ANG_W)
  ) u_theta (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (norm_valid_q),
      .in_x     (norm_re_q),
      .in_y     (norm_im_q),
      .out_valid(theta_valid),
      .out_mag  (theta_unused_mag),
      .out_angle(theta)
  );

  // Only lane 0 valids are used, the lanes run in step. The equalizer
  // settings other than smoothing belong to the equalizer.
  logic unused_signals;
  assign unused_signals = ^{cfg, derot_valid, back_valid, back_side.k, back_side.last, derot_side_valid_q};

  // ==========================================================================
  // Lookup path
  // ==========================================================================

  localparam int unsigned LOOK_W = $bits(tone_beat_t);

  tone_beat_t               look_in;
  logic                     look_in_valid;
  logic        [LOOK_W-1:0] look_bits;
  tone_beat_t               look;
  logic                     look_valid;
  logic        [BEAT_W-1:0] look_beat_q;
  logic        [BEAT_W-1:0] look_beat;
  tone_beat_t  [       1:0] look_q;
  logic        [       1:0] look_valid_q;
  logic signed [       4:0] sym_exp_diff;

  // Symbol fields on every beat: erase for a flagged symbol or a lost
  // channel, and the exponent relative to the stored estimate.
  // The header is erased only before the first stored estimate, because its
  // CRC protects it and a flagged CE leaves the previous estimate in place.
  always_comb begin
    sym_exp_diff = $signed({1'b0, info.exponent}) - $signed({1'b0, ce_exp_q});
    look_in      = fft_ch_beat;
    look_in.info = info;
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      look_in.pilot[l] = is_pilot(fft_ch_beat.k[l]);
    end
    if (slot == SLOT_HDR) begin
      look_in.info.desc.erase = info.desc.erase || !ce_stored_q;
    end else begin
      look_in.info.desc.erase = sym_bad || !ce_valid_q;
    end
    look_in.info.exponent         = (sym_exp_diff > 5'sd7) ? 4'd7 :
        (sym_exp_diff < -5'sd8) ? 4'h8 : 4'(sym_exp_diff);
    look_in_valid = fft_ch_valid && (slot == SLOT_HDR || slot == SLOT_DATA);
  end

  amr_ch_delay #(
      .WIDTH(LOOK_W),
      .DELAY(LOOKUP_DELAY)
  ) u_look_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (look_in_valid),
      .in_data  (look_in),
      .out_valid(look_valid),
      .out_data (look_bits)
  );

  assign look = tone_beat_t'(look_bits);
  assign look_beat = look.first ? '0 : look_beat_q + BEAT_W'(1);

  always_comb begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic signed [TONE_IDX_W-1:0] k;
      k = $signed(look.k[l]);
      lk_rd_valid[l] = look_valid;
      lk_pilot[l] = look.pilot[l];
      lk_index[l]    = look.pilot[l] ? TONE_IDX_W'(look_beat) * TONE_IDX_W'(TONES_PER_BEAT) + TONE_IDX_W'(l) :
          (k[TONE_IDX_W-1] ? TONE_IDX_W'(k + TONE_IDX_W'(ACTIVE_MAX)) :
                             TONE_IDX_W'(k + TONE_IDX_W'(ACTIVE_MAX - 1)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_beat_q  <= '0;
      look_valid_q <= '0;
      ch_eq_valid  <= 1'b0;
    end else begin
      if (look_valid) begin
        look_beat_q <= look_beat;
      end
      look_valid_q <= {look_valid_q[0], look_valid};
      ch_eq_valid  <= look_valid_q[1];
    end
  end

  always_ff @(posedge clk) begin
    look_q               <= {look_q[0], look};
    ch_eq_beat.tones     <= look_q[1];
    ch_eq_beat.h         <= rd_h;
    ch_eq_beat.h_bad     <= rd_bad;
    ch_eq_beat.noise_var <= noise_var_q;
  end

endmodule
