// ============================================================================
// amr_dmp_llr.sv : max-log soft bits of one tone
// ============================================================================

module amr_dmp_llr
  import amr_pkg::*;
#(
    parameter int unsigned BITS_MAX = 10
) (
    input  logic                               clk,
    input  logic                               in_valid,
    input  cplx_t                              in_y,
    input  logic     [   SNR_W-1:0]            in_snr,
    input  mod_e                               in_modulation,
    input  eq_gain_t                           in_gain,
    input  logic     [         7:0]            in_scale,
    output logic     [BITS_MAX-1:0][LLR_W-1:0] out_llr
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  // Tone values are Q2.13, axis positions in level units are Q8.12. The
  // position is z = y / g, limited to 128 levels either side, which is
  // beyond the outer level of every constellation.
  localparam int unsigned AXIS_BITS = 5;
  localparam int unsigned X_FRAC = 12;
  localparam int unsigned X_W = 21;
  localparam int unsigned C_W = 23;
  localparam int unsigned D_W = 30;
  localparam int unsigned W_W = 29;
  localparam int unsigned WM_W = 12;
  localparam int unsigned P_W = D_W + WM_W + 1;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned LLR_MAX = 31;
  localparam int unsigned SCALE_W = $bits(in_scale);
  localparam int unsigned NORM_W = 16;
  localparam int unsigned INV_SHIFT_W = 5;
  localparam int unsigned BITS_W = 3;
  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned SNR_MANT_W = 4;
  localparam int unsigned SNR_EXP_W = SNR_W - SNR_MANT_W;
  localparam int unsigned ROOT_EXP_W = 3;
  localparam int unsigned FACTOR_W = 18;
  localparam int unsigned FACTOR_PROD_W = NORM_W + GAIN_MANT_W + 1;
  localparam int unsigned FACTOR_DROP = FACTOR_PROD_W - FACTOR_W;
  localparam int unsigned X_SHIFT_W = 5;
  localparam int unsigned X_SHIFT_BASE = 19;
  localparam int unsigned X_LIMIT_LEVELS = 7;
  localparam int unsigned SCALED_W = SAMPLE_W + FACTOR_W + 1;
  localparam int unsigned WIDE_W = SCALED_W + 3;
  localparam int unsigned WEIGHT_W = 1 + SNR_MANT_W + SCALE_W;
  localparam int unsigned MSB_W = $clog2(W_W);
  localparam int unsigned RUN_W = 6;
  localparam int unsigned DIFF_W = RUN_W + 1;
  localparam int unsigned WEIGHT_BIAS = 34;

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [X_W-1:0] axis_t;

  // ==========================================================================
  // Modulation constants
  // ==========================================================================

  // Root of the normalization as a mantissa with its leading one at bit 15
  // and an exponent, its inverse as mantissa and shift
  function automatic logic [NORM_W-1:0] root_mant(input mod_e modulation);
    case (modulation)
      MOD_BPSK:   return 16'd32768;
      MOD_QPSK:   return 16'd46341;
      MOD_QAM16:  return 16'd51811;
      MOD_QAM64:  return 16'd53090;
      MOD_QAM256: return 16'd53405;
      default:    return 16'd53484;
    endcase
  endfunction

  function automatic logic [ROOT_EXP_W-1:0] root_exp(input mod_e modulation);
    case (modulation)
      MOD_BPSK:   return 3'd0;
      MOD_QPSK:   return 3'd0;
      MOD_QAM16:  return 3'd1;
      MOD_QAM64:  return 3'd2;
      MOD_QAM256: return 3'd3;
      default:    return 3'd4;
    endcase
  endfunction

  function automatic logic [NORM_W-1:0] inv_norm(input mod_e modulation);
    case (modulation)
      MOD_BPSK:   return 16'd32768;
      MOD_QPSK:   return 16'd32768;
      MOD_QAM16:  return 16'd52429;
      MOD_QAM64:  return 16'd49932;
      MOD_QAM256: return 16'd49345;
      default:    return 16'd49200;
    endcase
  endfunction

  function automatic logic [INV_SHIFT_W-1:0] inv_shift(input mod_e modulation);
    case (modulation)
      MOD_BPSK:   return 5'd15;
      MOD_QPSK:   return 5'd16;
      MOD_QAM16:  return 5'd19;
      MOD_QAM64:  return 5'd21;
      MOD_QAM256: return 5'd23;
      default:    return 5'd25;
    endcase
  endfunction

  function automatic logic [BITS_W-1:0] axis_bits(input mod_e modulation);
    case (modulation)
      MOD_BPSK:   return 3'd1;
      MOD_QPSK:   return 3'd1;
      MOD_QAM16:  return 3'd2;
      MOD_QAM64:  return 3'd3;
      MOD_QAM256: return 3'd4;
      default:    return 3'd5;
    endcase
  endfunction

  // ==========================================================================
  // Stage 1: input register
  // ==========================================================================

  cplx_t                  y_s1;
  logic     [  SNR_W-1:0] snr_s1;
  mod_e                   mod_s1;
  eq_gain_t               gain_s1;
  logic     [SCALE_W-1:0] scale_s1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      y_s1     <= in_y;
      snr_s1   <= in_snr;
      mod_s1   <= in_modulation;
      gain_s1  <= in_gain;
      scale_s1 <= in_scale;
    end
  end

  // ==========================================================================
  // Stage 2: root of the normalization times the inverse gain
  // ==========================================================================

  // The factor is the root times 1 + m / 4096, and the shift takes off both
  // exponents, so that y x factor x 2^(3 - shift) is the level position with
  // 13 fraction bits.
  cplx_t                 y_s2;
  logic  [    SNR_W-1:0] snr_s2;
  mod_e                  mod_s2;
  logic  [  SCALE_W-1:0] scale_s2;
  logic  [ FACTOR_W-1:0] factor_s2;
  logic  [X_SHIFT_W-1:0] x_shift_s2;

  always_ff @(posedge clk) begin
    logic [FACTOR_PROD_W-1:0] product;
    logic [    X_SHIFT_W-1:0] exponent;
    product  = FACTOR_PROD_W'(root_mant(mod_s1)) * FACTOR_PROD_W'({1'b1, gain_s1.mantissa});
    exponent = X_SHIFT_W'(root_exp(mod_s1)) + X_SHIFT_W'(gain_s1.exponent);
    factor_s2  <= FACTOR_W'(product >> FACTOR_DROP);
    x_shift_s2 <= X_SHIFT_W'(X_SHIFT_BASE) - exponent;
    y_s2       <= y_s1;
    snr_s2     <= snr_s1;
    mod_s2     <= mod_s1;
    scale_s2   <= scale_s1;
  end

  // ==========================================================================
  // Stage 3: level scaling and weight
  // ==========================================================================

  logic signed [ SCALED_W-1:0] x_re_s3;
  logic signed [ SCALED_W-1:0] x_im_s3;
  logic        [X_SHIFT_W-1:0] x_shift_s3;
  logic        [ WEIGHT_W-1:0] weight_s3;
  logic        [SNR_EXP_W-1:0] snr_exp_s3;
  mod_e                        mod_s3;

  always_ff @(posedge clk) begin
    x_re_s3    <= y_s2.re * $signed({1'b0, factor_s2});
    x_im_s3    <= y_s2.im * $signed({1'b0, factor_s2});
    x_shift_s3 <= x_shift_s2;
    weight_s3  <= {1'b1, snr_s2[SNR_MANT_W-1:0]} * scale_s2;
    snr_exp_s3 <= snr_s2[SNR_W-1:SNR_MANT_W];
    mod_s3     <= mod_s2;
  end

  // ==========================================================================
  // Stage 4: rounding and weight product
  // ==========================================================================

  // Shifted to one bit past the level point, limited, then rounded
  localparam logic signed [WIDE_W-1:0] X_LIMIT = (WIDE_W'(1) <<< (X_FRAC + 1 + X_LIMIT_LEVELS)) -
      WIDE_W'(1);

  function automatic axis_t axis_position(input logic signed [SCALED_W-1:0] product,
                                          input logic [X_SHIFT_W-1:0] shift);
    logic signed [WIDE_W-1:0] wide;
    wide = (WIDE_W'(product) <<< 3) >>> shift;
    if (wide > X_LIMIT) wide = X_LIMIT;
    if (wide < -X_LIMIT) wide = -X_LIMIT;
    return axis_t'((wide + WIDE_W'(1)) >>> 1);
  endfunction

  axis_t                 x_re_s4;
  axis_t                 x_im_s4;
  logic  [      W_W-1:0] weight_s4;
  logic  [SNR_EXP_W-1:0] snr_exp_s4;
  mod_e                  mod_s4;

  always_ff @(posedge clk) begin
    x_re_s4    <= axis_position(x_re_s3, x_shift_s3);
    x_im_s4    <= axis_position(x_im_s3, x_shift_s3);
    weight_s4  <= weight_s3 * inv_norm(mod_s3);
    snr_exp_s4 <= snr_exp_s3;
    mod_s4     <= mod_s3;
  end

  // ==========================================================================
  // Stage 5: nearest level and weight normalization
  // ==========================================================================

  function automatic level_t nearest_level(input axis_t x, input logic [BITS_W-1:0] bits);
    level_t top;
    axis_t  floor_half;
    top        = level_t'((level_t'(1) <<< bits) - level_t'(1));
    floor_half = x >>> (X_FRAC + 1);
    if (x >= (axis_t'(top) <<< X_FRAC)) return top;
    if (x < -(axis_t'(top) <<< X_FRAC)) return -top;
    return level_t'(floor_half * 2 + 1);
  endfunction

  level_t               near_re_s5;
  level_t               near_im_s5;
  axis_t                x_re_s5;
  axis_t                x_im_s5;
  logic   [ BITS_W-1:0] bits_s5;
  logic   [   WM_W-1:0] weight_mant_s5;
  logic   [SHIFT_W-1:0] shift_s5;
  mod_e                 mod_s5;

  logic   [  MSB_W-1:0] weight_msb;
  logic   [   WM_W-1:0] weight_mant;
  logic   [  MSB_W-1:0] weight_exp;

  always_comb begin
    weight_msb = '0;
    for (int unsigned i = 0; i < W_W; i++) begin
      if (weight_s4[i]) weight_msb = MSB_W'(i);
    end
    if (weight_msb >= MSB_W'(WM_W - 1)) begin
      weight_exp  = weight_msb - MSB_W'(WM_W - 1);
      weight_mant = WM_W'(weight_s4 >> weight_exp);
    end else begin
      weight_exp  = '0;
      weight_mant = WM_W'(weight_s4);
    end
  end

  // LLR = D x mant x 2^(exp + snr_exp - WEIGHT_BIAS - inv_shift), D with
  // X_FRAC bits
  always_ff @(posedge clk) begin
    near_re_s5 <= nearest_level(x_re_s4, axis_bits(mod_s4));
    near_im_s5 <= nearest_level(x_im_s4, axis_bits(mod_s4));
    x_re_s5 <= x_re_s4;
    x_im_s5 <= x_im_s4;
    bits_s5 <= axis_bits(mod_s4);
    weight_mant_s5 <= weight_mant;
    shift_s5 <= SHIFT_W'(WEIGHT_BIAS) + SHIFT_W'(inv_shift(
        mod_s4
    )) - SHIFT_W'(snr_exp_s4) - SHIFT_W'(weight_exp);
    mod_s5 <= mod_s4;
  end

  // ==========================================================================
  // Stage 6: opposite level per bit
  // ==========================================================================

  // The closest level whose bit differs from the nearest level lies just
  // across the nearer edge of the nearest level's run of equal bits.
  function automatic logic [DIFF_W+C_W-1:0] bit_terms(input axis_t x, input level_t near,
                                                      input logic [BITS_W-1:0] bits,
                                                      input logic [BITS_W-1:0] bit_index);
    level_t                   top;
    logic        [ RUN_W-1:0] idx;
    logic        [ RUN_W-1:0] half_run;
    logic        [ RUN_W-1:0] run;
    logic        [ RUN_W-1:0] run_count;
    logic        [DIFF_W-1:0] idx_low;
    logic        [DIFF_W-1:0] idx_high;
    level_t                   mid;
    level_t                   opp;
    logic signed [DIFF_W-1:0] diff;
    logic signed [   C_W-1:0] offset;
    logic                     use_low;
    top = level_t'((level_t'(1) <<< bits) - level_t'(1));
    idx = RUN_W'((top - near) >>> 1);
    half_run = RUN_W'(1) << (bits - BITS_W'(1) - bit_index);
    run = (idx + half_run) >> (bits - bit_index);
    run_count = RUN_W'(1) << bit_index;
    idx_low = DIFF_W'(2 * half_run * run) - DIFF_W'(half_run) - DIFF_W'(1);
    idx_high = DIFF_W'(2 * half_run * run) + DIFF_W'(half_run);
    mid = level_t'(top + level_t'(1) - level_t'(4 * half_run * run));
    use_low = (run != 0) && ((x >= (axis_t'(mid) <<< X_FRAC)) || (run >= run_count));
    opp = use_low ? level_t'(top - level_t'(2 * idx_low)) : level_t'(top - level_t'(2 * idx_high));
    diff = run[0] ? DIFF_W'(opp - near) : DIFF_W'(near - opp);
    offset = (C_W'(x) <<< 1) - (C_W'(near + opp) <<< X_FRAC);
    return {diff, offset};
  endfunction

  logic [AXIS_BITS-1:0][DIFF_W-1:0] diff_re_s6;
  logic [AXIS_BITS-1:0][DIFF_W-1:0] diff_im_s6;
  logic [AXIS_BITS-1:0][   C_W-1:0] offset_re_s6;
  logic [AXIS_BITS-1:0][   C_W-1:0] offset_im_s6;
  logic [     WM_W-1:0]             weight_mant_s6;
  logic [  SHIFT_W-1:0]             shift_s6;
  mod_e                             mod_s6;

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < AXIS_BITS; i++) begin
      if (BITS_W'(i) < bits_s5) begin
        {diff_re_s6[i], offset_re_s6[i]} <= bit_terms(x_re_s5, near_re_s5, bits_s5, BITS_W'(i));
        {diff_im_s6[i], offset_im_s6[i]} <= bit_terms(x_im_s5, near_im_s5, bits_s5, BITS_W'(i));
      end else begin
        diff_re_s6[i]   <= '0;
        diff_im_s6[i]   <= '0;
        offset_re_s6[i] <= '0;
        offset_im_s6[i] <= '0;
      end
    end
    weight_mant_s6 <= weight_mant_s5;
    shift_s6       <= shift_s5;
    mod_s6         <= mod_s5;
  end

  // ==========================================================================
  // Stage 7: distance differences in bit order
  // ==========================================================================

  logic signed [BITS_MAX-1:0][D_W-1:0] dist_s7;
  logic        [    WM_W-1:0]          weight_mant_s7;
  logic        [ SHIFT_W-1:0]          shift_s7;

  always_ff @(posedge clk) begin
    dist_s7 <= '0;
    case (mod_s6)
      MOD_BPSK: begin
        dist_s7[0] <= D_W'($signed(diff_re_s6[0]) * $signed(offset_re_s6[0]));
      end
      MOD_QPSK: begin
        dist_s7[0] <= D_W'($signed(diff_re_s6[0]) * $signed(offset_re_s6[0]));
        dist_s7[1] <= D_W'($signed(diff_im_s6[0]) * $signed(offset_im_s6[0]));
      end
      MOD_QAM16: begin
        for (int unsigned i = 0; i < 2; i++) begin
          dist_s7[i]   <= D_W'($signed(diff_re_s6[i]) * $signed(offset_re_s6[i]));
          dist_s7[2+i] <= D_W'($signed(diff_im_s6[i]) * $signed(offset_im_s6[i]));
        end
      end
      MOD_QAM64: begin
        for (int unsigned i = 0; i < 3; i++) begin
          dist_s7[i]   <= D_W'($signed(diff_re_s6[i]) * $signed(offset_re_s6[i]));
          dist_s7[3+i] <= D_W'($signed(diff_im_s6[i]) * $signed(offset_im_s6[i]));
        end
      end
      MOD_QAM256: begin
        for (int unsigned i = 0; i < 4; i++) begin
          dist_s7[i]   <= D_W'($signed(diff_re_s6[i]) * $signed(offset_re_s6[i]));
          dist_s7[4+i] <= D_W'($signed(diff_im_s6[i]) * $signed(offset_im_s6[i]));
        end
      end
      default: begin
        for (int unsigned i = 0; i < 5; i++) begin
          dist_s7[i]   <= D_W'($signed(diff_re_s6[i]) * $signed(offset_re_s6[i]));
          dist_s7[5+i] <= D_W'($signed(diff_im_s6[i]) * $signed(offset_im_s6[i]));
        end
      end
    endcase
    weight_mant_s7 <= weight_mant_s6;
    shift_s7       <= shift_s6;
  end

  // ==========================================================================
  // Stage 8: weighting
  // ==========================================================================

  logic [BITS_MAX-1:0][P_W-2:0] mag_s8;
  logic [BITS_MAX-1:0]          neg_s8;
  logic [ SHIFT_W-1:0]          shift_s8;

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < BITS_MAX; i++) begin
      logic signed [D_W-1:0] dist_abs;
      dist_abs = dist_s7[i][D_W-1] ? -dist_s7[i] : dist_s7[i];
      mag_s8[i] <= (P_W - 1)'($unsigned(dist_abs) * weight_mant_s7);
      neg_s8[i] <= dist_s7[i][D_W-1];
    end
    shift_s8 <= shift_s7;
  end

  // ==========================================================================
  // Stage 9: shift to one bit past the output point
  // ==========================================================================

  logic [BITS_MAX-1:0][P_W-2:0] half_s9;
  logic [BITS_MAX-1:0]          neg_s9;

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < BITS_MAX; i++) begin
      half_s9[i] <= mag_s8[i] >> (shift_s8 - SHIFT_W'(1));
    end
    neg_s9 <= neg_s8;
  end

  // ==========================================================================
  // Stage 10: round half away from zero and saturate
  // ==========================================================================

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < BITS_MAX; i++) begin
      logic [  P_W-1:0] rounded;
      logic [LLR_W-1:0] mag;
      rounded = ({1'b0, half_s9[i]} + P_W'(1)) >> 1;
      mag     = (rounded > P_W'(LLR_MAX)) ? LLR_W'(LLR_MAX) : LLR_W'(rounded);
      out_llr[i] <= neg_s9[i] ? LLR_W'(-$signed({1'b0, mag})) : LLR_W'(mag);
    end
  end

endmodule
