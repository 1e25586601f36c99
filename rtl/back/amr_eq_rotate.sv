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
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                in_valid,
    input  cplx_t       [TONES_PER_BEAT-1:0]                    in_y,
    input  eq_weight_t  [TONES_PER_BEAT-1:0]                    in_weight,
    input  logic        [TONES_PER_BEAT-1:0][ERROR_SHARE_W-1:0] in_error_share,
    input  eq_gain_t    [TONES_PER_BEAT-1:0]                    in_gain,
    input  logic        [TONES_PER_BEAT-1:0][   TONE_IDX_W-1:0] in_k,
    input  logic        [TONES_PER_BEAT-1:0]                    in_pilot,
    input  logic        [TONES_PER_BEAT-1:0]                    in_h_bad,
    input  logic                                                in_first,
    input  logic                                                in_last,
    input  logic                                                in_parity,
    input  slot_desc_t                                          in_desc,
    input  logic                                                apply_valid,
    input  logic                                                apply_parity,
    input  logic                                                apply_erase,
    input  logic signed [         ANG_W-1:0]                    apply_cpe,
    input  logic        [        RAMP_W-1:0]                    apply_base,
    input  logic        [   (1<<STEP_W)-1:1][       RAMP_W-1:0] apply_step,
    input  logic signed [        RATE_W-1:0]                    apply_rate,
    input  logic                                                factor_valid,
    input  logic                                                factor_set,
    input  eq_factor_t                                          factor,
    output logic                                                eq_dmp_valid,
    output eq_beat_t                                            eq_dmp_beat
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
    cplx_t [TONES_PER_BEAT-1:0]                   y;
    eq_weight_t [TONES_PER_BEAT-1:0]              weight;
    logic [TONES_PER_BEAT-1:0][ERROR_SHARE_W-1:0] error_share;
    logic [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0]    k;
    logic [TONES_PER_BEAT-1:0]                    pilot;
    logic [TONES_PER_BEAT-1:0]                    h_bad;
    logic                                         first;
    logic                                         last;
    logic                                         parity;
    slot_desc_t                                   desc;
  } wait_t;

  localparam int unsigned WAIT_W = $bits(wait_t);

  wait_t              wait_in;
  logic  [WAIT_W-1:0] wait_bits;
  wait_t              wait_out;
  logic               wait_valid;

  always_comb begin
    wait_in.y           = in_y;
    wait_in.weight      = in_weight;
    wait_in.error_share = in_error_share;
    wait_in.k           = in_k;
    wait_in.pilot       = in_pilot;
    wait_in.h_bad       = in_h_bad;
    wait_in.first       = in_first;
    wait_in.last        = in_last;
    wait_in.parity      = in_parity;
    wait_in.desc        = in_desc;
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
    logic                                      parity;
    slot_desc_t                                desc;
  } out_side_t;

  cplx_t       [     PRE_DELAY-1:0][TONES_PER_BEAT-1:0] y_dly_q;
  logic signed [         ANG_W-1:0]                     cpe_dly_q      [RAMP_LATENCY];
  out_side_t                                            out_side_in;
  logic signed [TONES_PER_BEAT-1:0][         ANG_W-1:0] rot_angle_q;
  logic                                                 rot_in_valid_q;

  assign out_side_in.k      = wait_out.k;
  assign out_side_in.pilot  = wait_out.pilot;
  assign out_side_in.h_bad  = wait_out.h_bad;
  assign out_side_in.first  = wait_out.first;
  assign out_side_in.last   = wait_out.last;
  assign out_side_in.erase  = wait_result.erase;
  assign out_side_in.parity = wait_out.parity;
  assign out_side_in.desc   = wait_out.desc;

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

  // The inverse gains skip the rotators in a second ring, which holds them
  // until the tones leave.
  localparam int unsigned GAIN_W = $bits(in_gain);

  logic [GAIN_W-1:0] gain_bits;
  logic              gain_unused_valid;

  amr_ch_delay #(
      .WIDTH(GAIN_W),
      .DELAY(DELAY + SIDE_DELAY)
  ) u_gain_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_gain),
      .out_valid(gain_unused_valid),
      .out_data (gain_bits)
  );

  // ==========================================================================
  // Soft-bit weight
  // ==========================================================================

  // The tone weight times 1 / f keeps eight fraction bits until the point's
  // variance and the clock offset leakage have been applied, and is cut
  // once to the four of the output field. Every cut rounds the weight down.
  // A weight below the field's range is sent as its least value. The
  // all-ones weight stands for a zero noise variance, whose soft bits
  // saturate whatever f is, so it is passed on without f.
  localparam int unsigned SCALE_PROD_W = 2 * FACTOR_MANT_W;

  function automatic eq_wide_weight_t scale_weight(input eq_weight_t tone_weight,
                                                   input eq_factor_t inverse);
    logic            [SCALE_PROD_W-1:0] product;
    logic signed     [WEIGHT_EXP_W+1:0] exponent;
    eq_wide_weight_t                    wide;
    product  = {1'b1, tone_weight.mantissa} * inverse.mantissa;
    exponent = (WEIGHT_EXP_W + 2)'(tone_weight.exponent) - (WEIGHT_EXP_W + 2)'(inverse.shift);
    if (product[SCALE_PROD_W-2]) begin
      wide.mantissa = product[SCALE_PROD_W-3-:WIDE_MANT_W];
    end else begin
      wide.mantissa = product[SCALE_PROD_W-4-:WIDE_MANT_W];
      exponent = exponent - (WEIGHT_EXP_W + 2)'(1);
    end
    wide.top      = tone_weight == '1;
    wide.least    = exponent < 0;
    wide.exponent = WEIGHT_EXP_W'(exponent);
    return wide;
  endfunction

  // ==========================================================================
  // Variance of the point
  // ==========================================================================

  // The weight is divided by G = u (1 + s (Q - 1)) + (1 - u) P, with
  // u = 1 / f, s the estimate's share, Q = max(1, |y|^2) and P = 23/8.
  // Every step rounds G up.
  localparam int unsigned MAG_DROP = 4;
  localparam int unsigned MAG_W = TONE_W - MAG_DROP;
  localparam int unsigned POWER_W = 2 * MAG_W + 1;
  localparam int unsigned POWER_FRAC = 2 * (TONE_W - 3 - MAG_DROP);
  localparam int unsigned POWER_ONE = 1 << POWER_FRAC;
  localparam int unsigned EXCESS_DROP = 10;
  localparam int unsigned EXCESS_W = POWER_W - EXCESS_DROP;
  localparam int unsigned UNIT_FRAC = 12;
  localparam int unsigned UNIT_W = UNIT_FRAC + 1;
  localparam int unsigned A_FRAC = 14;
  localparam int unsigned TERM_W = ERROR_SHARE_W + EXCESS_W;
  localparam int unsigned A_W = TERM_W + 1;
  localparam int unsigned UA_W = UNIT_W + A_W;
  localparam int unsigned PEAK_W = UNIT_W + 5;
  localparam int unsigned G_W = UA_W - A_FRAC + 1;
  localparam int unsigned G_LEAD_W = $clog2(G_W);
  localparam int unsigned G_MANT_W = 6;
  localparam int unsigned INV_FRAC = 10;
  localparam int unsigned INV_W = INV_FRAC + 1;
  localparam int unsigned INVS = 1 << G_MANT_W;
  localparam int unsigned APPLY_W = WIDE_MANT_W + 1 + INV_W;
  localparam int unsigned PEAK_NUM = 23;
  localparam int unsigned PEAK_SHIFT = 3;
  localparam int unsigned WEIGHT_STAGES = 7;

  // 1 / (1 + m / 64) in 2^-10, rounded down
  function automatic logic [INVS-1:0][INV_W-1:0] inverse_table();
    logic [INVS-1:0][INV_W-1:0] table_bits;
    for (int unsigned m = 0; m < INVS; m++) begin
      table_bits[m] = INV_W'((INVS << INV_FRAC) / (INVS + m));
    end
    return table_bits;
  endfunction

  localparam logic [INVS-1:0][INV_W-1:0] INV_G = inverse_table();

  // |rail| in 2^-9 units, rounded up
  function automatic logic [MAG_W-1:0] magnitude(input logic signed [TONE_W-1:0] rail);
    logic [TONE_W:0] absolute;
    absolute = rail[TONE_W-1] ?
        (TONE_W + 1)'(-$signed({rail[TONE_W-1], rail})) : (TONE_W + 1)'(rail);
    return MAG_W'((absolute + (TONE_W + 1)'((1 << MAG_DROP) - 1)) >> MAG_DROP);
  endfunction

  // Weight divided by (1 + m / 64) x 2^e, eight fraction bits kept
  function automatic eq_wide_weight_t divide_g(input eq_wide_weight_t wide,
                                               input logic [INV_W-1:0] inverse,
                                               input logic [G_LEAD_W-1:0] g_exp);
    logic            [     APPLY_W-1:0] product;
    logic signed     [WEIGHT_EXP_W+4:0] exponent;
    eq_wide_weight_t                    point;
    product  = {1'b1, wide.mantissa} * inverse;
    exponent = (WEIGHT_EXP_W + 5)'(wide.exponent) - (WEIGHT_EXP_W + 5)'(g_exp);
    if (product[APPLY_W-2]) begin
      point.mantissa = product[APPLY_W-3-:WIDE_MANT_W];
    end else begin
      point.mantissa = product[APPLY_W-4-:WIDE_MANT_W];
      exponent = exponent - (WEIGHT_EXP_W + 5)'(1);
    end
    point.top      = wide.top;
    point.least    = wide.least || exponent < 0;
    point.exponent = WEIGHT_EXP_W'(exponent);
    if (wide.top) begin
      point.exponent = '1;
      point.mantissa = '1;
    end
    return point;
  endfunction

  eq_weight_t      [TONES_PER_BEAT-1:0]                     weight_q;
  eq_factor_t                                               weight_factor_q;
  eq_wide_weight_t [ WEIGHT_STAGES-1:0][TONES_PER_BEAT-1:0] wide_q;
  logic            [TONES_PER_BEAT-1:0][         MAG_W-1:0] mag_re_q;
  logic            [TONES_PER_BEAT-1:0][         MAG_W-1:0] mag_im_q;
  logic            [TONES_PER_BEAT-1:0][ ERROR_SHARE_W-1:0] share_c1;
  logic            [TONES_PER_BEAT-1:0][ ERROR_SHARE_W-1:0] share_c2;
  logic            [TONES_PER_BEAT-1:0][ ERROR_SHARE_W-1:0] share_c3;
  logic            [TONES_PER_BEAT-1:0][       POWER_W-1:0] power_c2;
  logic            [TONES_PER_BEAT-1:0][      EXCESS_W-1:0] excess_c3;
  logic            [TONES_PER_BEAT-1:0][        TERM_W-1:0] term_c4;
  logic            [TONES_PER_BEAT-1:0][           A_W-1:0] a_c5;
  logic            [TONES_PER_BEAT-1:0][           G_W-1:0] ua_c6;
  logic            [TONES_PER_BEAT-1:0][           G_W-1:0] g_c7;
  logic            [TONES_PER_BEAT-1:0][         INV_W-1:0] inverse_c8;
  logic            [TONES_PER_BEAT-1:0][      G_LEAD_W-1:0] g_exp_c8;
  logic            [        UNIT_W-1:0]                     unit_c2;
  logic            [        UNIT_W-1:0]                     unit_c3;
  logic            [        UNIT_W-1:0]                     unit_c4;
  logic            [        UNIT_W-1:0]                     unit_c5;
  logic            [        PEAK_W-1:0]                     peak_c3;
  logic            [        PEAK_W-1:0]                     peak_c4;
  logic            [        PEAK_W-1:0]                     peak_c5;
  logic            [        PEAK_W-1:0]                     peak_c6;
  eq_wide_weight_t [TONES_PER_BEAT-1:0]                     point_c9;

  // Tone weight times 1 / f
  always_ff @(posedge clk) begin
    weight_q        <= wait_out.weight;
    weight_factor_q <= factor_q[wait_out.parity];
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      wide_q[0][l] <= scale_weight(weight_q[l], weight_factor_q);
    end
    wide_q[WEIGHT_STAGES-1:1] <= wide_q[WEIGHT_STAGES-2:0];
  end

  // Excess power of the tone over 1 in 2^-8 units, and (1 - u) P
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      mag_re_q[l] <= magnitude(wait_out.y[l].re);
      mag_im_q[l] <= magnitude(wait_out.y[l].im);
      share_c1[l] <= wait_out.error_share[l];
      power_c2[l] <= POWER_W'(mag_re_q[l] * mag_re_q[l]) + POWER_W'(mag_im_q[l] * mag_im_q[l]);
      share_c2[l] <= share_c1[l];
      if (power_c2[l] > POWER_W'(POWER_ONE)) begin
        excess_c3[l] <= EXCESS_W'((power_c2[l] - POWER_W'(POWER_ONE) +
                                   POWER_W'((1 << EXCESS_DROP) - 1)) >> EXCESS_DROP);
      end else begin
        excess_c3[l] <= '0;
      end
      share_c3[l] <= share_c2[l];
    end
    unit_c2 <= UNIT_W'({weight_factor_q.mantissa, 4'b0} >> weight_factor_q.shift);
    unit_c3 <= unit_c2;
    peak_c3 <= PEAK_W'((PEAK_W'((1 << UNIT_FRAC) - unit_c2) * PEAK_W'(PEAK_NUM) +
                        PEAK_W'((1 << PEAK_SHIFT) - 1)) >> PEAK_SHIFT);
  end

  // A = 1 + s (Q - 1) in 2^-14 units, G in 2^-12 units
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      term_c4[l] <= share_c3[l] * excess_c3[l];
      a_c5[l]    <= A_W'(1 << A_FRAC) + A_W'(term_c4[l]);
      ua_c6[l]   <= G_W'((unit_c5 * a_c5[l] + UA_W'((1 << A_FRAC) - 1)) >> A_FRAC);
      g_c7[l]    <= ua_c6[l] + G_W'(peak_c6);
    end
    unit_c4 <= unit_c3;
    unit_c5 <= unit_c4;
    peak_c4 <= peak_c3;
    peak_c5 <= peak_c4;
    peak_c6 <= peak_c5;
  end

  // Leading one and mantissa of G, rounded up, and its inverse
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      logic [G_LEAD_W-1:0] lead;
      logic [   G_W-2:0] normal;
      logic [  G_MANT_W:0] mantissa;
      lead = G_LEAD_W'(UNIT_FRAC);
      for (int unsigned i = UNIT_FRAC; i < G_W; i++) begin
        if (g_c7[l][i]) lead = G_LEAD_W'(i);
      end
      normal = (G_W - 1)'(g_c7[l] << (G_LEAD_W'(G_W - 1) - lead));
      mantissa = (G_MANT_W + 1)'(normal[G_W-2-:G_MANT_W]) +
          (G_MANT_W + 1)'(normal[G_W-G_MANT_W-2:0] != '0);
      if (mantissa[G_MANT_W]) begin
        inverse_c8[l] <= INV_G[0];
        g_exp_c8[l]   <= lead - G_LEAD_W'(UNIT_FRAC) + G_LEAD_W'(1);
      end else begin
        inverse_c8[l] <= INV_G[mantissa[G_MANT_W-1:0]];
        g_exp_c8[l]   <= lead - G_LEAD_W'(UNIT_FRAC);
      end
    end
  end

  // Weight over G
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      point_c9[l] <= divide_g(wide_q[WEIGHT_STAGES-1][l], inverse_c8[l], g_exp_c8[l]);
    end
  end

  // ==========================================================================
  // Clock offset leakage
  // ==========================================================================

  logic [TONES_PER_BEAT-1:0][SNR_W-1:0] snr_c23;
  logic [TONES_PER_BEAT-1:0][SNR_W-1:0] snr_c24;

  amr_eq_leakage #(
      .POWER_W   (POWER_W),
      .POWER_FRAC(POWER_FRAC)
  ) u_leakage (
      .clk         (clk),
      .rst_n       (rst_n),
      .apply_valid (apply_valid),
      .apply_parity(apply_parity),
      .apply_rate  (apply_rate),
      .in_power_c2 (power_c2),
      .in_k_c7     (out_side_q[6].k),
      .in_parity_c8(out_side_q[7].parity),
      .in_point_c9 (point_c9),
      .in_valid_c14(out_valid_q[13]),
      .out_snr_c23 (snr_c23)
  );

  always_ff @(posedge clk) begin
    snr_c24 <= snr_c23;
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
    eq_dmp_beat.snr          <= snr_c24;
    eq_dmp_beat.inverse_gain <= gain_bits;
    eq_dmp_beat.erase        <= out_side.h_bad | {TONES_PER_BEAT{out_side.erase}};
    eq_dmp_beat.pilot        <= out_side.pilot;
    eq_dmp_beat.k            <= out_side.k;
    eq_dmp_beat.first        <= out_side.first;
    eq_dmp_beat.last         <= out_side.last;
    eq_dmp_beat.sym_erase    <= out_side.erase;
    eq_dmp_beat.desc         <= out_side.desc;
  end

  logic unused_signals;
  assign unused_signals = ^{rot_unused_valid, gain_unused_valid, out_side.parity};

endmodule
