// ============================================================================
// amr_eq_rotate.sv : data tones wait, then phase and ramp removal
// ============================================================================

module amr_eq_rotate
  import amr_pkg::*;
#(
    parameter int unsigned RAMP_W = TAU_FRAC + FFT_LOG2,
    parameter int unsigned STEP_W = 3,
    parameter int unsigned ANG_W  = 16,
    parameter int unsigned DELAY  = 61
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             in_valid,
    input  cplx_t       [TONES_PER_BEAT-1:0]                 in_y,
    input  eq_weight_t  [TONES_PER_BEAT-1:0]                 in_weight,
    input  logic        [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] in_k,
    input  logic        [TONES_PER_BEAT-1:0]                 in_pilot,
    input  logic        [TONES_PER_BEAT-1:0]                 in_h_bad,
    input  logic                                             in_first,
    input  logic                                             in_last,
    input  logic                                             in_parity,
    input  slot_desc_t                                       in_desc,
    input  logic                                             apply_valid,
    input  logic                                             apply_parity,
    input  logic                                             apply_erase,
    input  logic signed [         ANG_W-1:0]                 apply_cpe,
    input  logic        [        RAMP_W-1:0]                 apply_base,
    input  logic        [   (1<<STEP_W)-1:1][    RAMP_W-1:0] apply_step,
    input  logic                                             factor_valid,
    input  logic                                             factor_set,
    input  eq_factor_t                                       factor,
    output logic                                             eq_dmp_valid,
    output eq_beat_t                                         eq_dmp_beat
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned ROT_W = TONE_W;
  localparam int unsigned ROT_LATENCY = ROT_W + 5;
  localparam int unsigned RAMP_LATENCY = 2;
  localparam int unsigned PRE_DELAY = RAMP_LATENCY + 1;
  // One tone before the first data tone
  localparam int signed DATA_BEFORE = -561;

  // ==========================================================================
  // Symbol results, two sets by symbol parity
  // ==========================================================================

  // Back-to-back symbols need two sets, because the next symbol's results
  // are written while this symbol's data tones are still leaving.
  typedef struct packed {
    logic                               erase;
    logic signed [ANG_W-1:0]            cpe;
    logic [RAMP_W-1:0]                  base;
    logic [(1<<STEP_W)-1:1][RAMP_W-1:0] step;
  } result_t;

  result_t [1:0] result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (apply_valid) begin
      result_q[apply_parity].erase <= apply_erase;
      result_q[apply_parity].cpe   <= apply_cpe;
      result_q[apply_parity].base  <= apply_base;
      result_q[apply_parity].step  <= apply_step;
    end
  end

  // Noise factor sets, written beside the results
  localparam eq_factor_t FACTOR_UNITY = '{
      shift: '0,
      mantissa: FACTOR_MANT_W'(1 << (FACTOR_MANT_W - 1))
  };

  eq_factor_t [1:0] factor_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      factor_q <= {FACTOR_UNITY, FACTOR_UNITY};
    end else if (factor_valid) begin
      factor_q[factor_set] <= factor;
    end
  end

  // ==========================================================================
  // Wait line
  // ==========================================================================

  typedef struct packed {
    cplx_t [TONES_PER_BEAT-1:0]                y;
    eq_weight_t [TONES_PER_BEAT-1:0]           weight;
    logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] k;
    logic [TONES_PER_BEAT-1:0]                 pilot;
    logic [TONES_PER_BEAT-1:0]                 h_bad;
    logic                                      first;
    logic                                      last;
    logic                                      parity;
    slot_desc_t                                desc;
  } wait_t;

  localparam int unsigned WAIT_W = $bits(wait_t);

  wait_t              wait_in;
  logic  [WAIT_W-1:0] wait_bits;
  wait_t              wait_out;
  logic               wait_valid;

  always_comb begin
    wait_in.y      = in_y;
    wait_in.weight = in_weight;
    wait_in.k      = in_k;
    wait_in.pilot  = in_pilot;
    wait_in.h_bad  = in_h_bad;
    wait_in.first  = in_first;
    wait_in.last   = in_last;
    wait_in.parity = in_parity;
    wait_in.desc   = in_desc;
  end

  amr_ch_delay #(
      .WIDTH(WAIT_W),
      .DELAY(DELAY)
  ) u_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (wait_in),
      .out_valid(wait_valid),
      .out_data (wait_bits)
  );

  assign wait_out = wait_t'(wait_bits);

  // ==========================================================================
  // Ramp and phase angle per tone
  // ==========================================================================

  result_t                                  wait_result;
  logic                                     ramp_valid;
  logic    [TONES_PER_BEAT-1:0][RAMP_W-1:0] ramp_angle;

  assign wait_result = result_q[wait_out.parity];

  amr_eq_ramp #(
      .RAMP_W     (RAMP_W),
      .STEP_W     (STEP_W),
      .FIXED_STEPS(1'b0),
      .K_START    (DATA_BEFORE)
  ) u_ramp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wait_valid),
      .in_first (wait_out.first),
      .in_k     (wait_out.k),
      .base     (wait_result.base),
      .step     (wait_result.step),
      .out_valid(ramp_valid),
      .out_angle(ramp_angle)
  );

  typedef struct packed {
    logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] k;
    logic [TONES_PER_BEAT-1:0]                 pilot;
    logic [TONES_PER_BEAT-1:0]                 h_bad;
    logic                                      first;
    logic                                      last;
    logic                                      erase;
    slot_desc_t                                desc;
  } out_side_t;

  cplx_t       [     PRE_DELAY-1:0][TONES_PER_BEAT-1:0] y_dly_q;
  logic signed [         ANG_W-1:0]                     cpe_dly_q      [RAMP_LATENCY];
  out_side_t                                            out_side_in;
  logic signed [TONES_PER_BEAT-1:0][         ANG_W-1:0] rot_angle_q;
  logic                                                 rot_in_valid_q;

  assign out_side_in.k     = wait_out.k;
  assign out_side_in.pilot = wait_out.pilot;
  assign out_side_in.h_bad = wait_out.h_bad;
  assign out_side_in.first = wait_out.first;
  assign out_side_in.last  = wait_out.last;
  assign out_side_in.erase = wait_result.erase;
  assign out_side_in.desc  = wait_out.desc;

  always_ff @(posedge clk) begin
    y_dly_q      <= {y_dly_q[PRE_DELAY-2:0], wait_out.y};
    cpe_dly_q[0] <= wait_result.cpe;
    cpe_dly_q[1] <= cpe_dly_q[0];
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      rot_angle_q[l] <= $signed(
          ramp_angle[l][RAMP_W-1-:ANG_W] + ANG_W'(ramp_angle[l][RAMP_W-ANG_W-1])) - cpe_dly_q[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_in_valid_q <= 1'b0;
    end else begin
      rot_in_valid_q <= ramp_valid;
    end
  end

  // ==========================================================================
  // Rotation
  // ==========================================================================

  localparam int unsigned SIDE_DELAY = PRE_DELAY + ROT_LATENCY;

  logic signed [TONES_PER_BEAT-1:0][ROT_W:0] rot_re;
  logic signed [TONES_PER_BEAT-1:0][ROT_W:0] rot_im;
  logic        [TONES_PER_BEAT-1:0]          rot_unused_valid;
  out_side_t   [    SIDE_DELAY-1:0]          out_side_q;
  logic        [    SIDE_DELAY-1:0]          out_valid_q;

  for (genvar l = 0; l < TONES_PER_BEAT; l++) begin : g_rot
    amr_cordic_rot #(
        .IN_W (ROT_W),
        .ANG_W(ANG_W)
    ) u_rot (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rot_in_valid_q),
        .in_x     (y_dly_q[PRE_DELAY-1][l].re),
        .in_y     (y_dly_q[PRE_DELAY-1][l].im),
        .in_angle (rot_angle_q[l]),
        .out_valid(rot_unused_valid[l]),
        .out_x    (rot_re[l]),
        .out_y    (rot_im[l])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= {out_valid_q[SIDE_DELAY-2:0], wait_valid};
    end
  end

  always_ff @(posedge clk) begin
    out_side_q <= {out_side_q[SIDE_DELAY-2:0], out_side_in};
  end

  // ==========================================================================
  // Soft-bit weight
  // ==========================================================================

  // The tone weight times 1 / f, cut to the four mantissa bits of the
  // output field. Both cuts round the weight down. A weight below the
  // field's range is sent as its least value. The all-ones weight stands
  // for a zero noise variance, whose soft bits saturate whatever f is, so it
  // is passed on unscaled.
  localparam int unsigned SCALE_PROD_W = 2 * FACTOR_MANT_W;
  localparam int unsigned SNR_MANT_W = SNR_W - WEIGHT_EXP_W;

  function automatic logic [SNR_W-1:0] scale_weight(input eq_weight_t tone_weight,
                                                    input eq_factor_t inverse);
    logic        [SCALE_PROD_W-1:0] product;
    logic signed [WEIGHT_EXP_W+1:0] exponent;
    logic        [  SNR_MANT_W-1:0] mantissa;
    product  = {1'b1, tone_weight.mantissa} * inverse.mantissa;
    exponent = (WEIGHT_EXP_W + 2)'(tone_weight.exponent) - (WEIGHT_EXP_W + 2)'(inverse.shift);
    if (product[SCALE_PROD_W-2]) begin
      mantissa = product[SCALE_PROD_W-3-:SNR_MANT_W];
    end else begin
      mantissa = product[SCALE_PROD_W-4-:SNR_MANT_W];
      exponent = exponent - (WEIGHT_EXP_W + 2)'(1);
    end
    if (tone_weight == '1) return '1;
    if (exponent < 0) return '0;
    return {WEIGHT_EXP_W'(exponent), mantissa};
  endfunction

  eq_weight_t [TONES_PER_BEAT-1:0]                                weight_q;
  eq_factor_t                                                     weight_factor_q;
  logic       [    SIDE_DELAY-2:0][TONES_PER_BEAT-1:0][SNR_W-1:0] snr_q;

  always_ff @(posedge clk) begin
    weight_q        <= wait_out.weight;
    weight_factor_q <= factor_q[wait_out.parity];
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      snr_q[0][l] <= scale_weight(weight_q[l], weight_factor_q);
    end
    snr_q[SIDE_DELAY-2:1] <= snr_q[SIDE_DELAY-3:0];
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  out_side_t out_side;

  assign out_side = out_side_q[SIDE_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_dmp_valid <= 1'b0;
    end else begin
      eq_dmp_valid <= out_valid_q[SIDE_DELAY-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      eq_dmp_beat.tone[l].re <= clip_tone(rot_re[l]);
      eq_dmp_beat.tone[l].im <= clip_tone(rot_im[l]);
    end
    eq_dmp_beat.snr       <= snr_q[SIDE_DELAY-2];
    eq_dmp_beat.erase     <= out_side.h_bad | {TONES_PER_BEAT{out_side.erase}};
    eq_dmp_beat.pilot     <= out_side.pilot;
    eq_dmp_beat.k         <= out_side.k;
    eq_dmp_beat.first     <= out_side.first;
    eq_dmp_beat.last      <= out_side.last;
    eq_dmp_beat.sym_erase <= out_side.erase;
    eq_dmp_beat.desc      <= out_side.desc;
  end

  logic unused_signals;
  assign unused_signals = ^rot_unused_valid;

endmodule
