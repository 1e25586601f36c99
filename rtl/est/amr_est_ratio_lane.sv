// ============================================================================
// amr_est_ratio_lane.sv : per-tone image ratio and Moose term
// ============================================================================

module amr_est_ratio_lane
  import amr_pkg::*;
  import amr_est_table_pkg::*;
#(
    parameter int unsigned POWER_W = 32,
    parameter int unsigned RHO_SUM_W = 26,
    parameter int unsigned ACC_W = 32,
    parameter int unsigned WIDE_W = 43,
    parameter int unsigned GROUP_SUM_W = 40,
    parameter int unsigned COUNT_W = 10
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           flush,
    input  logic                                           bins_lane_valid,
    input  logic                                           bins_lane_last,
    input  logic                                           bins_lane_used,
    input  logic                                           bins_lane_clip,
    input  logic        [EST_GROUP_W-1:0]                  bins_lane_group,
    input  cplx_t                                          bins_lane_p1,
    input  cplx_t                                          bins_lane_m1,
    input  cplx_t                                          bins_lane_p2,
    input  cplx_t                                          bins_lane_m2,
    input  logic        [    POWER_W-1:0]                  bins_lane_threshold,
    output logic                                           lane_post_done,
    output logic signed [  RHO_SUM_W-1:0]                  lane_post_rho_re,
    output logic signed [  RHO_SUM_W-1:0]                  lane_post_rho_im,
    output logic        [      ACC_W-1:0]                  lane_post_rho_power,
    output logic signed [     WIDE_W-1:0]                  lane_post_moose_re,
    output logic signed [     WIDE_W-1:0]                  lane_post_moose_im,
    output logic        [     WIDE_W-1:0]                  lane_post_power,
    output logic        [ EST_GROUPS-1:0][GROUP_SUM_W-1:0] lane_post_group_power,
    output logic signed [ EST_GROUPS-1:0][GROUP_SUM_W-1:0] lane_post_group_moose_re,
    output logic signed [ EST_GROUPS-1:0][GROUP_SUM_W-1:0] lane_post_group_moose_im,
    output logic        [    COUNT_W-1:0]                  lane_post_count
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned PROD_W = 2 * TONE_W;
  localparam int unsigned NUM_W = PROD_W + 2;
  localparam int unsigned POWER_SHIFT = 9;
  localparam int unsigned TONE_POWER_W = PROD_W - POWER_SHIFT;
  localparam int unsigned RHO_FRAC = 14;
  localparam int unsigned NUM_FRAC = 13;
  localparam int unsigned RHO_POWER_SHIFT = 2 * RHO_FRAC - 18;
  localparam int unsigned MANT_W = 18;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_AW = $clog2(QUEUE_DEPTH);

  // Number of candidate tones, so that the weak test needs no divide
  localparam int unsigned CANDIDATES = EST_BIN_MAX - EST_BIN_MIN + 1;

  function automatic logic signed [PROD_W-1:0] mul(input logic signed [TONE_W-1:0] a,
                                                   input logic signed [TONE_W-1:0] b);
    logic signed [PROD_W-1:0] product;
    product = a * b;
    return product;
  endfunction

  // ==========================================================================
  // Stage 1: products
  // ==========================================================================

  logic                          valid_s1;
  logic                          last_s1;
  logic                          used_s1;
  logic        [EST_GROUP_W-1:0] group_s1;
  logic        [EST_GROUP_W-1:0] group_s2;
  logic        [EST_GROUP_W-1:0] group_s3;
  logic        [EST_GROUP_W-1:0] group_s4;
  logic        [EST_GROUP_W-1:0] group_s5;
  logic signed [     PROD_W-1:0] num1_prod_s1  [4];
  logic signed [     PROD_W-1:0] num2_prod_s1  [4];
  logic signed [     PROD_W-1:0] power1_prod_s1[2];
  logic signed [     PROD_W-1:0] power2_prod_s1[2];
  logic signed [     PROD_W-1:0] moose_prod_s1 [4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      last_s1  <= 1'b0;
      used_s1  <= 1'b0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
      last_s1  <= 1'b0;
      used_s1  <= 1'b0;
    end else begin
      valid_s1 <= bins_lane_valid;
      last_s1  <= bins_lane_valid && bins_lane_last;
      used_s1  <= bins_lane_valid && bins_lane_used && !bins_lane_clip;
    end
  end

  // R(-b) R(b), |R(b)|^2 and R1*(b) R2(b)
  always_ff @(posedge clk) begin
    if (bins_lane_valid) begin
      group_s1          <= bins_lane_group;
      num1_prod_s1[0]   <= mul(bins_lane_m1.re, bins_lane_p1.re);
      num1_prod_s1[1]   <= mul(bins_lane_m1.im, bins_lane_p1.im);
      num1_prod_s1[2]   <= mul(bins_lane_m1.re, bins_lane_p1.im);
      num1_prod_s1[3]   <= mul(bins_lane_m1.im, bins_lane_p1.re);
      num2_prod_s1[0]   <= mul(bins_lane_m2.re, bins_lane_p2.re);
      num2_prod_s1[1]   <= mul(bins_lane_m2.im, bins_lane_p2.im);
      num2_prod_s1[2]   <= mul(bins_lane_m2.re, bins_lane_p2.im);
      num2_prod_s1[3]   <= mul(bins_lane_m2.im, bins_lane_p2.re);
      power1_prod_s1[0] <= mul(bins_lane_p1.re, bins_lane_p1.re);
      power1_prod_s1[1] <= mul(bins_lane_p1.im, bins_lane_p1.im);
      power2_prod_s1[0] <= mul(bins_lane_p2.re, bins_lane_p2.re);
      power2_prod_s1[1] <= mul(bins_lane_p2.im, bins_lane_p2.im);
      moose_prod_s1[0]  <= mul(bins_lane_p1.re, bins_lane_p2.re);
      moose_prod_s1[1]  <= mul(bins_lane_p1.im, bins_lane_p2.im);
      moose_prod_s1[2]  <= mul(bins_lane_p1.re, bins_lane_p2.im);
      moose_prod_s1[3]  <= mul(bins_lane_p1.im, bins_lane_p2.re);
    end
  end

  // ==========================================================================
  // Stage 2: per-symbol sums
  // ==========================================================================

  logic                     valid_s2;
  logic                     last_s2;
  logic                     used_s2;
  logic signed [  PROD_W:0] num1_re_s2;
  logic signed [  PROD_W:0] num1_im_s2;
  logic signed [  PROD_W:0] num2_re_s2;
  logic signed [  PROD_W:0] num2_im_s2;
  logic        [PROD_W-1:0] power1_s2;
  logic        [PROD_W-1:0] power2_s2;
  logic signed [  PROD_W:0] moose_re_s2;
  logic signed [  PROD_W:0] moose_im_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      last_s2  <= 1'b0;
      used_s2  <= 1'b0;
    end else if (flush) begin
      valid_s2 <= 1'b0;
      last_s2  <= 1'b0;
      used_s2  <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      last_s2  <= last_s1;
      used_s2  <= used_s1;
    end
  end

  // Tones saturate at +-32767, so each power is below 2^31.
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      group_s2    <= group_s1;
      num1_re_s2  <= (PROD_W + 1)'(num1_prod_s1[0]) - (PROD_W + 1)'(num1_prod_s1[1]);
      num1_im_s2  <= (PROD_W + 1)'(num1_prod_s1[2]) + (PROD_W + 1)'(num1_prod_s1[3]);
      num2_re_s2  <= (PROD_W + 1)'(num2_prod_s1[0]) - (PROD_W + 1)'(num2_prod_s1[1]);
      num2_im_s2  <= (PROD_W + 1)'(num2_prod_s1[2]) + (PROD_W + 1)'(num2_prod_s1[3]);
      power1_s2   <= $unsigned(power1_prod_s1[0]) + $unsigned(power1_prod_s1[1]);
      power2_s2   <= $unsigned(power2_prod_s1[0]) + $unsigned(power2_prod_s1[1]);
      moose_re_s2 <= (PROD_W + 1)'(moose_prod_s1[0]) + (PROD_W + 1)'(moose_prod_s1[1]);
      moose_im_s2 <= (PROD_W + 1)'(moose_prod_s1[2]) - (PROD_W + 1)'(moose_prod_s1[3]);
    end
  end

  // ==========================================================================
  // Stage 3: both symbols, reciprocal launch
  // ==========================================================================

  logic                           valid_s3;
  logic                           last_s3;
  logic                           used_s3;
  logic signed [       NUM_W-1:0] num_re_s3;
  logic signed [       NUM_W-1:0] num_im_s3;
  logic        [      PROD_W-1:0] den_s3;
  logic        [TONE_POWER_W-1:0] power_s3;
  logic signed [        PROD_W:0] moose_re_s3;
  logic signed [        PROD_W:0] moose_im_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      last_s3  <= 1'b0;
      used_s3  <= 1'b0;
    end else if (flush) begin
      valid_s3 <= 1'b0;
      last_s3  <= 1'b0;
      used_s3  <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      last_s3  <= last_s2;
      used_s3  <= used_s2 && (power1_s2 != '0 || power2_s2 != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      group_s3    <= group_s2;
      num_re_s3   <= NUM_W'(num1_re_s2) + NUM_W'(num2_re_s2);
      num_im_s3   <= NUM_W'(num1_im_s2) + NUM_W'(num2_im_s2);
      den_s3      <= power1_s2 + power2_s2;
      power_s3    <= TONE_POWER_W'(power1_s2 >> POWER_SHIFT);
      moose_re_s3 <= moose_re_s2;
      moose_im_s3 <= moose_im_s2;
    end
  end

  localparam int unsigned FLIGHT_W = 4;

  logic                recip_out_valid;
  logic                recip_valid;
  logic [  MANT_W-1:0] recip_mant;
  logic [         5:0] recip_shift;
  logic [FLIGHT_W-1:0] in_flight_q;
  logic [FLIGHT_W-1:0] in_flight_next;
  logic [FLIGHT_W-1:0] stale_q;

  amr_recip #(
      .IN_W (PROD_W),
      .OUT_W(MANT_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s3),
      .in_x     (den_s3),
      .out_valid(recip_out_valid),
      .out_mant (recip_mant),
      .out_shift(recip_shift)
  );

  // The reciprocal is not flushed. Requests still in it at a flush are
  // counted, and their results are discarded as they come out.
  assign in_flight_next = in_flight_q + FLIGHT_W'(valid_s3) - FLIGHT_W'(recip_out_valid);
  assign recip_valid    = recip_out_valid && stale_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      stale_q     <= '0;
    end else begin
      in_flight_q <= in_flight_next;
      if (flush) begin
        stale_q <= in_flight_next;
      end else if (recip_out_valid && stale_q != '0) begin
        stale_q <= stale_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Stage 4 and 5: weak-tone test
  // ==========================================================================

  logic                      valid_s4;
  logic                      last_s4;
  logic                      used_s4;
  logic        [POWER_W-1:0] scaled_power_s4;
  logic signed [  NUM_W-1:0] num_re_s4;
  logic signed [  NUM_W-1:0] num_im_s4;
  logic signed [   PROD_W:0] moose_re_s4;
  logic signed [   PROD_W:0] moose_im_s4;
  logic        [ PROD_W-1:0] den_s4;
  logic                      valid_s5;
  logic                      last_s5;
  logic                      used_s5;
  logic signed [  NUM_W-1:0] num_re_s5;
  logic signed [  NUM_W-1:0] num_im_s5;
  logic signed [   PROD_W:0] moose_re_s5;
  logic signed [   PROD_W:0] moose_im_s5;
  logic        [ PROD_W-1:0] den_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      last_s4  <= 1'b0;
      used_s4  <= 1'b0;
      valid_s5 <= 1'b0;
      last_s5  <= 1'b0;
      used_s5  <= 1'b0;
    end else if (flush) begin
      valid_s4 <= 1'b0;
      last_s4  <= 1'b0;
      used_s4  <= 1'b0;
      valid_s5 <= 1'b0;
      last_s5  <= 1'b0;
      used_s5  <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
      last_s4  <= last_s3;
      used_s4  <= used_s3;
      valid_s5 <= valid_s4;
      last_s5  <= last_s4;
      used_s5  <= used_s4 && scaled_power_s4 >= bins_lane_threshold;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      scaled_power_s4 <= POWER_W'(power_s3) * POWER_W'(CANDIDATES);
      num_re_s4       <= num_re_s3;
      num_im_s4       <= num_im_s3;
      moose_re_s4     <= moose_re_s3;
      moose_im_s4     <= moose_im_s3;
      den_s4          <= den_s3;
      group_s4        <= group_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      num_re_s5   <= num_re_s4;
      num_im_s5   <= num_im_s4;
      moose_re_s5 <= moose_re_s4;
      moose_im_s5 <= moose_im_s4;
      den_s5      <= den_s4;
      group_s5    <= group_s4;
    end
  end

  // ==========================================================================
  // Moose sum, pair power and tone count
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_post_moose_re <= '0;
      lane_post_moose_im <= '0;
      lane_post_count    <= '0;
    end else if (flush) begin
      lane_post_moose_re <= '0;
      lane_post_moose_im <= '0;
      lane_post_count    <= '0;
    end else if (valid_s5 && used_s5) begin
      lane_post_moose_re <= lane_post_moose_re + WIDE_W'(moose_re_s5);
      lane_post_moose_im <= lane_post_moose_im + WIDE_W'(moose_im_s5);
      lane_post_count    <= lane_post_count + 1'b1;
    end
  end

  // The noise ratio takes every candidate pair, weak, clipped or not, each
  // adding to its own group. The sums are exact, because the ratio is the
  // small difference between the power and twice the Moose magnitudes.
  logic [4:0] candidate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_q <= '0;
    end else if (flush) begin
      candidate_q <= '0;
    end else begin
      candidate_q <= {candidate_q[3:0], bins_lane_valid && bins_lane_used};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_post_power          <= '0;
      lane_post_group_power    <= '0;
      lane_post_group_moose_re <= '0;
      lane_post_group_moose_im <= '0;
    end else if (flush) begin
      lane_post_power          <= '0;
      lane_post_group_power    <= '0;
      lane_post_group_moose_re <= '0;
      lane_post_group_moose_im <= '0;
    end else if (valid_s5 && candidate_q[4]) begin
      lane_post_power <= lane_post_power + WIDE_W'(den_s5);
      lane_post_group_power[group_s5] <= lane_post_group_power[group_s5] + GROUP_SUM_W'(den_s5);
      lane_post_group_moose_re[group_s5] <= lane_post_group_moose_re[group_s5] +
          GROUP_SUM_W'(moose_re_s5);
      lane_post_group_moose_im[group_s5] <= lane_post_group_moose_im[group_s5] +
          GROUP_SUM_W'(moose_im_s5);
    end
  end

  // ==========================================================================
  // Reciprocal alignment
  // ==========================================================================

  // The reciprocal is a fixed pipeline, but its depth belongs to the common
  // block, so the numerators wait in a small queue instead of a matched delay.
  typedef struct packed {
    logic                    last;
    logic                    used;
    logic signed [NUM_W-1:0] re;
    logic signed [NUM_W-1:0] im;
  } pending_t;

  pending_t                pending_q    [QUEUE_DEPTH];
  logic     [QUEUE_AW-1:0] pending_wr_q;
  logic     [QUEUE_AW-1:0] pending_rd_q;
  pending_t                pending_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_wr_q <= '0;
      pending_rd_q <= '0;
    end else if (flush) begin
      pending_wr_q <= '0;
      pending_rd_q <= '0;
    end else begin
      if (valid_s5) begin
        pending_wr_q <= pending_wr_q + 1'b1;
      end
      if (recip_valid) begin
        pending_rd_q <= pending_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      pending_q[pending_wr_q] <= '{last: last_s5, used: used_s5, re: num_re_s5, im: num_im_s5};
    end
  end

  assign pending_head = pending_q[pending_rd_q];

  // ==========================================================================
  // Ratio stages
  // ==========================================================================

  // The numerator is brought to 2^NUM_FRAC times the ratio: shifted right by
  // shift - NUM_FRAC less one in the first stage, rounded and saturated in the
  // second. A left shift only happens for a denominator below 2^13, where the
  // numerator is below 2^23, so 38 bits hold it.
  localparam int unsigned SCALE_W = 38;

  function automatic logic signed [SCALE_W-1:0] pre_shift(input logic signed [NUM_W-1:0] value,
                                                          input logic [5:0] shift);
    if (shift > 6'(NUM_FRAC)) begin
      return SCALE_W'(value >>> (shift - 6'(NUM_FRAC) - 6'd1));
    end
    return SCALE_W'(value) <<< (6'(NUM_FRAC) - shift);
  endfunction

  function automatic logic signed [TONE_W-1:0] round_num(input logic signed [SCALE_W-1:0] value,
                                                         input logic round);
    logic signed [SCALE_W-1:0] scaled;
    logic signed [SCALE_W-1:0] limit;
    limit  = SCALE_W'((1 << (TONE_W - 1)) - 1);
    scaled = round ? (value + SCALE_W'(1)) >>> 1 : value;
    if (scaled > limit) begin
      return TONE_W'(limit);
    end else if (scaled < -limit) begin
      return TONE_W'(-limit);
    end
    return TONE_W'(scaled);
  endfunction

  function automatic logic signed [TONE_W-1:0] round_ratio(input logic signed [PROD_W-1:0] value);
    logic signed [PROD_W-RHO_FRAC:0] half_step;
    logic signed [PROD_W-RHO_FRAC:0] limit;
    limit = (PROD_W - RHO_FRAC + 1)'((1 << (TONE_W - 1)) - 1);
    half_step = ((PROD_W - RHO_FRAC + 1)'(value >>> (RHO_FRAC - 1)) + (PROD_W - RHO_FRAC + 1)'(1)) >>> 1;
    if (half_step > limit) begin
      return TONE_W'(limit);
    end else if (half_step < -limit) begin
      return TONE_W'(-limit);
    end
    return TONE_W'(half_step);
  endfunction

  localparam int unsigned RATIO_STAGES = 6;

  logic        [RATIO_STAGES-1:0] valid_r;
  logic        [RATIO_STAGES-1:0] last_r;
  logic        [RATIO_STAGES-1:0] used_r;
  logic signed [     SCALE_W-1:0] num_re_r1;
  logic signed [     SCALE_W-1:0] num_im_r1;
  logic                           round_r1;
  logic        [      TONE_W-1:0] mant_r1;
  logic signed [      TONE_W-1:0] num_re_r2;
  logic signed [      TONE_W-1:0] num_im_r2;
  logic        [      TONE_W-1:0] mant_r2;
  logic signed [      PROD_W-1:0] ratio_re_r3;
  logic signed [      PROD_W-1:0] ratio_im_r3;
  logic signed [      TONE_W-1:0] rho_re_r4;
  logic signed [      TONE_W-1:0] rho_im_r4;
  logic signed [      PROD_W-1:0] square_re_r5;
  logic signed [      PROD_W-1:0] square_im_r5;
  logic        [       ACC_W-1:0] rho_power_r6;
  logic        [      TONE_W-1:0] mant_round;

  // Index i of the flags belongs to stage r(i + 1).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r <= '0;
      last_r  <= '0;
      used_r  <= '0;
    end else if (flush) begin
      valid_r <= '0;
      last_r  <= '0;
      used_r  <= '0;
    end else begin
      valid_r <= {valid_r[RATIO_STAGES-2:0], recip_valid};
      last_r  <= {last_r[RATIO_STAGES-2:0], recip_valid && pending_head.last};
      used_r  <= {used_r[RATIO_STAGES-2:0], recip_valid && pending_head.used};
    end
  end

  // The mantissa lies in (2^16, 2^17], so two bits off leaves 16 bits.
  assign mant_round = TONE_W'((recip_mant + MANT_W'(2)) >> 2);

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      num_re_r1 <= pre_shift(pending_head.re, recip_shift);
      num_im_r1 <= pre_shift(pending_head.im, recip_shift);
      round_r1  <= recip_shift > 6'(NUM_FRAC);
      mant_r1   <= mant_round;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r[0]) begin
      num_re_r2 <= round_num(num_re_r1, round_r1);
      num_im_r2 <= round_num(num_im_r1, round_r1);
      mant_r2   <= mant_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r[1]) begin
      ratio_re_r3 <= num_re_r2 * $signed({1'b0, mant_r2});
      ratio_im_r3 <= num_im_r2 * $signed({1'b0, mant_r2});
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r[2]) begin
      rho_re_r4 <= round_ratio(ratio_re_r3);
      rho_im_r4 <= round_ratio(ratio_im_r3);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r[3]) begin
      square_re_r5 <= mul(rho_re_r4, rho_re_r4);
      square_im_r5 <= mul(rho_im_r4, rho_im_r4);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r[4]) begin
      rho_power_r6 <= ($unsigned(square_re_r5) + $unsigned(square_im_r5)) >> RHO_POWER_SHIFT;
    end
  end

  // ==========================================================================
  // Ratio sums
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_post_rho_re <= '0;
      lane_post_rho_im <= '0;
    end else if (flush) begin
      lane_post_rho_re <= '0;
      lane_post_rho_im <= '0;
    end else if (valid_r[3] && used_r[3]) begin
      lane_post_rho_re <= lane_post_rho_re + RHO_SUM_W'(rho_re_r4);
      lane_post_rho_im <= lane_post_rho_im + RHO_SUM_W'(rho_im_r4);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_post_rho_power <= '0;
    end else if (flush) begin
      lane_post_rho_power <= '0;
    end else if (valid_r[5] && used_r[5]) begin
      lane_post_rho_power <= lane_post_rho_power + rho_power_r6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_post_done <= 1'b0;
    end else if (flush) begin
      lane_post_done <= 1'b0;
    end else if (valid_r[5] && last_r[5]) begin
      lane_post_done <= 1'b1;
    end
  end

endmodule
