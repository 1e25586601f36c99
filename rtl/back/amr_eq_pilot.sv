// ============================================================================
// amr_eq_pilot.sv : pilot ramp removal, phase, slope, EVM, fine timing
// ============================================================================

module amr_eq_pilot
  import amr_pkg::*;
  import amr_math_pkg::*;
  import amr_seq_pkg::*;
#(
    parameter int unsigned BEAT_W  = 9,
    parameter int unsigned RAMP_W  = TAU_FRAC + FFT_LOG2,
    parameter int unsigned STEP_W  = 3,
    parameter int unsigned ANG_W   = 16,
    parameter int unsigned COUNT_W = 6,
    parameter int unsigned FINE_W  = 24,
    parameter int unsigned SUM_W   = 42
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             in_valid,
    input  logic        [        BEAT_W-1:0]                 in_beat,
    input  cplx_t       [TONES_PER_BEAT-1:0]                 in_y,
    input  logic        [TONES_PER_BEAT-1:0]                 in_pilot,
    input  logic        [TONES_PER_BEAT-1:0]                 in_h_bad,
    input  logic                                             in_erase,
    input  logic        [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] in_k,
    input  logic        [        RAMP_W-1:0]                 ramp_base,
    input  logic        [   (1<<STEP_W)-1:1][    RAMP_W-1:0] ramp_step,
    output logic                                             fine_valid,
    output logic signed [        FINE_W-1:0]                 fine_e,
    output logic                                             evm_valid,
    output logic signed [         SUM_W-1:0]                 evm_sum,
    output logic        [         SUM_W-1:0]                 power_sum,
    output logic        [       COUNT_W-1:0]                 power_count,
    output logic                                             ramp_out_valid,
    output logic        [        BEAT_W-1:0]                 ramp_out_beat,
    output cplx_t       [TONES_PER_BEAT-1:0]                 ramp_out_z,
    output logic        [TONES_PER_BEAT-1:0]                 ramp_out_ok,
    output logic                                             slope_negative,
    output logic                                             stat_valid,
    output logic signed [         ANG_W-1:0]                 stat_cpe,
    output logic signed [         ANG_W-1:0]                 stat_slope,
    output logic        [         EVM_W-1:0]                 stat_evm,
    output logic        [       COUNT_W-1:0]                 stat_count
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned VEC_W = 18;
  localparam int unsigned ROT_W = TONE_W;
  localparam int unsigned ROT_LATENCY = ROT_W + 5;
  localparam int unsigned RAMP_LATENCY = 2;
  localparam int unsigned SIDE_DELAY = RAMP_LATENCY + 1 + ROT_LATENCY;
  localparam int unsigned S_W = 24;
  localparam int unsigned E_W = 40;
  localparam int unsigned SLOPE_W = 32;
  localparam int unsigned SLOPE_DROP = 8;
  localparam int unsigned SHIFT_W = 6;

  // EVM arithmetic
  localparam int unsigned EVM_FRAC = 26;
  localparam int unsigned CLIP_DROP = 10;
  localparam int unsigned CLIP_W = 23;
  localparam int unsigned COUNTS = 1 << COUNT_W;
  localparam int unsigned RECIP_FRAC = 16;
  localparam int unsigned RECIP_W = RECIP_FRAC + 1;
  localparam int unsigned QUOTIENT_W = 24;

  // 1 / n for n valid pilots, rounded
  function automatic logic [COUNTS-1:0][RECIP_W-1:0] recip_table();
    logic [COUNTS-1:0][RECIP_W-1:0] table_bits;
    table_bits[0] = '0;
    for (int unsigned n = 1; n < COUNTS; n++) begin
      table_bits[n] = RECIP_W'(((1 << RECIP_FRAC) + n / 2) / n);
    end
    return table_bits;
  endfunction

  localparam logic [COUNTS-1:0][RECIP_W-1:0] RECIP_COUNT = recip_table();
  localparam logic [63:0] PILOT_SIGN_PAD = 64'(PILOT_SIGN);

  // ==========================================================================
  // Known pilot signs and validity
  // ==========================================================================

  // The sign is taken off before the rotation, which it commutes with.
  typedef struct packed {
    logic [BEAT_W-1:0]                         beat;
    logic [TONES_PER_BEAT-1:0]                 ok;
    logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] k;
  } pilot_side_t;

  logic                             pilot_beat;
  pilot_side_t                      side_in;
  cplx_t       [TONES_PER_BEAT-1:0] signed_y;

  assign pilot_beat = in_valid && (in_beat < BEAT_W'(PILOT_BEATS));

  always_comb begin
    side_in.beat = in_beat;
    side_in.k    = in_k;
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic [COUNT_W-1:0] index;
      index         = COUNT_W'(in_beat) * COUNT_W'(TONES_PER_BEAT) + COUNT_W'(l);
      side_in.ok[l] = pilot_beat && in_pilot[l] && !in_h_bad[l] && !in_erase;
      if (PILOT_SIGN_PAD[index]) begin
        signed_y[l].re = -in_y[l].re;
        signed_y[l].im = -in_y[l].im;
      end else begin
        signed_y[l] = in_y[l];
      end
    end
  end

  // ==========================================================================
  // Predicted ramp removal
  // ==========================================================================

  logic                                                 ramp_valid;
  logic        [TONES_PER_BEAT-1:0][        RAMP_W-1:0] ramp_angle;
  cplx_t       [    RAMP_LATENCY:0][TONES_PER_BEAT-1:0] y_dly_q;
  logic signed [TONES_PER_BEAT-1:0][         ANG_W-1:0] rot_angle_q;
  logic        [TONES_PER_BEAT-1:0]                     rot_unused_valid;
  logic signed [TONES_PER_BEAT-1:0][           ROT_W:0] rot_re;
  logic signed [TONES_PER_BEAT-1:0][           ROT_W:0] rot_im;
  logic                                                 rot_in_valid_q;

  amr_eq_ramp #(
      .RAMP_W     (RAMP_W),
      .STEP_W     (STEP_W),
      .FIXED_STEPS(1'b1),
      .K_START    (0)
  ) u_ramp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pilot_beat),
      .in_first (in_beat == '0),
      .in_k     (in_k),
      .base     (ramp_base),
      .step     (ramp_step),
      .out_valid(ramp_valid),
      .out_angle(ramp_angle)
  );

  always_ff @(posedge clk) begin
    y_dly_q <= {y_dly_q[RAMP_LATENCY-1:0], signed_y};
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      rot_angle_q[l] <=
          $signed(ramp_angle[l][RAMP_W-1-:ANG_W] + ANG_W'(ramp_angle[l][RAMP_W-ANG_W-1]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_in_valid_q <= 1'b0;
    end else begin
      rot_in_valid_q <= ramp_valid;
    end
  end

  for (genvar l = 0; l < TONES_PER_BEAT; l++) begin : g_rot
    amr_cordic_rot #(
        .IN_W (ROT_W),
        .ANG_W(ANG_W)
    ) u_rot (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rot_in_valid_q),
        .in_x     (y_dly_q[RAMP_LATENCY][l].re),
        .in_y     (y_dly_q[RAMP_LATENCY][l].im),
        .in_angle (rot_angle_q[l]),
        .out_valid(rot_unused_valid[l]),
        .out_x    (rot_re[l]),
        .out_y    (rot_im[l])
    );
  end

  pilot_side_t [SIDE_DELAY-1:0] side_q;
  logic        [SIDE_DELAY-1:0] side_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[SIDE_DELAY-2:0], pilot_beat};
    end
  end

  always_ff @(posedge clk) begin
    side_q <= {side_q[SIDE_DELAY-2:0], side_in};
  end

  // Pilots without sign and predicted ramp
  cplx_t       [TONES_PER_BEAT-1:0] z;
  pilot_side_t                      z_side;
  logic                             z_valid;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      z[l].re <= clip_tone(rot_re[l]);
      z[l].im <= clip_tone(rot_im[l]);
    end
    z_side <= side_q[SIDE_DELAY-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_valid <= 1'b0;
    end else begin
      z_valid <= side_valid_q[SIDE_DELAY-1];
    end
  end

  assign ramp_out_valid = z_valid;
  assign ramp_out_beat  = z_side.beat;
  assign ramp_out_z     = z;
  assign ramp_out_ok    = z_side.ok;

  // ==========================================================================
  // Fine timing residual
  // ==========================================================================

  amr_eq_fine #(
      .FINE_W(FINE_W)
  ) u_fine (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (z_valid),
      .in_beat  (4'(z_side.beat)),
      .in_z     (z),
      .in_ok    (z_side.ok),
      .in_k     (z_side.k),
      .out_valid(fine_valid),
      .out_e    (fine_e)
  );

  // ==========================================================================
  // Stage 1: products
  // ==========================================================================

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
      prior_ok = (l == 0) ? (prev_ok_q && z_side.beat != '0) : z_side.ok[l-1];
      z_q[l]       <= z[l];
      ok_q[l]      <= z_side.ok[l];
      sq_re_q[l]   <= 32'($signed(z[l].re) * $signed(z[l].re));
      sq_im_q[l]   <= 32'($signed(z[l].im) * $signed(z[l].im));
      step_rr_q[l] <= 32'($signed(z[l].re) * $signed(prior.re));
      step_ii_q[l] <= 32'($signed(z[l].im) * $signed(prior.im));
      step_ir_q[l] <= 32'($signed(z[l].im) * $signed(prior.re));
      step_ri_q[l] <= 32'($signed(z[l].re) * $signed(prior.im));
      step_ok_q[l] <= z_side.ok[l] && prior_ok;
    end
    if (z_valid) begin
      prev_z_q  <= z[TONES_PER_BEAT-1];
      prev_ok_q <= z_side.ok[TONES_PER_BEAT-1];
    end
  end

  // ==========================================================================
  // Stage 2: lane terms, invalid pilots zeroed
  // ==========================================================================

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
      lane_e_q[l]    <= ok_q[l] ? E_W'(sq_re_q[l]) + E_W'(sq_im_q[l]) : '0;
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

  // ==========================================================================
  // Stage 3 and 4: pair sums, then beat sums
  // ==========================================================================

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
  logic       beat_valid;
  logic       beat_first;
  logic       beat_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_valid_q <= '0;
      stat_first_q <= '0;
      stat_last_q  <= '0;
    end else begin
      stat_valid_q <= {stat_valid_q[2:0], z_valid};
      stat_first_q <= {stat_first_q[2:0], z_side.beat == '0};
      stat_last_q  <= {stat_last_q[2:0], z_side.beat == BEAT_W'(PILOT_BEATS - 1)};
    end
  end

  assign beat_valid = stat_valid_q[3];
  assign beat_first = stat_first_q[3];
  assign beat_last  = stat_last_q[3];

  // ==========================================================================
  // Stage 5: symbol sums
  // ==========================================================================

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
      if (beat_valid) begin
        sum_s_re_q    <= (beat_first ? '0 : sum_s_re_q) + beat_s_re_q;
        sum_s_im_q    <= (beat_first ? '0 : sum_s_im_q) + beat_s_im_q;
        sum_e_q       <= (beat_first ? '0 : sum_e_q) + beat_e_q;
        sum_step_re_q <= (beat_first ? '0 : sum_step_re_q) + beat_step_re_q;
        sum_step_im_q <= (beat_first ? '0 : sum_step_im_q) + beat_step_im_q;
        sum_n_q       <= (beat_first ? '0 : sum_n_q) + COUNT_W'(beat_n_q);
      end
      sums_done_q <= beat_valid && beat_last;
    end
  end

  assign slope_negative = sum_step_im_q[SLOPE_W-1];

  // ==========================================================================
  // Stage 6: scale both sums into the vectoring inputs
  // ==========================================================================

  logic                    vec_valid_q;
  logic signed [VEC_W-1:0] cpe_re_q;
  logic signed [VEC_W-1:0] cpe_im_q;
  logic signed [VEC_W-1:0] slope_re_q;
  logic signed [VEC_W-1:0] slope_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_valid_q <= 1'b0;
      cpe_re_q    <= '0;
      cpe_im_q    <= '0;
      slope_re_q  <= '0;
      slope_im_q  <= '0;
    end else begin
      vec_valid_q <= sums_done_q;
      // The slope keeps one input bit more than the phase, so that its
      // angle stays within one unit of the exact one at the slip bound.
      if (sums_done_q) begin
        logic [SHIFT_W-1:0] cpe_shift;
        logic [SHIFT_W-1:0] slope_shift;
        cpe_shift   = SHIFT_W'(scale_shift(32'(sum_s_re_q), 32'(sum_s_im_q), VEC_W - 3));
        slope_shift = SHIFT_W'(scale_shift(32'(sum_step_re_q), 32'(sum_step_im_q), VEC_W - 2));
        cpe_re_q   <= VEC_W'(sum_s_re_q >>> cpe_shift);
        cpe_im_q   <= VEC_W'(sum_s_im_q >>> cpe_shift);
        slope_re_q <= VEC_W'(sum_step_re_q >>> slope_shift);
        slope_im_q <= VEC_W'(sum_step_im_q >>> slope_shift);
      end
    end
  end

  logic                    cpe_valid;
  logic        [  VEC_W:0] cpe_unused_mag;
  logic signed [ANG_W-1:0] cpe_angle;
  logic                    slope_unused_valid;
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
      .out_mag  (cpe_unused_mag),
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
      .out_valid(slope_unused_valid),
      .out_mag  (slope_unused_mag),
      .out_angle(slope_angle)
  );

  // Symbol sums held while the vectoring runs
  logic [E_W-1:0] hold_e_q;
  logic [COUNT_W-1:0] hold_n_q;

  always_ff @(posedge clk) begin
    if (sums_done_q) begin
      hold_e_q <= sum_e_q;
      hold_n_q <= sum_n_q;
    end
  end

  // ==========================================================================
  // Error sum at full width
  // ==========================================================================

  // The magnitude of the phase vectoring has only its 16 input bits, and
  // sum |z|^2 + n - 2 |S| nearly cancels at high SNR, so the error sum is
  // taken from the uncut sums. It is ready one cycle before the phase.
  logic                    error_valid;
  logic signed [SUM_W-1:0] error_sum;

  amr_eq_evm_sum #(
      .S_W    (S_W),
      .POWER_W(E_W),
      .COUNT_W(COUNT_W),
      .SUM_W  (SUM_W)
  ) u_evm_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sums_done_q),
      .in_s_re  (sum_s_re_q),
      .in_s_im  (sum_s_im_q),
      .in_power (sum_e_q),
      .in_count (sum_n_q),
      .out_valid(error_valid),
      .out_sum  (error_sum)
  );

  // ==========================================================================
  // EVM
  // ==========================================================================

  // Over the valid pilots, sum |z e^-jcpe - 1|^2 = sum |z|^2 - 2 |S| + n,
  // where S is the pilot sum whose angle is the phase error. Q4.26.
  logic signed [   E_W+1:0] evm_num_q;
  logic                     evm_num_valid_q;
  logic        [CLIP_W-1:0] evm_clip_q;
  logic                     evm_clip_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evm_num_valid_q  <= 1'b0;
      evm_clip_valid_q <= 1'b0;
      stat_valid       <= 1'b0;
      evm_num_q        <= '0;
      evm_clip_q       <= '0;
      stat_evm         <= '0;
      stat_cpe         <= '0;
      stat_slope       <= '0;
      stat_count       <= '0;
    end else begin
      evm_num_valid_q <= cpe_valid;
      if (cpe_valid) begin
        evm_num_q  <= (E_W + 2)'(error_sum);
        stat_cpe   <= cpe_angle;
        stat_slope <= slope_angle;
      end

      evm_clip_valid_q <= evm_num_valid_q;
      if (evm_num_valid_q) begin
        logic signed [E_W+1:0] scaled;
        scaled = evm_num_q >>> CLIP_DROP;
        if (scaled < 0) begin
          evm_clip_q <= '0;
        end else if (scaled > (E_W + 2)'({CLIP_W{1'b1}})) begin
          evm_clip_q <= '1;
        end else begin
          evm_clip_q <= CLIP_W'(scaled);
        end
      end

      stat_valid <= evm_clip_valid_q;
      if (evm_clip_valid_q) begin
        logic [QUOTIENT_W-1:0] quotient;
        quotient = QUOTIENT_W'((E_W'(evm_clip_q) * E_W'(RECIP_COUNT[hold_n_q])) >> RECIP_FRAC);
        stat_evm   <= (quotient > QUOTIENT_W'({EVM_W{1'b1}})) ? '1 : EVM_W'(quotient);
        stat_count <= hold_n_q;
      end
    end
  end

  // Unrounded EVM numerator, two cycles ahead of the statistics
  assign evm_valid = evm_num_valid_q;
  assign evm_sum = SUM_W'(evm_num_q);

  // Pilot power plus count, sum |z|^2 + n, held from the sums to the next
  // symbol's sums
  assign power_sum = SUM_W'({2'b0, hold_e_q}) + (SUM_W'(hold_n_q) << EVM_FRAC);
  assign power_count = hold_n_q;

  logic unused_signals;
  assign unused_signals = ^{
      slope_unused_valid, slope_unused_mag, rot_unused_valid, cpe_unused_mag, error_valid
  };

endmodule
