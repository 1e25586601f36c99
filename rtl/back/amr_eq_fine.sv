// ============================================================================
// amr_eq_fine.sv : fine timing residual from mirror pilot pairs
// ============================================================================

module amr_eq_fine
  import amr_pkg::*;
#(
    parameter int unsigned FINE_W    = 24,
    parameter int unsigned FINE_FRAC = 22
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             in_valid,
    input  logic        [               3:0]                 in_beat,
    input  cplx_t       [TONES_PER_BEAT-1:0]                 in_z,
    input  logic        [TONES_PER_BEAT-1:0]                 in_ok,
    input  logic        [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] in_k,
    output logic                                             out_valid,
    output logic signed [        FINE_W-1:0]                 out_e
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  localparam int unsigned HALF_BEATS = PILOT_BEATS / 2;
  localparam int unsigned PROD_W = 2 * TONE_W + 1;
  localparam int unsigned PART_W = 16;
  localparam int unsigned K_W = TONE_IDX_W;
  localparam int unsigned TERM_W = PART_W + K_W;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned RECIP_W = 18;
  localparam int unsigned NORM_W = 16;
  localparam int unsigned QUOT_W = 21;

  // A pair product of unit pilots is 2^26, cut to 2^14 so that it fits 16
  // bits up to a pair magnitude of 2. B drops 10 more bits after its first
  // multiply by k, so A / B carries a factor of 2^10.
  localparam int unsigned PART_DROP = 12;
  localparam int unsigned B_DROP = 10;

  // A is aligned to 2^(12 - lead(B)), so A / B = A_n 2^-12 within a factor
  // of two and A_n x 1 / B is (A / B) 2^29.
  localparam int unsigned NORM_POINT = 12;
  localparam int unsigned QUOT_DROP = 13;

  // e = -(N / 4 pi) 2^-10 A / B = -(A / B) / 2 pi. The quotient has 16
  // fractional bits, so e 2^22 is the quotient times 2^6 / 2 pi, here
  // 10,430 / 2^10.
  localparam logic [14:0] TO_SAMPLES = 15'd10430;
  localparam int unsigned SCALE_DROP = 10;
  localparam logic signed [FINE_W-1:0] E_LIMIT = FINE_W'(1 << FINE_FRAC);

  // ==========================================================================
  // Mirror store
  // ==========================================================================

  // Negative pilots wait here for their positive partners. Pilot beat 7 + j
  // holds k = 10 + 80 j to 70 + 80 j, whose mirrors are in beat 6 - j with
  // the lanes reversed. The store has eight entries so that the index of a
  // lower beat, which is not used, stays inside it.
  cplx_t [HALF_BEATS:0][TONES_PER_BEAT-1:0] neg_z_q;
  logic  [HALF_BEATS:0][TONES_PER_BEAT-1:0] neg_ok_q;
  logic                                     upper;
  logic  [         2:0]                     mirror_beat;

  assign upper       = in_beat >= 4'(HALF_BEATS);
  assign mirror_beat = 3'(4'(PILOT_BEATS - 1) - in_beat);

  always_ff @(posedge clk) begin
    if (in_valid && !upper) begin
      neg_z_q[in_beat[2:0]]  <= in_z;
      neg_ok_q[in_beat[2:0]] <= in_ok;
    end
  end

  // ==========================================================================
  // Stage 0 to 3: mirror pairs, products z_k z_-k*, cut to 16 bits
  // ==========================================================================

  // Stage 0: each positive pilot with its mirror
  cplx_t [TONES_PER_BEAT-1:0]                 sel_z_q;
  cplx_t [TONES_PER_BEAT-1:0]                 sel_mirror_q;
  logic  [TONES_PER_BEAT-1:0]                 sel_ok_q;
  logic  [TONES_PER_BEAT-1:0][TONE_IDX_W-1:0] sel_k_q;
  logic                                       sel_valid_q;
  logic                                       sel_first_q;
  logic                                       sel_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      sel_first_q <= 1'b0;
      sel_last_q  <= 1'b0;
    end else begin
      sel_valid_q <= in_valid && upper;
      sel_first_q <= in_beat == 4'(HALF_BEATS);
      sel_last_q  <= in_beat == 4'(PILOT_BEATS - 1);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      sel_z_q[l]      <= in_z[l];
      sel_mirror_q[l] <= neg_z_q[mirror_beat][TONES_PER_BEAT-1-l];
      sel_ok_q[l]     <= in_ok[l] && neg_ok_q[mirror_beat][TONES_PER_BEAT-1-l];
      sel_k_q[l]      <= in_k[l];
    end
  end

  typedef logic signed [PROD_W-1:0] prod_t;

  logic signed [TONES_PER_BEAT-1:0][      2*TONE_W-1:0]          rr_q;
  logic signed [TONES_PER_BEAT-1:0][      2*TONE_W-1:0]          ii_q;
  logic signed [TONES_PER_BEAT-1:0][      2*TONE_W-1:0]          ir_q;
  logic signed [TONES_PER_BEAT-1:0][      2*TONE_W-1:0]          ri_q;
  prod_t       [TONES_PER_BEAT-1:0]                              re_q;
  prod_t       [TONES_PER_BEAT-1:0]                              im_q;
  logic signed [TONES_PER_BEAT-1:0][        PART_W-1:0]          re_part_q;
  logic signed [TONES_PER_BEAT-1:0][        PART_W-1:0]          im_part_q;
  logic        [               1:0][TONES_PER_BEAT-1:0]          pair_ok_q;
  logic        [               2:0][TONES_PER_BEAT-1:0][K_W-1:0] k_q;
  logic        [               6:0]                              valid_q;
  logic        [               6:0]                              first_q;
  logic        [               6:0]                              last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[5:0], sel_valid_q};
      first_q <= {first_q[5:0], sel_first_q};
      last_q  <= {last_q[5:0], sel_last_q};
    end
  end

  function automatic logic signed [PART_W-1:0] cut_part(input prod_t value);
    prod_t scaled;
    scaled = value >>> PART_DROP;
    if (scaled > prod_t'((1 << (PART_W - 1)) - 1)) return PART_W'((1 << (PART_W - 1)) - 1);
    if (scaled < -prod_t'((1 << (PART_W - 1)) - 1)) return -PART_W'((1 << (PART_W - 1)) - 1);
    return PART_W'(scaled);
  endfunction

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      rr_q[l] <= $signed(sel_z_q[l].re) * $signed(sel_mirror_q[l].re);
      ii_q[l] <= $signed(sel_z_q[l].im) * $signed(sel_mirror_q[l].im);
      ir_q[l] <= $signed(sel_z_q[l].im) * $signed(sel_mirror_q[l].re);
      ri_q[l] <= $signed(sel_z_q[l].re) * $signed(sel_mirror_q[l].im);
      pair_ok_q[0][l] <= sel_ok_q[l];
      k_q[0][l] <= sel_k_q[l];

      re_q[l] <= prod_t'($signed(rr_q[l])) + prod_t'($signed(ii_q[l]));
      im_q[l] <= prod_t'($signed(ir_q[l])) - prod_t'($signed(ri_q[l]));

      re_part_q[l] <= pair_ok_q[1][l] ? cut_part($signed(re_q[l])) : '0;
      im_part_q[l] <= pair_ok_q[1][l] ? cut_part($signed(im_q[l])) : '0;
    end
    pair_ok_q[1] <= pair_ok_q[0];
    k_q[2:1]     <= k_q[1:0];
  end

  // ==========================================================================
  // Stage 4 and 5: k Im and k^2 Re
  // ==========================================================================

  logic signed [TONES_PER_BEAT-1:0][TERM_W-1:0] k_im_q;
  logic signed [TONES_PER_BEAT-1:0][TERM_W-1:0] k_re_q;
  logic signed [TONES_PER_BEAT-1:0][TERM_W-1:0] a_term_q;
  logic signed [TONES_PER_BEAT-1:0][TERM_W-1:0] b_term_q;
  logic        [TONES_PER_BEAT-1:0][   K_W-1:0] k_late_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      k_im_q[l] <= $signed(im_part_q[l]) * $signed({1'b0, k_q[2][l][K_W-2:0]});
      k_re_q[l] <= $signed(re_part_q[l]) * $signed({1'b0, k_q[2][l][K_W-2:0]});
      k_late_q[l] <= k_q[2][l];

      a_term_q[l] <= $signed(k_im_q[l]);
      b_term_q[l] <= $signed(
          PART_W'($signed(k_re_q[l]) >>> B_DROP)
      ) * $signed(
          {1'b0, k_late_q[l][K_W-2:0]}
      );
    end
  end

  // ==========================================================================
  // Stage 6 to 8: beat sums and the symbol sums A and B
  // ==========================================================================

  logic signed [      1:0][SUM_W-1:0] pair_a_q;
  logic signed [      1:0][SUM_W-1:0] pair_b_q;
  logic signed [SUM_W-1:0]            beat_a_q;
  logic signed [SUM_W-1:0]            beat_b_q;
  logic signed [SUM_W-1:0]            sum_a_q;
  logic signed [SUM_W-1:0]            sum_b_q;
  logic                               sums_done_q;

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < 2; h++) begin
      pair_a_q[h] <= SUM_W'($signed(a_term_q[2*h])) + SUM_W'($signed(a_term_q[2*h+1]));
      pair_b_q[h] <= SUM_W'($signed(b_term_q[2*h])) + SUM_W'($signed(b_term_q[2*h+1]));
    end
    beat_a_q <= $signed(pair_a_q[0]) + $signed(pair_a_q[1]);
    beat_b_q <= $signed(pair_b_q[0]) + $signed(pair_b_q[1]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_a_q     <= '0;
      sum_b_q     <= '0;
      sums_done_q <= 1'b0;
    end else begin
      if (valid_q[6]) begin
        sum_a_q <= (first_q[6] ? '0 : sum_a_q) + beat_a_q;
        sum_b_q <= (first_q[6] ? '0 : sum_b_q) + beat_b_q;
      end
      sums_done_q <= valid_q[6] && last_q[6];
    end
  end

  // ==========================================================================
  // Division: 1 / B from the reciprocal, A aligned to the same scale
  // ==========================================================================

  logic               recip_valid;
  logic [RECIP_W-1:0] recip_mant;
  logic [        5:0] recip_shift;

  amr_recip #(
      .IN_W (SUM_W),
      .OUT_W(RECIP_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sums_done_q),
      .in_x     (sum_b_q),
      .out_valid(recip_valid),
      .out_mant (recip_mant),
      .out_shift(recip_shift)
  );

  // A and the sign of B wait for the reciprocal, which is never started
  // again before it answers because symbols are 280 beats apart.
  logic signed [SUM_W-1:0] hold_a_q;
  logic                    positive_q;

  always_ff @(posedge clk) begin
    if (sums_done_q) begin
      hold_a_q   <= sum_a_q;
      positive_q <= !sum_b_q[SUM_W-1] && sum_b_q != '0;
    end
  end

  function automatic logic signed [NORM_W-1:0] align(input logic signed [SUM_W-1:0] value,
                                                     input logic [5:0] lead);
    logic signed [SUM_W+NORM_POINT-1:0] wide;
    wide = (SUM_W + NORM_POINT)'(value) <<< NORM_POINT;
    wide = wide >>> lead;
    if (wide > (SUM_W + NORM_POINT)'((1 << (NORM_W - 1)) - 1))
      return NORM_W'((1 << (NORM_W - 1)) - 1);
    if (wide < -(SUM_W + NORM_POINT)'((1 << (NORM_W - 1)) - 1))
      return -NORM_W'((1 << (NORM_W - 1)) - 1);
    return NORM_W'(wide);
  endfunction

  logic signed [      NORM_W-1:0] norm_a_q;
  logic        [     RECIP_W-1:0] mant_q;
  logic signed [NORM_W+RECIP_W:0] quot_full_q;
  logic signed [      QUOT_W-1:0] quot_q;
  logic signed [   QUOT_W+15-1:0] scaled_q;
  logic        [             4:0] div_valid_q;
  logic        [             3:0] div_positive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_valid_q <= '0;
    end else begin
      div_valid_q <= {div_valid_q[3:0], recip_valid};
    end
  end

  // Stage d1: align A
  always_ff @(posedge clk) begin
    if (recip_valid) begin
      norm_a_q          <= align(hold_a_q, recip_shift);
      mant_q            <= recip_mant;
      div_positive_q[0] <= positive_q;
    end
  end

  // Stage d2 and d3: quotient with 16 fractional bits
  function automatic logic signed [QUOT_W-1:0] round_quotient(
      input logic signed [NORM_W+RECIP_W:0] value);
    return QUOT_W'((value + (NORM_W + RECIP_W + 1)'(1 << (QUOT_DROP - 1))) >>> QUOT_DROP);
  endfunction

  always_ff @(posedge clk) begin
    if (div_valid_q[0]) begin
      quot_full_q       <= $signed(norm_a_q) * $signed({1'b0, mant_q});
      div_positive_q[1] <= div_positive_q[0];
    end
    if (div_valid_q[1]) begin
      quot_q            <= round_quotient(quot_full_q);
      div_positive_q[2] <= div_positive_q[1];
    end
  end

  // Stage d4: to samples
  always_ff @(posedge clk) begin
    if (div_valid_q[2]) begin
      scaled_q          <= $signed(quot_q) * $signed({1'b0, TO_SAMPLES});
      div_positive_q[3] <= div_positive_q[2];
    end
  end

  // Stage d5: negate, round and limit to one sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_e <= '0;
    end else if (div_valid_q[3]) begin
      logic signed [QUOT_W+15-1:0] rounded;
      rounded = -((scaled_q + (QUOT_W + 15)'(1 << (SCALE_DROP - 1))) >>> SCALE_DROP);
      if (!div_positive_q[3]) begin
        out_e <= '0;
      end else if (rounded > (QUOT_W + 15)'(E_LIMIT)) begin
        out_e <= E_LIMIT;
      end else if (rounded < -(QUOT_W + 15)'(E_LIMIT)) begin
        out_e <= -E_LIMIT;
      end else begin
        out_e <= FINE_W'(rounded);
      end
    end
  end

  assign out_valid = div_valid_q[4];

endmodule
