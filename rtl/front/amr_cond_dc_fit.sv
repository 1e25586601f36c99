// ============================================================================
// amr_cond_dc_fit.sv : sync-slot DC estimate from seven period sums
// ============================================================================

module amr_cond_dc_fit
  import amr_pkg::*;
#(
    parameter int unsigned PERIOD_W = 20,
    parameter int unsigned DC_W     = 32
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       fit_start,
    input  logic signed [COARSE_W-1:0] det_coarse,
    input  logic signed [PERIOD_W-1:0] period_re [7],
    input  logic signed [PERIOD_W-1:0] period_im [7],
    output logic                       fit_valid,
    output logic signed [    DC_W-1:0] fit_dc_re,
    output logic signed [    DC_W-1:0] fit_dc_im
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================

  localparam int unsigned LATENCY = 16;
  localparam int unsigned PHASE_W = 12;
  localparam int unsigned OCTANT_W = 9;
  localparam int unsigned INDEX_W = 10;
  localparam int unsigned TRIG_W = 17;
  localparam int unsigned TRIG_FRAC = 15;
  localparam int unsigned PAIR_W = PERIOD_W + 1;
  localparam int unsigned TOTAL_W = PERIOD_W + 3;
  localparam int unsigned CSUM_W = TRIG_W + 2;
  localparam int unsigned C1_W = CSUM_W + 1;
  localparam int unsigned SQ_W = 2 * TRIG_FRAC + 1;
  localparam int unsigned SQSUM_W = SQ_W + 2;
  localparam int unsigned C2_W = SQSUM_W + 1;
  localparam int unsigned C1SQ_W = 2 * TRIG_FRAC + 6;
  localparam int unsigned D_W = C1SQ_W;
  localparam int unsigned RECIP_IN_W = 30;
  localparam int unsigned RECIP_DROP = D_W - RECIP_IN_W;
  localparam int unsigned MANT_W = 18;
  localparam int unsigned TERM_W = PAIR_W + TRIG_W;
  localparam int unsigned SC_W = TERM_W + 2;
  localparam int unsigned SC_DROP = 2;
  localparam int unsigned SCT_W = SC_W - SC_DROP;
  localparam int unsigned C2_LO_W = 17;
  localparam int unsigned SC_LO_W = 19;
  localparam int unsigned C2_PART_W = TOTAL_W + C2_LO_W + 1;
  localparam int unsigned C1_PART_W = C1_W + SC_LO_W + 1;
  localparam int unsigned PART_W = 60;
  localparam int unsigned N_DROP = 19;
  localparam int unsigned N_W = 37;
  localparam int unsigned N_LO_W = 19;
  localparam int unsigned QUOT_PART_W = N_LO_W + MANT_W + 2;
  localparam int unsigned PROD_W = N_W + MANT_W + 2;
  localparam int unsigned SHIFT_BASE = 10;
  localparam int unsigned SHIFT_MIN = 12;
  localparam int unsigned SHIFT_MAX = 19;
  localparam int unsigned MEAN_SHIFT = 9;
  localparam int unsigned MEAN_STAGES = 4;

  // The fit is used from 80/256 to 8 - 80/256 subcarrier, where D stays
  // above 0.48, so the reciprocal's shift stays from 22 to 29.
  localparam int unsigned FIT_LOW = 80;
  localparam int unsigned FIT_HIGH = 2048 - FIT_LOW;

  localparam logic signed [DC_W:0] DC_HIGH = (DC_W + 1)'(2047) <<< 20;
  localparam logic signed [DC_W:0] DC_LOW = -((DC_W + 1)'(2048) <<< 20);

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic [LATENCY-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[LATENCY-2:0], fit_start};
    end
  end

  assign fit_valid = stage_q[LATENCY-1];

  // ==========================================================================
  // Capture
  // ==========================================================================

  // E0 is the centre period, E1 to E3 the pairs around it
  logic signed [COARSE_W-1:0] code_q;
  logic                       use_ls_q;
  logic signed [  PAIR_W-1:0] pair_re_q  [4];
  logic signed [  PAIR_W-1:0] pair_im_q  [4];
  logic signed [ TOTAL_W-1:0] total_re_q;
  logic signed [ TOTAL_W-1:0] total_im_q;
  logic        [COARSE_W-1:0] code_mag;
  logic signed [ TOTAL_W-1:0] total_re;
  logic signed [ TOTAL_W-1:0] total_im;

  assign code_mag = det_coarse[COARSE_W-1] ? COARSE_W'(-det_coarse) : COARSE_W'(det_coarse);

  always_comb begin
    total_re = '0;
    total_im = '0;
    for (int unsigned p = 0; p < 7; p++) begin
      total_re = total_re + TOTAL_W'(period_re[p]);
      total_im = total_im + TOTAL_W'(period_im[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_ls_q <= 1'b0;
    end else if (fit_start) begin
      use_ls_q <= code_mag >= COARSE_W'(FIT_LOW) && code_mag <= COARSE_W'(FIT_HIGH);
    end
  end

  always_ff @(posedge clk) begin
    if (fit_start) begin
      code_q       <= det_coarse;
      pair_re_q[0] <= PAIR_W'(period_re[3]);
      pair_im_q[0] <= PAIR_W'(period_im[3]);
      for (int unsigned q = 1; q < 4; q++) begin
        pair_re_q[q] <= PAIR_W'(period_re[3+q]) + PAIR_W'(period_re[3-q]);
        pair_im_q[q] <= PAIR_W'(period_im[3+q]) + PAIR_W'(period_im[3-q]);
      end
      total_re_q <= total_re;
      total_im_q <= total_im;
    end
  end

  // ==========================================================================
  // Cosines
  // ==========================================================================

  // The period turn theta is eps_c / 8 turns, which is 2 eps_c in units of
  // 2^-12 turn, so cos(q theta) falls exactly on an entry of the table.
  logic        [PHASE_W-1:0] phase;
  logic        [        1:0] quadrant;
  logic                      upper_octant;
  logic        [INDEX_W-1:0] index;
  logic        [       15:0] cos_mag;
  logic        [       15:0] sin_mag;
  logic signed [ TRIG_W-1:0] cos_fold;
  logic signed [ TRIG_W-1:0] sin_fold;
  logic signed [ TRIG_W-1:0] cos_value;
  logic signed [ TRIG_W-1:0] cos_q        [3];

  always_comb begin
    if (stage_q[0]) begin
      phase = PHASE_W'(code_q) <<< 2;
    end else if (stage_q[1]) begin
      phase = (PHASE_W'(code_q) <<< 2) + (PHASE_W'(code_q) <<< 1);
    end else begin
      phase = PHASE_W'(det_coarse) <<< 1;
    end
  end

  assign quadrant = phase[PHASE_W-1-:2];
  assign upper_octant = phase[OCTANT_W];
  assign index = upper_octant ? INDEX_W'(1 << OCTANT_W) - INDEX_W'(phase[OCTANT_W-1:0]) :
      INDEX_W'(phase[OCTANT_W-1:0]);

  amr_corr_sincos_table u_table (
      .index  (index),
      .cos_mag(cos_mag),
      .sin_mag(sin_mag)
  );

  assign cos_fold = $signed(TRIG_W'(upper_octant ? sin_mag : cos_mag));
  assign sin_fold = $signed(TRIG_W'(upper_octant ? cos_mag : sin_mag));

  always_comb begin
    case (quadrant)
      2'd0:    cos_value = cos_fold;
      2'd1:    cos_value = -sin_fold;
      2'd2:    cos_value = -cos_fold;
      default: cos_value = sin_fold;
    endcase
  end

  always_ff @(posedge clk) begin
    if (fit_start) cos_q[0] <= cos_value;
    if (stage_q[0]) cos_q[1] <= cos_value;
    if (stage_q[1]) cos_q[2] <= cos_value;
  end

  // ==========================================================================
  // C1, C2 and D
  // ==========================================================================

  // All three are exact in their fixed-point formats, because D = 7 C2 - C1^2
  // cancels to below 1/100 of its terms near the fit bound. The sums start
  // from one half, so that C1 and C2 are their doubles without an add in
  // front of the square of C1 and of D.
  logic signed [ TRIG_W-1:0] square_in;
  logic        [   SQ_W-1:0] square_q;
  logic signed [ CSUM_W-1:0] cos_sum_q;
  logic        [SQSUM_W-1:0] square_sum_q;
  logic signed [   C1_W-1:0] c1;
  logic        [   C2_W-1:0] c2;
  logic        [ C1SQ_W-1:0] c1_square_q;
  logic        [    D_W-1:0] d_q;

  always_comb begin
    if (stage_q[0]) square_in = cos_q[0];
    else if (stage_q[1]) square_in = cos_q[1];
    else square_in = cos_q[2];
  end

  assign c1 = C1_W'(cos_sum_q) <<< 1;
  assign c2 = C2_W'(square_sum_q) << 1;

  always_ff @(posedge clk) begin
    if (stage_q[0] || stage_q[1] || stage_q[2]) begin
      square_q <= SQ_W'(square_in * square_in);
    end
    if (stage_q[0]) begin
      cos_sum_q <= CSUM_W'(cos_q[0]) + (CSUM_W'(1) <<< (TRIG_FRAC - 1));
    end else if (stage_q[1] || stage_q[2]) begin
      cos_sum_q <= cos_sum_q + CSUM_W'(square_in);
    end
    if (stage_q[1]) begin
      square_sum_q <= SQSUM_W'(square_q) + (SQSUM_W'(1) << (2 * TRIG_FRAC - 1));
    end else if (stage_q[2] || stage_q[3]) begin
      square_sum_q <= square_sum_q + SQSUM_W'(square_q);
    end
    if (stage_q[3]) begin
      c1_square_q <= C1SQ_W'(c1 * c1);
    end
    if (stage_q[4]) begin
      d_q <= D_W'(7 * (D_W'(c2))) - D_W'(c1_square_q);
    end
  end

  // ==========================================================================
  // Reciprocal of D
  // ==========================================================================

  logic                  recip_valid;
  logic [    MANT_W-1:0] recip_mant;
  logic [           5:0] recip_shift;
  logic [RECIP_DROP-1:0] d_fraction_unused;

  assign d_fraction_unused = d_q[RECIP_DROP-1:0];

  amr_recip #(
      .IN_W (RECIP_IN_W),
      .OUT_W(MANT_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_q[5]),
      .in_x     (d_q[D_W-1:RECIP_DROP]),
      .out_valid(recip_valid),
      .out_mant (recip_mant),
      .out_shift(recip_shift)
  );

  // ==========================================================================
  // Cosine sum Sc
  // ==========================================================================

  logic signed [TRIG_W-1:0] term_cos;
  logic signed [PAIR_W-1:0] term_re_in;
  logic signed [PAIR_W-1:0] term_im_in;
  logic signed [TERM_W-1:0] term_re_q;
  logic signed [TERM_W-1:0] term_im_q;
  logic signed [  SC_W-1:0] sc_re_q;
  logic signed [  SC_W-1:0] sc_im_q;

  always_comb begin
    if (stage_q[0]) begin
      term_cos   = cos_q[0];
      term_re_in = pair_re_q[1];
      term_im_in = pair_im_q[1];
    end else if (stage_q[1]) begin
      term_cos   = cos_q[1];
      term_re_in = pair_re_q[2];
      term_im_in = pair_im_q[2];
    end else begin
      term_cos   = cos_q[2];
      term_re_in = pair_re_q[3];
      term_im_in = pair_im_q[3];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[0] || stage_q[1] || stage_q[2]) begin
      term_re_q <= TERM_W'(term_re_in) * TERM_W'(term_cos);
      term_im_q <= TERM_W'(term_im_in) * TERM_W'(term_cos);
    end
    if (stage_q[1]) begin
      sc_re_q <= (SC_W'(pair_re_q[0]) <<< TRIG_FRAC) + SC_W'(term_re_q);
      sc_im_q <= (SC_W'(pair_im_q[0]) <<< TRIG_FRAC) + SC_W'(term_im_q);
    end else if (stage_q[2] || stage_q[3]) begin
      sc_re_q <= sc_re_q + SC_W'(term_re_q);
      sc_im_q <= sc_im_q + SC_W'(term_im_q);
    end
  end

  // ==========================================================================
  // Numerator N = C2 S0 - C1 Sc
  // ==========================================================================

  // Each wide product is split into two partial products, real part first.
  // C2 S0 carries 30 fraction bits and C1 Sc 28, and N keeps 9.
  logic signed [          TOTAL_W-1:0] part_total;
  logic signed [            SCT_W-1:0] part_sc;
  logic signed [        C2_PART_W-1:0] c2_lo_q;
  logic signed [        C2_PART_W-1:0] c2_hi_q;
  logic signed [        C1_PART_W-1:0] c1_lo_q;
  logic signed [        C1_PART_W-1:0] c1_hi_q;
  logic signed [           PART_W-1:0] numer;
  logic signed [              N_W-1:0] numer_re_q;
  logic signed [              N_W-1:0] numer_im_q;
  logic        [           N_DROP-1:0] numer_fraction_unused;
  logic        [PART_W-N_W-N_DROP-1:0] numer_top_unused;

  assign part_total = stage_q[4] ? total_re_q : total_im_q;
  assign part_sc = stage_q[4] ? SCT_W'(sc_re_q >>> SC_DROP) : SCT_W'(sc_im_q >>> SC_DROP);

  always_ff @(posedge clk) begin
    if (stage_q[4] || stage_q[5]) begin
      c2_lo_q <= part_total * signed'({1'b0, c2[C2_LO_W-1:0]});
      c2_hi_q <= part_total * signed'({1'b0, c2[C2_W-1:C2_LO_W]});
      c1_lo_q <= c1 * signed'({1'b0, part_sc[SC_LO_W-1:0]});
      c1_hi_q <= c1 * signed'(part_sc[SCT_W-1:SC_LO_W]);
    end
  end

  assign numer = ((PART_W'(c2_lo_q) + (PART_W'(c2_hi_q) <<< C2_LO_W)) >>> 2) - PART_W'(c1_lo_q)
      - (PART_W'(c1_hi_q) <<< SC_LO_W);
  assign numer_fraction_unused = numer[N_DROP-1:0];
  assign numer_top_unused = numer[PART_W-1:N_W+N_DROP];

  always_ff @(posedge clk) begin
    if (stage_q[5]) numer_re_q <= numer[N_W+N_DROP-1:N_DROP];
    if (stage_q[6]) numer_im_q <= numer[N_W+N_DROP-1:N_DROP];
  end

  // ==========================================================================
  // Quotient
  // ==========================================================================

  // d in output units with 16 fraction bits is N x mant x 2^(10 - shift).
  logic signed [QUOT_PART_W-1:0] quot_lo_re_q;
  logic signed [QUOT_PART_W-1:0] quot_hi_re_q;
  logic signed [QUOT_PART_W-1:0] quot_lo_im_q;
  logic signed [QUOT_PART_W-1:0] quot_hi_im_q;
  logic signed [       MANT_W:0] mant_signed;
  logic        [            4:0] quot_shift_q;
  logic signed [     PROD_W-1:0] quot_re_q;
  logic signed [     PROD_W-1:0] quot_im_q;
  logic        [            4:0] round_shift_q;
  logic        [            4:0] shift_clip;
  logic signed [     PROD_W-1:0] round_half;

  always_comb begin
    if (recip_shift < 6'(SHIFT_BASE + SHIFT_MIN)) shift_clip = 5'(SHIFT_MIN);
    else if (recip_shift > 6'(SHIFT_BASE + SHIFT_MAX)) shift_clip = 5'(SHIFT_MAX);
    else shift_clip = 5'(recip_shift - 6'(SHIFT_BASE));
  end

  assign round_half  = PROD_W'(1) <<< (quot_shift_q - 1'b1);
  assign mant_signed = signed'({1'b0, recip_mant});

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      quot_lo_re_q <= signed'({1'b0, numer_re_q[N_LO_W-1:0]}) * mant_signed;
      quot_hi_re_q <= signed'(numer_re_q[N_W-1:N_LO_W]) * mant_signed;
      quot_lo_im_q <= signed'({1'b0, numer_im_q[N_LO_W-1:0]}) * mant_signed;
      quot_hi_im_q <= signed'(numer_im_q[N_W-1:N_LO_W]) * mant_signed;
      quot_shift_q <= shift_clip;
    end
    if (stage_q[LATENCY-3]) begin
      quot_re_q     <= PROD_W'(quot_lo_re_q) + (PROD_W'(quot_hi_re_q) <<< N_LO_W) + round_half;
      quot_im_q     <= PROD_W'(quot_lo_im_q) + (PROD_W'(quot_hi_im_q) <<< N_LO_W) + round_half;
      round_shift_q <= quot_shift_q;
    end
  end

  // ==========================================================================
  // Plain mean
  // ==========================================================================

  // The mean in output units is S0 x 16 / 1,792 = S0 x 2^12 / 7, with 16
  // fraction bits. The factor 2^12 / 7 is taken as
  // 2^9 (1 + 2^-3)(1 + 2^-6)(1 + 2^-12)(1 + 2^-24), one add per stage, and
  // the truncation error stays below 2^-13 output units. Every stage fits in
  // 32 bits, because a window of converter minimum codes ends at exactly
  // -2^31 and the largest positive window stays below 2^31.
  logic signed [DC_W-1:0] mean_re_q  [MEAN_STAGES];
  logic signed [DC_W-1:0] mean_im_q  [MEAN_STAGES];
  logic signed [DC_W-1:0] mean_re_in;
  logic signed [DC_W-1:0] mean_im_in;

  assign mean_re_in = DC_W'(total_re_q) <<< MEAN_SHIFT;
  assign mean_im_in = DC_W'(total_im_q) <<< MEAN_SHIFT;

  always_ff @(posedge clk) begin
    if (stage_q[0]) begin
      mean_re_q[0] <= mean_re_in + (mean_re_in >>> 3);
      mean_im_q[0] <= mean_im_in + (mean_im_in >>> 3);
    end
    if (stage_q[1]) begin
      mean_re_q[1] <= mean_re_q[0] + (mean_re_q[0] >>> 6);
      mean_im_q[1] <= mean_im_q[0] + (mean_im_q[0] >>> 6);
    end
    if (stage_q[2]) begin
      mean_re_q[2] <= mean_re_q[1] + (mean_re_q[1] >>> 12);
      mean_im_q[2] <= mean_im_q[1] + (mean_im_q[1] >>> 12);
    end
    if (stage_q[3]) begin
      mean_re_q[3] <= mean_re_q[2] + (mean_re_q[2] >>> 24);
      mean_im_q[3] <= mean_im_q[2] + (mean_im_q[2] >>> 24);
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================

  function automatic logic signed [DC_W-1:0] dc_limit(input logic signed [PROD_W-1:0] value,
                                                      input logic [4:0] shift);
    logic signed [PROD_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > PROD_W'(DC_HIGH)) return DC_W'(DC_HIGH);
    if (shifted < PROD_W'(DC_LOW)) return DC_W'(DC_LOW);
    return DC_W'(shifted);
  endfunction

  always_ff @(posedge clk) begin
    if (stage_q[LATENCY-2]) begin
      fit_dc_re <= use_ls_q ? dc_limit(quot_re_q, round_shift_q) : mean_re_q[MEAN_STAGES-1];
      fit_dc_im <= use_ls_q ? dc_limit(quot_im_q, round_shift_q) : mean_im_q[MEAN_STAGES-1];
    end
  end

endmodule
