// ============================================================================
// amr_ch_align.sv : phase of a midamble half against the store
// ============================================================================

module amr_ch_align
  import amr_pkg::*;
  import amr_ch_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             back_valid,
    input  est_side_t                        back_side,
    input  cplx_t       [TONES_PER_BEAT-1:0] back_h,
    input  cplx_t       [TONES_PER_BEAT-1:0] rd_h,
    input  logic        [TONES_PER_BEAT-1:0] rd_bad,
    output logic                             result_valid,
    output logic signed [         ANG_W-1:0] theta,
    output logic signed [        SLIP_W-1:0] slip
);

  localparam int unsigned PROD_W = 32;
  localparam int unsigned PROD_DROP = 10;
  localparam int unsigned PHASE_W = 34;
  localparam int unsigned PART_BEATS = HALF_BEATS / 2;
  localparam int unsigned VECTORS = 3;

  // Half a sample of slope between the two parts, 280 tones apart, in
  // 2^-16 turns
  localparam logic signed [ANG_W-1:0] SLIP_BOUND = ANG_W'(4480);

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
  logic signed [PHASE_W-1:0]                     part_re_q;
  logic signed [PHASE_W-1:0]                     part_im_q;
  logic        [TEMP_AW-1:0]                     pass_beat_q;
  logic        [TEMP_AW-1:0]                     pass_beat;
  logic                                          in_part;
  logic                                          phase_done_q;
  logic signed [VECTORS-1:0][       PHASE_W-1:0] vector_re_q;
  logic signed [VECTORS-1:0][       PHASE_W-1:0] vector_im_q;
  logic        [VECTORS-1:0]                     vector_valid_q;
  logic                                          norm_valid_q;
  logic signed [  EST_W-1:0]                     norm_re_q;
  logic signed [  EST_W-1:0]                     norm_im_q;
  logic                                          angle_valid;
  logic signed [  ANG_W-1:0]                     angle;
  logic        [    EST_W:0]                     angle_unused_mag;

  always_ff @(posedge clk) begin
    pair_h_q     <= {pair_h_q[0], back_h};
    pair_first_q <= {pair_first_q[0], back_side.first};
    pair_last_q  <= {pair_last_q[0], back_side.last};
  end

  // Products, lane terms, pair sums and the beat sum, one stage each
  // A bad stored word is zeroed in the lane term, which keeps the select off
  // the multiply stage.
  logic signed [TONES_PER_BEAT-1:0][ PROD_W-1:0] prod_rr_q;
  logic signed [TONES_PER_BEAT-1:0][ PROD_W-1:0] prod_ii_q;
  logic signed [TONES_PER_BEAT-1:0][ PROD_W-1:0] prod_ir_q;
  logic signed [TONES_PER_BEAT-1:0][ PROD_W-1:0] prod_ri_q;
  logic        [TONES_PER_BEAT-1:0]              prod_bad_q;
  logic signed [TONES_PER_BEAT-1:0][PHASE_W-1:0] lane_re_q;
  logic signed [TONES_PER_BEAT-1:0][PHASE_W-1:0] lane_im_q;
  logic signed [               1:0][PHASE_W-1:0] half_re_q;
  logic signed [               1:0][PHASE_W-1:0] half_im_q;
  logic        [               2:0]              sum_valid_q;
  logic        [               2:0]              sum_first_q;
  logic        [               2:0]              sum_last_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < TONES_PER_BEAT; l++) begin
      prod_rr_q[l]  <= PROD_W'($signed(pair_h_q[1][l].re) * $signed(rd_h[l].re));
      prod_ii_q[l]  <= PROD_W'($signed(pair_h_q[1][l].im) * $signed(rd_h[l].im));
      prod_ir_q[l]  <= PROD_W'($signed(pair_h_q[1][l].im) * $signed(rd_h[l].re));
      prod_ri_q[l]  <= PROD_W'($signed(pair_h_q[1][l].re) * $signed(rd_h[l].im));
      prod_bad_q[l] <= rd_bad[l];
      if (prod_bad_q[l]) begin
        lane_re_q[l] <= '0;
        lane_im_q[l] <= '0;
      end else begin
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
    end
    half_re_q[0] <= $signed(lane_re_q[0]) + $signed(lane_re_q[1]);
    half_re_q[1] <= $signed(lane_re_q[2]) + $signed(lane_re_q[3]);
    half_im_q[0] <= $signed(lane_im_q[0]) + $signed(lane_im_q[1]);
    half_im_q[1] <= $signed(lane_im_q[2]) + $signed(lane_im_q[3]);
    beat_re_q    <= $signed(half_re_q[0]) + $signed(half_re_q[1]);
    beat_im_q    <= $signed(half_im_q[0]) + $signed(half_im_q[1]);
  end

  // The first 70 beats of a pass are the lower part of the half, in k
  assign pass_beat = beat_first_q ? '0 : pass_beat_q;
  assign in_part   = pass_beat < TEMP_AW'(PART_BEATS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q   <= '0;
      sum_valid_q    <= '0;
      sum_first_q    <= '0;
      sum_last_q     <= '0;
      beat_valid_q   <= 1'b0;
      beat_first_q   <= 1'b0;
      beat_last_q    <= 1'b0;
      phase_re_q     <= '0;
      phase_im_q     <= '0;
      part_re_q      <= '0;
      part_im_q      <= '0;
      pass_beat_q    <= '0;
      phase_done_q   <= 1'b0;
      vector_re_q    <= '0;
      vector_im_q    <= '0;
      vector_valid_q <= '0;
      norm_valid_q   <= 1'b0;
      norm_re_q      <= '0;
      norm_im_q      <= '0;
    end else begin
      pair_valid_q <= {pair_valid_q[0], back_valid && back_side.kind == PASS_PAIR};
      sum_valid_q  <= {sum_valid_q[1:0], pair_valid_q[1]};
      sum_first_q  <= {sum_first_q[1:0], pair_first_q[1]};
      sum_last_q   <= {sum_last_q[1:0], pair_last_q[1]};
      beat_valid_q <= sum_valid_q[2];
      beat_first_q <= sum_first_q[2];
      beat_last_q  <= sum_last_q[2];
      if (beat_valid_q) begin
        phase_re_q  <= (beat_first_q ? '0 : phase_re_q) + beat_re_q;
        phase_im_q  <= (beat_first_q ? '0 : phase_im_q) + beat_im_q;
        part_re_q   <= (beat_first_q ? '0 : part_re_q) + (in_part ? beat_re_q : '0);
        part_im_q   <= (beat_first_q ? '0 : part_im_q) + (in_part ? beat_im_q : '0);
        pass_beat_q <= pass_beat + TEMP_AW'(1);
      end
      phase_done_q <= beat_valid_q && beat_last_q;

      // Whole half, lower part and upper part, one a cycle
      if (phase_done_q) begin
        vector_re_q    <= {phase_re_q - part_re_q, part_re_q, phase_re_q};
        vector_im_q    <= {phase_im_q - part_im_q, part_im_q, phase_im_q};
        vector_valid_q <= '1;
      end else begin
        vector_re_q    <= vector_re_q >> PHASE_W;
        vector_im_q    <= vector_im_q >> PHASE_W;
        vector_valid_q <= vector_valid_q >> 1;
      end

      // Scale into the vectoring input, the angle does not depend on it
      norm_valid_q <= vector_valid_q[0];
      if (vector_valid_q[0]) begin
        logic signed [PHASE_W-1:0] re;
        logic signed [PHASE_W-1:0] im;
        logic        [PHASE_W-1:0] magnitude;
        int                        msb;
        re = vector_re_q[0];
        im = vector_im_q[0];
        magnitude = (re[PHASE_W-1] ? -re : re) | (im[PHASE_W-1] ? -im : im);
        msb = 0;
        for (int i = 0; i < PHASE_W; i++) begin
          if (magnitude[i]) msb = i;
        end
        if (msb > EST_W - 3) begin
          norm_re_q <= EST_W'(re >>> (msb - (EST_W - 3)));
          norm_im_q <= EST_W'(im >>> (msb - (EST_W - 3)));
        end else begin
          norm_re_q <= EST_W'(re);
          norm_im_q <= EST_W'(im);
        end
      end
    end
  end

  amr_cordic_vec #(
      .IN_W (EST_W),
      .ANG_W(ANG_W)
  ) u_angle (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (norm_valid_q),
      .in_x     (norm_re_q),
      .in_y     (norm_im_q),
      .out_valid(angle_valid),
      .out_mag  (angle_unused_mag),
      .out_angle(angle)
  );

  // ==========================================================================
  // Phase and slip
  // ==========================================================================

  logic        [       1:0] angle_count_q;
  logic signed [ ANG_W-1:0] part_angle_q;
  logic signed [ ANG_W-1:0] slope;
  logic                     result_valid_q;
  logic signed [ ANG_W-1:0] theta_q;
  logic signed [SLIP_W-1:0] slip_q;

  assign slope = angle - part_angle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_count_q  <= '0;
      part_angle_q   <= '0;
      result_valid_q <= 1'b0;
      theta_q        <= '0;
      slip_q         <= '0;
    end else begin
      result_valid_q <= 1'b0;
      if (angle_valid) begin
        angle_count_q <= (angle_count_q == 2'(VECTORS - 1)) ? '0 : angle_count_q + 2'd1;
        case (angle_count_q)
          2'd0: theta_q <= angle;
          2'd1: part_angle_q <= angle;
          default: begin
            result_valid_q <= 1'b1;
            slip_q <= (slope < -SLIP_BOUND) ? 2'sd1 : (slope > SLIP_BOUND) ? -2'sd1 : 2'sd0;
          end
        endcase
      end
    end
  end

  assign result_valid = result_valid_q;
  assign theta        = theta_q;
  assign slip         = slip_q;

  logic unused_side;
  assign unused_side = ^{back_side.active, back_side.k, back_side.pilot};

endmodule
