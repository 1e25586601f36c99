// ============================================================================
// amr_equalizer.sv : MMSE equalizer, phase tracking and pilot EVM
// ============================================================================

module amr_equalizer
  import amr_pkg::*;
  import amr_seq_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  cfg_eq_t                cfg,
    input  logic                   ch_eq_valid,
    input  ch_beat_t               ch_eq_beat,
    input  logic                   ctrl_eq_loop_clear,
    output logic                   eq_dmp_valid,
    output eq_beat_t               eq_dmp_beat,
    output logic                   eq_corr_delta_valid,
    output logic       [NCO_W-1:0] eq_corr_delta,
    output logic                   eq_ctrl_valid,
    output eq_status_t             eq_ctrl_status
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned TONE_LATENCY = 17;
  localparam int unsigned VEC_W = 18;
  localparam int unsigned ANG_W = 16;
  localparam int unsigned ROT_W = TONE_W;
  localparam int unsigned ROT_LATENCY = ROT_W + 5;
  localparam int unsigned BEAT_W = 9;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned S_W = 24;
  localparam int unsigned E_W = 40;
  localparam int unsigned SLOPE_W = 32;
  localparam int unsigned SLOPE_DROP = 8;

  // Data beats wait here until their symbol's pilot results are known.
  localparam int unsigned RESULT_DELAY = 32;

  // A one-sample slip turns the pilots by 20 / 2048 turn per pilot step,
  // 640 in the slope's units. Half of that decides.
  localparam logic signed [15:0] SLIP_LIMIT = 16'sd320;

  function automatic logic [63:0][16:0] recip_table();
    logic [63:0][16:0] table_bits;
    table_bits[0] = '0;
    for (int unsigned n = 1; n < 64; n++) begin
      table_bits[n] = 17'((65536 + n / 2) / n);
    end
    return table_bits;
  endfunction

  localparam logic [63:0][16:0] RECIP_COUNT = recip_table();
  localparam logic [63:0] PILOT_SIGN_PAD = 64'(PILOT_SIGN);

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

  logic       [BEAT_W-1:0] beat_q;
  logic       [BEAT_W-1:0] beat;
  logic                    parity_q;
  logic                    parity;
  logic       [      31:0] noise;
  side_t                   side_in;
  tone_beat_t              tones;

  assign tones  = ch_eq_beat.tones;
  assign beat   = tones.first ? '0 : beat_q + BEAT_W'(1);
  assign parity = tones.first ? !parity_q : parity_q;

  // Noise variance as mant x 2^exp, saturated to 32 bits
  always_comb begin
    logic [4:0] exponent;
    exponent = ch_eq_beat.noise_var[15:11];
    if (exponent > 5'd21) begin
      noise = '1;
    end else begin
      noise = 32'(ch_eq_beat.noise_var[10:0]) << exponent;
    end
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

  cplx_t [TONES_PER_BEAT-1:0]            eq_y;
  logic  [TONES_PER_BEAT-1:0][SNR_W-1:0] eq_snr;

  for (genvar l = 0; l < TONES_PER_BEAT; l++) begin : g_tone
    amr_eq_tone u_tone (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (ch_eq_valid),
        .in_y       (tones.tone[l]),
        .in_h       (ch_eq_beat.h[l]),
        .in_noise   (noise),
        .in_exp_diff(tones.info.exponent),
        .out_y      (eq_y[l]),
        .out_snr    (eq_snr[l])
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
  // Pilot statistics
  // ==========================================================================

  // Erased symbols and bad channel words give no valid pilot.
  logic                       pilot_beat;
  logic  [TONES_PER_BEAT-1:0] pilot_ok;
  cplx_t [TONES_PER_BEAT-1:0] z;

  assign pilot_beat = eq_valid && (eq_side.beat < BEAT_W'(PILOT_BEATS));

  always_comb begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic [5:0] index;
      index       = 6'(eq_side.beat) * 6'(TONES_PER_BEAT) + 6'(l);
      pilot_ok[l] = pilot_beat && eq_side.pilot[l] && !eq_side.h_bad[l] && !eq_side.desc.erase;
      if (PILOT_SIGN_PAD[index]) begin
        z[l].re = -eq_y[l].re;
        z[l].im = -eq_y[l].im;
      end else begin
        z[l] = eq_y[l];
      end
    end
  end

  // Stage 1: products
  typedef logic signed [31:0] prod_t;

  cplx_t [TONES_PER_BEAT-1:0] z_q;
  logic  [TONES_PER_BEAT-1:0] ok_q;
  prod_t [TONES_PER_BEAT-1:0] sq_re_q;
  prod_t [TONES_PER_BEAT-1:0] sq_im_q;
  prod_t [TONES_PER_BEAT-1:0] step_rr_q;
  prod_t [TONES_PER_BEAT-1:0] step_ii_q;
  prod_t [TONES_PER_BEAT-1:0] step_ir_q;
  prod_t [TONES_PER_BEAT-1:0] step_ri_q;
  logic  [TONES_PER_BEAT-1:0] step_ok_q;
  cplx_t                      prev_z_q;
  logic                       prev_ok_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      cplx_t prior;
      logic  prior_ok;
      prior    = (l == 0) ? prev_z_q : z[l-1];
      prior_ok = (l == 0) ? (prev_ok_q && eq_side.beat != '0) : pilot_ok[l-1];
      z_q[l]       <= z[l];
      ok_q[l]      <= pilot_ok[l];
      sq_re_q[l]   <= 32'($signed(z[l].re) * $signed(z[l].re));
      sq_im_q[l]   <= 32'($signed(z[l].im) * $signed(z[l].im));
      step_rr_q[l] <= 32'($signed(z[l].re) * $signed(prior.re));
      step_ii_q[l] <= 32'($signed(z[l].im) * $signed(prior.im));
      step_ir_q[l] <= 32'($signed(z[l].im) * $signed(prior.re));
      step_ri_q[l] <= 32'($signed(z[l].re) * $signed(prior.im));
      step_ok_q[l] <= pilot_ok[l] && prior_ok;
    end
    if (pilot_beat) begin
      prev_z_q  <= z[TONES_PER_BEAT-1];
      prev_ok_q <= pilot_ok[TONES_PER_BEAT-1];
    end
  end

  // Stage 2: lane terms, invalid pilots zeroed
  logic signed [TONES_PER_BEAT-1:0][    S_W-1:0] lane_s_re_q;
  logic signed [TONES_PER_BEAT-1:0][    S_W-1:0] lane_s_im_q;
  logic        [TONES_PER_BEAT-1:0][    E_W-1:0] lane_e_q;
  logic signed [TONES_PER_BEAT-1:0][SLOPE_W-1:0] lane_t_re_q;
  logic signed [TONES_PER_BEAT-1:0][SLOPE_W-1:0] lane_t_im_q;
  logic        [TONES_PER_BEAT-1:0]              lane_ok_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      lane_s_re_q[l] <= ok_q[l] ? S_W'($signed(z_q[l].re)) : '0;
      lane_s_im_q[l] <= ok_q[l] ? S_W'($signed(z_q[l].im)) : '0;
      lane_e_q[l] <= ok_q[l] ? E_W'(sq_re_q[l]) + E_W'(sq_im_q[l]) : '0;
      // Kept out of a conditional expression, which would make the shift
      // unsigned.
      if (step_ok_q[l]) begin
        lane_t_re_q[l] <= (SLOPE_W'(step_rr_q[l]) + SLOPE_W'(step_ii_q[l])) >>> SLOPE_DROP;
        lane_t_im_q[l] <= (SLOPE_W'(step_ir_q[l]) - SLOPE_W'(step_ri_q[l])) >>> SLOPE_DROP;
      end else begin
        lane_t_re_q[l] <= '0;
        lane_t_im_q[l] <= '0;
      end
    end
    lane_ok_q <= ok_q;
  end

  // Stage 3 and 4: pair sums, then beat sums
  logic signed [        1:0][    S_W-1:0] pair_s_re_q;
  logic signed [        1:0][    S_W-1:0] pair_s_im_q;
  logic        [        1:0][    E_W-1:0] pair_e_q;
  logic signed [        1:0][SLOPE_W-1:0] pair_t_re_q;
  logic signed [        1:0][SLOPE_W-1:0] pair_t_im_q;
  logic        [        1:0][        2:0] pair_n_q;

  logic signed [    S_W-1:0]              beat_s_re_q;
  logic signed [    S_W-1:0]              beat_s_im_q;
  logic        [    E_W-1:0]              beat_e_q;
  logic signed [SLOPE_W-1:0]              beat_step_re_q;
  logic signed [SLOPE_W-1:0]              beat_step_im_q;
  logic        [        2:0]              beat_n_q;

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < 2; h++) begin
      pair_s_re_q[h] <= $signed(lane_s_re_q[2*h]) + $signed(lane_s_re_q[2*h+1]);
      pair_s_im_q[h] <= $signed(lane_s_im_q[2*h]) + $signed(lane_s_im_q[2*h+1]);
      pair_e_q[h]    <= lane_e_q[2*h] + lane_e_q[2*h+1];
      pair_t_re_q[h] <= $signed(lane_t_re_q[2*h]) + $signed(lane_t_re_q[2*h+1]);
      pair_t_im_q[h] <= $signed(lane_t_im_q[2*h]) + $signed(lane_t_im_q[2*h+1]);
      pair_n_q[h]    <= 3'(lane_ok_q[2*h]) + 3'(lane_ok_q[2*h+1]);
    end
    beat_s_re_q    <= $signed(pair_s_re_q[0]) + $signed(pair_s_re_q[1]);
    beat_s_im_q    <= $signed(pair_s_im_q[0]) + $signed(pair_s_im_q[1]);
    beat_e_q       <= pair_e_q[0] + pair_e_q[1];
    beat_step_re_q <= $signed(pair_t_re_q[0]) + $signed(pair_t_re_q[1]);
    beat_step_im_q <= $signed(pair_t_im_q[0]) + $signed(pair_t_im_q[1]);
    beat_n_q       <= pair_n_q[0] + pair_n_q[1];
  end

  logic [3:0] stat_valid_q;
  logic [3:0] stat_first_q;
  logic [3:0] stat_last_q;
  logic       beat_valid_q;
  logic       beat_first_q;
  logic       beat_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_valid_q <= '0;
      stat_first_q <= '0;
      stat_last_q  <= '0;
    end else begin
      stat_valid_q <= {stat_valid_q[2:0], pilot_beat};
      stat_first_q <= {stat_first_q[2:0], eq_side.beat == '0};
      stat_last_q  <= {stat_last_q[2:0], eq_side.beat == BEAT_W'(PILOT_BEATS - 1)};
    end
  end

  assign beat_valid_q = stat_valid_q[3];
  assign beat_first_q = stat_first_q[3];
  assign beat_last_q  = stat_last_q[3];

  // Stage 3: symbol sums
  logic signed [    S_W-1:0] sum_s_re_q;
  logic signed [    S_W-1:0] sum_s_im_q;
  logic        [    E_W-1:0] sum_e_q;
  logic signed [SLOPE_W-1:0] sum_step_re_q;
  logic signed [SLOPE_W-1:0] sum_step_im_q;
  logic        [COUNT_W-1:0] sum_n_q;
  logic                      sums_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_s_re_q    <= '0;
      sum_s_im_q    <= '0;
      sum_e_q       <= '0;
      sum_step_re_q <= '0;
      sum_step_im_q <= '0;
      sum_n_q       <= '0;
      sums_done_q   <= 1'b0;
    end else begin
      if (beat_valid_q) begin
        sum_s_re_q    <= (beat_first_q ? '0 : sum_s_re_q) + beat_s_re_q;
        sum_s_im_q    <= (beat_first_q ? '0 : sum_s_im_q) + beat_s_im_q;
        sum_e_q       <= (beat_first_q ? '0 : sum_e_q) + beat_e_q;
        sum_step_re_q <= (beat_first_q ? '0 : sum_step_re_q) + beat_step_re_q;
        sum_step_im_q <= (beat_first_q ? '0 : sum_step_im_q) + beat_step_im_q;
        sum_n_q       <= (beat_first_q ? '0 : sum_n_q) + COUNT_W'(beat_n_q);
      end
      sums_done_q <= beat_valid_q && beat_last_q;
    end
  end

  // Stage 4: scale both sums into the vectoring inputs
  function automatic logic [5:0] scale_shift(input logic signed [SLOPE_W-1:0] re,
                                             input logic signed [SLOPE_W-1:0] im);
    logic [SLOPE_W-1:0] magnitude;
    logic [        5:0] msb;
    magnitude = (re[SLOPE_W-1] ? -re : re) | (im[SLOPE_W-1] ? -im : im);
    msb       = '0;
    for (int unsigned i = 0; i < SLOPE_W; i++) begin
      if (magnitude[i]) msb = 6'(i);
    end
    return (msb > 6'(VEC_W - 3)) ? msb - 6'(VEC_W - 3) : '0;
  endfunction

  logic                    vec_valid_q;
  logic signed [VEC_W-1:0] cpe_re_q;
  logic signed [VEC_W-1:0] cpe_im_q;
  logic        [      5:0] cpe_shift_q;
  logic signed [VEC_W-1:0] slope_re_q;
  logic signed [VEC_W-1:0] slope_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_valid_q <= 1'b0;
      cpe_re_q    <= '0;
      cpe_im_q    <= '0;
      cpe_shift_q <= '0;
      slope_re_q  <= '0;
      slope_im_q  <= '0;
    end else begin
      vec_valid_q <= sums_done_q;
      if (sums_done_q) begin
        logic [5:0] cpe_shift;
        logic [5:0] slope_shift;
        cpe_shift   = scale_shift(SLOPE_W'(sum_s_re_q), SLOPE_W'(sum_s_im_q));
        slope_shift = scale_shift(sum_step_re_q, sum_step_im_q);
        cpe_re_q    <= VEC_W'(sum_s_re_q >>> cpe_shift);
        cpe_im_q    <= VEC_W'(sum_s_im_q >>> cpe_shift);
        cpe_shift_q <= cpe_shift;
        slope_re_q  <= VEC_W'(sum_step_re_q >>> slope_shift);
        slope_im_q  <= VEC_W'(sum_step_im_q >>> slope_shift);
      end
    end
  end

  logic                    cpe_valid;
  logic        [  VEC_W:0] cpe_mag;
  logic signed [ANG_W-1:0] cpe_angle;
  logic                    slope_valid;
  logic        [  VEC_W:0] slope_unused_mag;
  logic signed [ANG_W-1:0] slope_angle;

  amr_cordic_vec #(
      .IN_W (VEC_W),
      .ANG_W(ANG_W)
  ) u_cpe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vec_valid_q),
      .in_x     (cpe_re_q),
      .in_y     (cpe_im_q),
      .out_valid(cpe_valid),
      .out_mag  (cpe_mag),
      .out_angle(cpe_angle)
  );

  amr_cordic_vec #(
      .IN_W (VEC_W),
      .ANG_W(ANG_W)
  ) u_slope (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vec_valid_q),
      .in_x     (slope_re_q),
      .in_y     (slope_im_q),
      .out_valid(slope_valid),
      .out_mag  (slope_unused_mag),
      .out_angle(slope_angle)
  );

  // Symbol values held while the vectoring runs
  logic [    E_W-1:0] hold_e_q;
  logic [COUNT_W-1:0] hold_n_q;
  logic [        5:0] hold_shift_q;
  typedef struct packed {
    logic       parity;
    slot_desc_t desc;
  } hold_t;

  hold_t hold_side_q;

  always_ff @(posedge clk) begin
    if (sums_done_q) begin
      hold_e_q <= sum_e_q;
      hold_n_q <= sum_n_q;
    end
    if (vec_valid_q) begin
      hold_shift_q <= cpe_shift_q;
    end
    if (pilot_beat && eq_side.beat == '0) begin
      hold_side_q.parity <= eq_side.parity;
      hold_side_q.desc   <= eq_side.desc;
    end
  end

  // ==========================================================================
  // EVM and symbol decisions
  // ==========================================================================

  // Over the valid pilots, sum |y e^-jcpe - P|^2 = sum |y|^2 - 2 |S| + n,
  // where S is the pilot correlation whose angle is the phase error. Q4.26.
  logic signed [  E_W+1:0] evm_num_q;
  logic                    evm_num_valid_q;
  logic        [     22:0] evm_clip_q;
  logic                    evm_clip_valid_q;
  logic        [EVM_W-1:0] evm_q;
  logic                    evm_valid_q;
  logic signed [ANG_W-1:0] cpe_q;
  logic signed [ANG_W-1:0] slope_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evm_num_valid_q  <= 1'b0;
      evm_clip_valid_q <= 1'b0;
      evm_valid_q      <= 1'b0;
      evm_num_q        <= '0;
      evm_clip_q       <= '0;
      evm_q            <= '0;
      cpe_q            <= '0;
      slope_q          <= '0;
    end else begin
      evm_num_valid_q <= cpe_valid;
      if (cpe_valid) begin
        evm_num_q <= $signed(
            {2'b0, hold_e_q}
        ) + ($signed(
            (E_W + 2)'(hold_n_q)
        ) <<< 26) - ($signed(
            (E_W + 2)'(cpe_mag)
        ) <<< (hold_shift_q + 6'd14));
        cpe_q <= cpe_angle;
        slope_q <= slope_angle;
      end

      evm_clip_valid_q <= evm_num_valid_q;
      if (evm_num_valid_q) begin
        logic signed [E_W+1:0] scaled;
        scaled = evm_num_q >>> 10;
        if (scaled < 0) begin
          evm_clip_q <= '0;
        end else if (scaled > (E_W + 2)'(23'h7FFFFF)) begin
          evm_clip_q <= '1;
        end else begin
          evm_clip_q <= 23'(scaled);
        end
      end

      evm_valid_q <= evm_clip_valid_q;
      if (evm_clip_valid_q) begin
        logic [23:0] quotient;
        quotient = 24'((40'(evm_clip_q) * 40'(RECIP_COUNT[hold_n_q])) >> 16);
        evm_q <= (quotient > 24'hFFFF) ? '1 : EVM_W'(quotient);
      end
    end
  end

  // ==========================================================================
  // Per-symbol results
  // ==========================================================================

  typedef struct packed {
    logic signed [ANG_W-1:0] cpe;
    logic                    erase;
  } result_t;

  result_t     [1:0] result_q;
  logic              short;
  logic              evm_erase;
  logic              evm_loss;
  logic              erase;
  logic signed [1:0] slip;

  always_comb begin
    short     = (hold_n_q < cfg.min_pilots) || (hold_n_q == '0);
    evm_erase = !short && (evm_q > cfg.evm_erase);
    evm_loss  = !short && (evm_q > cfg.evm_loss);
    erase     = hold_side_q.desc.erase || short || evm_erase;
    // A negative slope means a window one sample early, so the far end's
    // symbols arrive one sample later, which the schedule counts as +1.
    slip      = '0;
    if (!short && slope_q < -SLIP_LIMIT) slip = 2'sd1;
    if (!short && slope_q > SLIP_LIMIT) slip = -2'sd1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q       <= '0;
      eq_ctrl_valid  <= 1'b0;
      eq_ctrl_status <= '0;
    end else begin
      eq_ctrl_valid <= evm_valid_q;
      if (evm_valid_q) begin
        result_q[hold_side_q.parity].cpe   <= short ? '0 : cpe_q;
        result_q[hold_side_q.parity].erase <= erase;

        eq_ctrl_status.desc                <= hold_side_q.desc;
        eq_ctrl_status.evm                 <= evm_q;
        eq_ctrl_status.evm_erase           <= evm_erase;
        eq_ctrl_status.evm_loss            <= evm_loss;
        eq_ctrl_status.pilots_short        <= short;
        eq_ctrl_status.slip                <= slip;
        eq_ctrl_status.slope               <= short ? '0 : slope_q;
      end
    end
  end

  // ==========================================================================
  // Residual offset loop
  // ==========================================================================

  // The phase error, in 2^-32 turns, drives a proportional and an integral
  // path. The delta is subtracted so that a positive error lowers the step.
  logic signed [NCO_W-1:0] integ_q;
  logic signed [NCO_W-1:0] error;
  logic                    loop_update;

  assign error       = $signed({cpe_q, 16'b0});
  assign loop_update = evm_valid_q && hold_side_q.desc.slot_type == SLOT_DATA && !erase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_q             <= '0;
      eq_corr_delta       <= '0;
      eq_corr_delta_valid <= 1'b0;
    end else begin
      eq_corr_delta_valid <= evm_valid_q && hold_side_q.desc.slot_type == SLOT_DATA;
      if (ctrl_eq_loop_clear) begin
        integ_q <= '0;
      end else if (loop_update) begin
        integ_q       <= integ_q + (error >>> cfg.loop_ki);
        eq_corr_delta <= -((error >>> cfg.loop_kp) + integ_q + (error >>> cfg.loop_ki));
      end
    end
  end

  // ==========================================================================
  // Data tones: wait, derotate, leave
  // ==========================================================================

  typedef struct packed {
    cplx_t [TONES_PER_BEAT-1:0]           y;
    logic [TONES_PER_BEAT-1:0][SNR_W-1:0] snr;
    side_t                                side;
  } wait_t;

  localparam int unsigned WAIT_W = $bits(wait_t);

  wait_t              wait_in;
  logic  [WAIT_W-1:0] wait_bits;
  wait_t              wait_out;
  logic               wait_valid;

  assign wait_in.y    = eq_y;
  assign wait_in.snr  = eq_snr;
  assign wait_in.side = eq_side;

  amr_ch_delay #(
      .WIDTH(WAIT_W),
      .DELAY(RESULT_DELAY)
  ) u_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (eq_valid && eq_side.beat >= BEAT_W'(PILOT_BEATS)),
      .in_data  (wait_in),
      .out_valid(wait_valid),
      .out_data (wait_bits)
  );

  assign wait_out = wait_t'(wait_bits);

  typedef struct packed {
    logic [TONES_PER_BEAT-1:0][SNR_W-1:0] snr;
    logic                                 erase;
    side_t                                side;
  } out_side_t;

  result_t                                   wait_result;
  out_side_t                                 out_side_in;
  out_side_t   [   ROT_LATENCY-1:0]          out_side_q;
  logic        [   ROT_LATENCY-1:0]          out_valid_q;
  logic signed [TONES_PER_BEAT-1:0][ROT_W:0] rot_re;
  logic signed [TONES_PER_BEAT-1:0][ROT_W:0] rot_im;
  logic        [TONES_PER_BEAT-1:0]          rot_unused_valid;

  assign wait_result       = result_q[wait_out.side.parity];
  assign out_side_in.snr   = wait_out.snr;
  assign out_side_in.erase = wait_result.erase;
  assign out_side_in.side  = wait_out.side;

  for (genvar l = 0; l < TONES_PER_BEAT; l++) begin : g_rot
    amr_cordic_rot #(
        .IN_W (ROT_W),
        .ANG_W(ANG_W)
    ) u_rot (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (wait_valid),
        .in_x     (wait_out.y[l].re),
        .in_y     (wait_out.y[l].im),
        .in_angle (-wait_result.cpe),
        .out_valid(rot_unused_valid[l]),
        .out_x    (rot_re[l]),
        .out_y    (rot_im[l])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= {out_valid_q[ROT_LATENCY-2:0], wait_valid};
    end
  end

  always_ff @(posedge clk) begin
    out_side_q <= {out_side_q[ROT_LATENCY-2:0], out_side_in};
  end

  function automatic logic signed [TONE_W-1:0] saturate_tone(input logic signed [ROT_W:0] value);
    if (value > (ROT_W + 1)'((1 << (TONE_W - 1)) - 1)) return TONE_W'((1 << (TONE_W - 1)) - 1);
    if (value < -(ROT_W + 1)'((1 << (TONE_W - 1)) - 1)) return -TONE_W'((1 << (TONE_W - 1)) - 1);
    return TONE_W'(value);
  endfunction

  out_side_t out_side;

  assign out_side = out_side_q[ROT_LATENCY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_dmp_valid <= 1'b0;
    end else begin
      eq_dmp_valid <= out_valid_q[ROT_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      eq_dmp_beat.tone[l].re <= saturate_tone(rot_re[l]);
      eq_dmp_beat.tone[l].im <= saturate_tone(rot_im[l]);
    end
    eq_dmp_beat.snr       <= out_side.snr;
    eq_dmp_beat.erase     <= out_side.side.h_bad | {TONES_PER_BEAT{out_side.erase}};
    eq_dmp_beat.pilot     <= out_side.side.pilot;
    eq_dmp_beat.k         <= out_side.side.k;
    eq_dmp_beat.first     <= out_side.side.first;
    eq_dmp_beat.last      <= out_side.side.last;
    eq_dmp_beat.sym_erase <= out_side.erase;
    eq_dmp_beat.desc      <= out_side.side.desc;
  end

  logic unused_signals;
  assign unused_signals = ^{cfg.smooth_enable, cfg.timing_enable, cfg.timing_kt, cfg.timing_kr, slope_valid, slope_unused_mag, rot_unused_valid,
                            tones.info.overflow, tones.info.flagged};

endmodule
