// ============================================================================
// amr_equalizer.sv : MMSE equalizer, phase and timing tracking
// ============================================================================

module amr_equalizer
  import amr_pkg::*;
  import amr_ch_guard_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  cfg_eq_t     [SF_CFGS-1:0] sf_cfg,
    input  logic                      ch_eq_valid,
    input  ch_beat_t                  ch_eq_beat,
    input  guard_band_t               ch_eq_guard,
    input  logic                      ch_eq_status_valid,
    input  ch_status_t                ch_eq_status,
    input  logic                      ctrl_eq_loop_clear,
    output logic                      eq_dmp_valid,
    output eq_beat_t                  eq_dmp_beat,
    output logic                      eq_corr_delta_valid,
    output logic        [  NCO_W-1:0] eq_corr_delta,
    output logic                      eq_ctrl_valid,
    output eq_status_t                eq_ctrl_status,
    output logic                      eq_ch_ce_lost,
    output timing_t                   eq_timing
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned TONE_LATENCY = 17;
  localparam int unsigned ANG_W = 16;
  localparam int unsigned BEAT_W = 9;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned RAMP_W = TAU_FRAC + FFT_LOG2;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned FINE_W = 24;
  localparam int unsigned FINE_FRAC = 22;
  localparam int unsigned NOISE_W = 32;
  localparam int unsigned EVM_SUM_W = 42;
  localparam int unsigned VEC_W = 18;
  localparam int unsigned MOVED_SHIFT_W = 6;
  localparam int unsigned MOVED_W = EVM_SUM_W + 2;
  localparam int unsigned MAG_SHIFT = 14;
  localparam int unsigned EVM_DROP = 10;
  localparam int unsigned LIMIT_W = COUNT_W + EVM_W;

  // Data beats wait here until their symbol's pilot results and ramp are
  // known.
  localparam int unsigned RESULT_DELAY = 61;

  // A one-sample slip turns the pilots by 20 / 2048 turn per pilot step,
  // 640 in the slope's units. Half of that decides.
  localparam logic signed [ANG_W-1:0] SLIP_LIMIT = 16'sd320;

  // Drift moves the timing by at most 0.046 sample a slot, and the loop
  // follows it to within about 0.07 sample. A fine residual beyond a quarter
  // sample without a coarse slip comes from a window that straddles a slip.
  // Such a symbol is erased and holds the loop, because its residual would
  // take part of the slip into tau and hide the rest from the next symbol
  // and from the midamble pair's slope.
  localparam logic signed [FINE_W-1:0] JUMP_LIMIT = FINE_W'(1 << (FINE_FRAC - 2));

  // ==========================================================================
  // Input
  // ==========================================================================

  typedef struct packed {
    logic [BEAT_W-1:0]                         beat;
    logic                                      first;
    logic                                      last;
    logic                                      parity;
    logic [TONES_PER_BEAT-1:0]                 pilot;
    logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] k;
    logic [TONES_PER_BEAT-1:0]                 h_bad;
    slot_desc_t                                desc;
  } side_t;

  logic       [ BEAT_W-1:0] beat_q;
  logic       [ BEAT_W-1:0] beat;
  logic                     parity_q;
  logic                     parity;
  logic       [NOISE_W-1:0] noise;
  logic       [NOISE_W-1:0] distortion[TONES_PER_BEAT];
  side_t                    side_in;
  tone_beat_t               tones;

  assign tones  = ch_eq_beat.tones;
  assign beat   = tones.first ? '0 : beat_q + BEAT_W'(1);
  assign parity = tones.first ? !parity_q : parity_q;

  // Noise variance and distortion as mant x 2^exp, saturated to NOISE_W bits
  function automatic logic [NOISE_W-1:0] noise_power(input logic [NOISE_VAR_W-1:0] value);
    logic [NOISE_EXP_W-1:0] exponent;
    exponent = value[NOISE_VAR_W-1:NOISE_MANT_W];
    if (exponent > NOISE_EXP_W'(NOISE_W - NOISE_MANT_W)) return '1;
    return NOISE_W'(value[NOISE_MANT_W-1:0]) << exponent;
  endfunction

  assign noise = noise_power(ch_eq_beat.noise_var);

  for (genvar l = 0; l < TONES_PER_BEAT; l++) begin : g_distortion
    assign distortion[l] = noise_power(ch_eq_beat.distortion[l]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q   <= '0;
      parity_q <= 1'b0;
    end else if (ch_eq_valid) begin
      beat_q   <= beat;
      parity_q <= parity;
    end
  end

  always_comb begin
    side_in.beat   = beat;
    side_in.first  = beat == BEAT_W'(PILOT_BEATS);
    side_in.last   = tones.last;
    side_in.parity = parity;
    side_in.pilot  = tones.pilot;
    side_in.k      = tones.k;
    side_in.h_bad  = ch_eq_beat.h_bad;
    side_in.desc   = tones.info.desc;
  end

  // ==========================================================================
  // Equalization
  // ==========================================================================

  cplx_t      [TONES_PER_BEAT-1:0]                    eq_y;
  eq_weight_t [TONES_PER_BEAT-1:0]                    eq_weight;
  logic       [TONES_PER_BEAT-1:0][ERROR_SHARE_W-1:0] eq_error_share;
  eq_gain_t   [TONES_PER_BEAT-1:0]                    eq_gain;
  eq_bias_t   [TONES_PER_BEAT-1:0]                    eq_bias;

  for (genvar l = 0; l < TONES_PER_BEAT; l++) begin : g_tone
    amr_eq_tone u_tone (
        .clk            (clk),
        .rst_n          (rst_n),
        .in_valid       (ch_eq_valid),
        .in_y           (tones.tone[l]),
        .in_h           (ch_eq_beat.h[l]),
        .in_noise       (noise),
        .in_distortion  (distortion[l]),
        .in_smoothed    (ch_eq_beat.smoothed),
        .in_filter      (tone_filter(tones.k[l], ch_eq_guard)),
        .in_k           (tones.k[l]),
        .in_exp_diff    (tones.info.exponent),
        .in_pilot       (tones.pilot[l]),
        .out_y          (eq_y[l]),
        .out_weight     (eq_weight[l]),
        .out_error_share(eq_error_share[l]),
        .out_gain       (eq_gain[l]),
        .out_bias       (eq_bias[l])
    );
  end

  side_t [TONE_LATENCY-1:0] side_q;
  logic  [TONE_LATENCY-1:0] side_valid_q;
  side_t                    eq_side;
  logic                     eq_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[TONE_LATENCY-2:0], ch_eq_valid};
    end
  end

  always_ff @(posedge clk) begin
    side_q <= {side_q[TONE_LATENCY-2:0], side_in};
  end

  assign eq_side  = side_q[TONE_LATENCY-1];
  assign eq_valid = side_valid_q[TONE_LATENCY-1];

  // ==========================================================================
  // Tracking loops
  // ==========================================================================

  logic                      stat_valid;
  logic signed [  ANG_W-1:0] cpe_q;
  logic signed [  ANG_W-1:0] slope_q;
  logic        [  EVM_W-1:0] evm_q;
  logic        [COUNT_W-1:0] count_q;

  typedef struct packed {
    logic       parity;
    slot_desc_t desc;
  } hold_t;

  logic                                      sym_start;
  logic                                      fine_valid;
  logic signed [     FINE_W-1:0]             fine_e;
  logic                                      result_valid;
  logic signed [     SLIP_W-1:0]             result_slip;
  logic signed [      ANG_W-1:0]             result_cpe;
  logic        [     RAMP_W-1:0]             pilot_base;
  logic        [(1<<STEP_W)-1:1][RAMP_W-1:0] pilot_step;
  logic                                      apply_valid;
  logic                                      apply_parity;
  logic                                      apply_erase;
  logic signed [      ANG_W-1:0]             apply_cpe;
  logic        [     RAMP_W-1:0]             apply_base;
  logic        [(1<<STEP_W)-1:1][RAMP_W-1:0] apply_step;
  logic signed [     RATE_W-1:0]             apply_rate;
  logic                                      ch_slip_valid;
  logic                                      erase;
  hold_t                                     hold_side_q;

  assign sym_start     = ch_eq_valid && tones.first;
  assign ch_slip_valid = ch_eq_status_valid && ch_eq_status.slip != '0;

  // Each symbol runs under the configuration of its own superframe, taken
  // at its first beat. Its decision and ramps are formed long before the
  // next symbol starts. Only the tracker's rebase at that first beat needs
  // the copy before it is registered, and the decisions read the register.
  cfg_eq_t cfg;
  cfg_eq_t sym_cfg_q;

  assign cfg = sym_start ? sf_cfg[tones.info.desc.sf_seq[SF_CFG_W-1:0]] : sym_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_cfg_q <= '0;
    end else if (sym_start) begin
      sym_cfg_q <= cfg;
    end
  end

  amr_eq_track #(
      .RAMP_W   (RAMP_W),
      .STEP_W   (STEP_W),
      .ANG_W    (ANG_W),
      .FINE_W   (FINE_W),
      .FINE_FRAC(FINE_FRAC)
  ) u_track (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .sym_start          (sym_start),
      .sym_desc           (tones.info.desc),
      .fine_valid         (fine_valid),
      .fine_e             (fine_e),
      .result_valid       (result_valid),
      .result_desc        (hold_side_q.desc),
      .result_parity      (hold_side_q.parity),
      .result_erase       (erase),
      .result_slip        (result_slip),
      .result_cpe         (result_cpe),
      .loop_cpe           (cpe_q),
      .ch_slip_valid      (ch_slip_valid),
      .ch_slip            (ch_eq_status.slip),
      .ctrl_eq_loop_clear (ctrl_eq_loop_clear),
      .pilot_base         (pilot_base),
      .pilot_step         (pilot_step),
      .apply_valid        (apply_valid),
      .apply_parity       (apply_parity),
      .apply_erase        (apply_erase),
      .apply_cpe          (apply_cpe),
      .apply_base         (apply_base),
      .apply_step         (apply_step),
      .apply_rate         (apply_rate),
      .eq_corr_delta_valid(eq_corr_delta_valid),
      .eq_corr_delta      (eq_corr_delta),
      .eq_timing          (eq_timing)
  );

  // ==========================================================================
  // Pilot statistics
  // ==========================================================================

  logic                             evm_valid;
  logic signed [     EVM_SUM_W-1:0] evm_sum;
  logic        [     EVM_SUM_W-1:0] power_sum;
  logic        [       COUNT_W-1:0] power_count;
  logic                             moved_in_valid;
  logic        [        BEAT_W-1:0] moved_in_beat;
  cplx_t       [TONES_PER_BEAT-1:0] moved_in_z;
  logic        [TONES_PER_BEAT-1:0] moved_in_ok;
  logic                             moved_in_negative;

  amr_eq_pilot #(
      .BEAT_W (BEAT_W),
      .RAMP_W (RAMP_W),
      .STEP_W (STEP_W),
      .ANG_W  (ANG_W),
      .COUNT_W(COUNT_W),
      .FINE_W (FINE_W)
  ) u_pilot (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (eq_valid),
      .in_beat       (eq_side.beat),
      .in_y          (eq_y),
      .in_pilot      (eq_side.pilot),
      .in_h_bad      (eq_side.h_bad),
      .in_erase      (eq_side.desc.erase),
      .in_k          (eq_side.k),
      .ramp_base     (pilot_base),
      .ramp_step     (pilot_step),
      .fine_valid    (fine_valid),
      .fine_e        (fine_e),
      .ramp_out_valid(moved_in_valid),
      .ramp_out_beat (moved_in_beat),
      .ramp_out_z    (moved_in_z),
      .ramp_out_ok   (moved_in_ok),
      .slope_negative(moved_in_negative),
      .evm_valid     (evm_valid),
      .evm_sum       (evm_sum),
      .power_sum     (power_sum),
      .power_count   (power_count),
      .stat_valid    (stat_valid),
      .stat_cpe      (cpe_q),
      .stat_slope    (slope_q),
      .stat_evm      (evm_q),
      .stat_count    (count_q)
  );

  // ==========================================================================
  // Header phase across its own slip
  // ==========================================================================

  // A header keeps a slip found in its own pilots, so its phase is taken
  // again with the ramp moved by the whole sample, in the direction of the
  // pilots' slope. With the timing loop off the ramp stays at zero and the
  // phase is the plain one.
  logic                            moved_valid;
  logic signed [        ANG_W-1:0] moved_cpe;
  logic        [          VEC_W:0] moved_mag;
  logic        [MOVED_SHIFT_W-1:0] moved_shift;

  amr_eq_slip_cpe #(
      .BEAT_W (BEAT_W),
      .ANG_W  (ANG_W),
      .VEC_W  (VEC_W),
      .SHIFT_W(MOVED_SHIFT_W)
  ) u_slip_cpe (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (moved_in_valid),
      .in_beat       (moved_in_beat),
      .in_z          (moved_in_z),
      .in_ok         (moved_in_ok),
      .slope_negative(moved_in_negative),
      .out_valid     (moved_valid),
      .out_cpe       (moved_cpe),
      .out_mag       (moved_mag),
      .out_shift     (moved_shift)
  );

  // Moved EVM against the erasure threshold. Over the valid pilots,
  // sum |z'|^2 - 2 |S'| + n exceeds n times the threshold, with |z'| = |z|,
  // so the pilot power of the plain statistics serves, in Q26.
  // The power holds from the pilot sums to the next symbol's, long before
  // the moved magnitude, so both terms run freely.
  logic        [LIMIT_W-1:0] moved_limit_q;
  logic signed [MOVED_W-1:0] moved_base_q;
  logic signed [MOVED_W-1:0] moved_twice;
  logic                      moved_over_q;

  always_ff @(posedge clk) begin
    moved_limit_q <= LIMIT_W'(power_count) * LIMIT_W'(sym_cfg_q.evm_erase);
    moved_base_q  <= MOVED_W'(power_sum) - (MOVED_W'(moved_limit_q) << EVM_DROP);
  end

  assign moved_twice = MOVED_W'(moved_mag) <<< (moved_shift + MOVED_SHIFT_W'(MAG_SHIFT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_over_q <= 1'b0;
    end else if (moved_valid) begin
      moved_over_q <= moved_twice < moved_base_q;
    end
  end

  // Moved fit against the plain one. The moved EVM lies below the plain EVM
  // exactly when 2 |S'| exceeds 2 |S|, which is the pilot power less the
  // plain error sum. Both sums arrive with moved_valid, two cycles ahead of
  // the decision.
  logic signed [MOVED_W-1:0] plain_twice_q;
  logic                      twice_valid_q;
  logic                      moved_better_q;

  always_ff @(posedge clk) begin
    if (evm_valid) begin
      plain_twice_q <= MOVED_W'(power_sum) - MOVED_W'(evm_sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twice_valid_q  <= 1'b0;
      moved_better_q <= 1'b0;
    end else begin
      twice_valid_q <= evm_valid;
      if (twice_valid_q) begin
        moved_better_q <= moved_twice > plain_twice_q;
      end
    end
  end

  // Symbol side, taken at its first pilot beat and held to the decision
  always_ff @(posedge clk) begin
    if (eq_valid && eq_side.beat == '0) begin
      hold_side_q.parity <= eq_side.parity;
      hold_side_q.desc   <= eq_side.desc;
    end
  end

  // ==========================================================================
  // Symbol decisions
  // ==========================================================================

  // Once a slip is found, every later header or data symbol of the same
  // superframe and window epoch is erased, whatever its pilot EVM, because
  // its window is a sample off until the frame controller moves it.
  logic                       slip_seen_q;
  logic        [SF_SEQ_W-1:0] slip_sf_q;
  logic        [ EPOCH_W-1:0] slip_epoch_q;
  logic                       short;
  logic                       evm_over;
  logic                       evm_erase;
  logic                       header;
  logic                       header_slip;
  logic                       evm_loss;
  logic                       epoch_erase;
  logic signed [  SLIP_W-1:0] slip_seen;
  logic signed [  SLIP_W-1:0] slip;
  logic                       fine_jump_q;
  logic                       jump_seen;
  logic                       jump;
  logic                       moved_over;
  logic                       header_lost;
  logic                       straddle;
  logic                       ce_lost_q;
  logic        [SF_SEQ_W-1:0] ce_lost_sf_q;
  logic                       lost_erase;

  // Fine residual, ahead of the symbol's decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_jump_q <= 1'b0;
    end else if (fine_valid) begin
      fine_jump_q <= sym_cfg_q.timing_enable && (fine_e > JUMP_LIMIT || fine_e < -JUMP_LIMIT);
    end
  end

  assign result_valid = stat_valid;

  always_comb begin
    short = (count_q < sym_cfg_q.min_pilots) || (count_q == '0);
    evm_over = !short && (evm_q > sym_cfg_q.evm_erase);
    evm_loss = !short && (evm_q > sym_cfg_q.evm_loss);
    epoch_erase = slip_seen_q && hold_side_q.desc.sf_seq == slip_sf_q &&
        hold_side_q.desc.epoch == slip_epoch_q;
    lost_erase = ce_lost_q && hold_side_q.desc.sf_seq == ce_lost_sf_q;

    // A negative slope means a window one sample early, so the far end's
    // symbols arrive one sample later, which the schedule counts as +1.
    slip_seen = '0;
    if (!short && !epoch_erase && !lost_erase && slope_q < -SLIP_LIMIT) slip_seen = 2'sd1;
    if (!short && !epoch_erase && !lost_erase && slope_q > SLIP_LIMIT) slip_seen = -2'sd1;
    jump_seen = fine_jump_q && !short && !epoch_erase && !lost_erase && slip_seen == '0;

    // A window that straddles a slip can push the slope past the bound with
    // either sign. The slope is taken as a slip only when the pilots fit the
    // ramp moved by it better than the predicted one, and a header only when
    // they also line up under it. Any other such symbol is erased like a
    // jump. A header with a slope past the bound or a quarter-sample
    // residual gives up the channel of its superframe, because the CE window
    // may have held the slip.
    header = hold_side_q.desc.slot_type == SLOT_HDR;
    moved_over = sym_cfg_q.timing_enable ? moved_over_q : evm_over;
    header_slip = header && slip_seen != '0;
    straddle = slip_seen != '0 && (!moved_better_q || (header && moved_over));
    header_lost = header && (slip_seen != '0 || jump_seen);
    slip = straddle ? '0 : slip_seen;
    jump = jump_seen || straddle;
    evm_erase = header_slip ? moved_over : evm_over;
    erase = hold_side_q.desc.erase || short || evm_erase || epoch_erase || lost_erase ||
        (slip != '0 && !header) || jump;
  end

  assign result_slip = slip;

  always_comb begin
    result_cpe = cpe_q;
    if (short) begin
      result_cpe = '0;
    end else if (header_slip && !straddle && sym_cfg_q.timing_enable) begin
      result_cpe = moved_cpe;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_seen_q  <= 1'b0;
      slip_sf_q    <= '0;
      slip_epoch_q <= '0;
    end else if (ch_slip_valid) begin
      slip_seen_q  <= 1'b1;
      slip_sf_q    <= ch_eq_status.desc.sf_seq;
      slip_epoch_q <= ch_eq_status.desc.epoch;
    end else if (result_valid) begin
      if (slip != '0) begin
        slip_seen_q  <= 1'b1;
        slip_sf_q    <= hold_side_q.desc.sf_seq;
        slip_epoch_q <= hold_side_q.desc.epoch;
      end else if (!epoch_erase) begin
        slip_seen_q <= 1'b0;
      end
    end
  end

  // Channel given up at its header, until a symbol of another superframe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_lost_q     <= 1'b0;
      ce_lost_sf_q  <= '0;
      eq_ch_ce_lost <= 1'b0;
    end else begin
      eq_ch_ce_lost <= result_valid && header_lost;
      if (result_valid && header_lost) begin
        ce_lost_q    <= 1'b1;
        ce_lost_sf_q <= hold_side_q.desc.sf_seq;
      end else if (result_valid && hold_side_q.desc.sf_seq != ce_lost_sf_q) begin
        ce_lost_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_ctrl_valid  <= 1'b0;
      eq_ctrl_status <= '0;
    end else begin
      eq_ctrl_valid <= result_valid;
      if (result_valid) begin
        eq_ctrl_status.desc         <= hold_side_q.desc;
        eq_ctrl_status.evm          <= evm_q;
        eq_ctrl_status.evm_erase    <= evm_erase;
        eq_ctrl_status.evm_loss     <= evm_loss;
        eq_ctrl_status.pilots_short <= short;
        eq_ctrl_status.evm_none     <= hold_side_q.desc.erase || short || epoch_erase || lost_erase;
        eq_ctrl_status.slip         <= slip;
        eq_ctrl_status.slope        <= short ? '0 : slope_q;
      end
    end
  end

  // ==========================================================================
  // Noise factor
  // ==========================================================================

  logic       factor_valid;
  logic       factor_parity;
  eq_factor_t factor;

  amr_eq_factor #(
      .BEAT_W   (BEAT_W),
      .EVM_SUM_W(EVM_SUM_W)
  ) u_factor (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (eq_valid),
      .in_beat      (eq_side.beat),
      .in_weight    (eq_weight),
      .in_bias      (eq_bias),
      .in_pilot     (eq_side.pilot),
      .in_h_bad     (eq_side.h_bad),
      .in_erase     (eq_side.desc.erase),
      .evm_valid    (evm_valid),
      .evm_sum      (evm_sum),
      .result_valid (result_valid),
      .result_unity (erase || hold_side_q.desc.slot_type != SLOT_DATA),
      .result_parity(hold_side_q.parity),
      .factor_valid (factor_valid),
      .factor_parity(factor_parity),
      .factor       (factor)
  );

  // ==========================================================================
  // Data tones
  // ==========================================================================

  amr_eq_rotate #(
      .RAMP_W(RAMP_W),
      .STEP_W(STEP_W),
      .ANG_W (ANG_W),
      .DELAY (RESULT_DELAY)
  ) u_rotate (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (eq_valid && eq_side.beat >= BEAT_W'(PILOT_BEATS)),
      .in_y          (eq_y),
      .in_weight     (eq_weight),
      .in_error_share(eq_error_share),
      .in_gain       (eq_gain),
      .in_k          (eq_side.k),
      .in_pilot      (eq_side.pilot),
      .in_h_bad      (eq_side.h_bad),
      .in_first      (eq_side.first),
      .in_last       (eq_side.last),
      .in_parity     (eq_side.parity),
      .in_desc       (eq_side.desc),
      .apply_valid   (apply_valid),
      .apply_parity  (apply_parity),
      .apply_erase   (apply_erase),
      .apply_cpe     (apply_cpe),
      .apply_base    (apply_base),
      .apply_step    (apply_step),
      .apply_rate    (apply_rate),
      .factor_valid  (factor_valid),
      .factor_set    (factor_parity),
      .factor        (factor),
      .eq_dmp_valid  (eq_dmp_valid),
      .eq_dmp_beat   (eq_dmp_beat)
  );

  logic unused_signals;
  assign unused_signals = ^{cfg.smooth_enable, tones.info.overflow, tones.info.flagged, moved_valid,
                            ch_eq_status.desc};

endmodule
